module tn_mcr_grp
  import tn_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = 16,
    parameter int unsigned NUM_GROUPS = 4096
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    output logic                                      o_init_done,
    input  tn_grp_rd_t [          1:0]                i_grp_rd,
    output logic       [          1:0][MAX_PORTS-1:0] o_grp_ports,
    input  tn_grp_wr_t                                i_grp_wr,
    input  tn_grp_rd_t                                i_grp_rd_req,
    output logic                                      o_grp_rd_ack,
    output logic       [MAX_PORTS-1:0]                o_grp_rd_data,
    output logic                                      o_hold
);

  localparam int unsigned GROUP_IDX_W = $clog2(NUM_GROUPS);
  localparam int unsigned NUM_WORDS = NUM_GROUPS / 2;
  localparam int unsigned WORD_ADDR_W = $clog2(NUM_WORDS);

  // initialization sweep, two groups per word
  logic init_active_r;
  logic init_done_r;
  logic [WORD_ADDR_W-1:0] init_word_r;

  tn_init_sweep #(
      .NUM_WORDS(NUM_WORDS)
  ) u_init (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_active(init_active_r),
      .o_word  (init_word_r),
      .o_done  (init_done_r)
  );

  assign o_init_done = init_done_r;

  // table writes, registered and the same into both copies
  // The RAM is written one cycle after the request, so a lookup in the cycle
  // of the request still reads the old mask without the RAM returning it
  // from a colliding write. Lookups in the write cycle take the registered
  // word instead.
  logic wr_valid;
  logic [1:0] wr_half_r;
  logic [WORD_ADDR_W-1:0] wr_addr_r;
  logic [NUM_PORTS-1:0] wr_ports_r;

  assign wr_valid = i_grp_wr.valid && (32'(i_grp_wr.group) < NUM_GROUPS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_half_r <= '0;
    end else if (init_active_r) begin
      wr_half_r <= 2'b11;
    end else begin
      wr_half_r <= {wr_valid && i_grp_wr.group[0], wr_valid && !i_grp_wr.group[0]};
    end
    wr_addr_r  <= init_active_r ? init_word_r : i_grp_wr.group[1+:WORD_ADDR_W];
    wr_ports_r <= init_active_r ? '0 : i_grp_wr.ports[NUM_PORTS-1:0];
  end

  // readback waits for a cycle without a lane 1 lookup
  logic rb_pending_r;
  logic rb_pending_nxt;
  logic [GROUP_IDX_W-1:0] rb_group_r;
  logic rb_issue;
  logic hold_nxt;

  always_comb begin
    rb_issue       = rb_pending_r && !i_grp_rd[1].valid;
    rb_pending_nxt = rb_pending_r && !rb_issue;
    if (i_grp_rd_req.valid) rb_pending_nxt = 1'b1;
    hold_nxt = rb_pending_r && !rb_issue;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_pending_r <= 1'b0;
      o_hold       <= 1'b0;
    end else begin
      rb_pending_r <= rb_pending_nxt;
      o_hold       <= hold_nxt;
    end
    if (i_grp_rd_req.valid) rb_group_r <= i_grp_rd_req.group[GROUP_IDX_W-1:0];
  end

  // one table copy per lookup lane, even and odd groups apart
  logic [1:0] lane_re;
  logic [1:0][WORD_ADDR_W-1:0] lane_raddr;
  logic [1:0] lane_slot;
  logic [1:0][1:0][NUM_PORTS-1:0] lane_rdata;
  logic [1:0] lane_fwd;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_re[lane]    = i_grp_rd[lane].valid;
      lane_raddr[lane] = i_grp_rd[lane].group[1+:WORD_ADDR_W];
      lane_slot[lane]  = i_grp_rd[lane].group[0];
    end
    if (rb_issue) begin
      lane_re[1]    = 1'b1;
      lane_raddr[1] = rb_group_r[1+:WORD_ADDR_W];
      lane_slot[1]  = rb_group_r[0];
    end
    for (int lane = 0; lane < 2; lane++) begin
      lane_fwd[lane] = wr_half_r[lane_slot[lane]] && wr_addr_r == lane_raddr[lane];
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : gen_copy
    for (genvar h = 0; h < 2; h++) begin : gen_half
      tn_ram_1r1w #(
          .WIDTH(NUM_PORTS),
          .DEPTH(NUM_WORDS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_re   (lane_re[lane] && lane_slot[lane] == 1'(h)),
          .i_raddr(lane_raddr[lane]),
          .o_rdata(lane_rdata[lane][h]),
          .i_we   (wr_half_r[h]),
          .i_waddr(wr_addr_r),
          .i_wmask(1'b1),
          .i_wdata(wr_ports_r)
      );
    end
  end

  // slot select, forwarding and output registers
  logic [1:0] slot_r;
  logic [1:0] fwd_r;
  logic [NUM_PORTS-1:0] fwd_ports_r;
  logic rb_read_r;
  logic [1:0][NUM_PORTS-1:0] lane_ports;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_ports[lane] = fwd_r[lane] ? fwd_ports_r : lane_rdata[lane][slot_r[lane]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_read_r    <= 1'b0;
      o_grp_rd_ack <= 1'b0;
    end else begin
      rb_read_r    <= rb_issue;
      o_grp_rd_ack <= rb_read_r;
    end
    slot_r      <= lane_slot;
    fwd_r       <= lane_fwd;
    fwd_ports_r <= wr_ports_r;
    for (int lane = 0; lane < 2; lane++) o_grp_ports[lane] <= MAX_PORTS'(lane_ports[lane]);
    o_grp_rd_data <= MAX_PORTS'(lane_ports[1]);
  end

  // group table checks
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_grp_wr.valid || init_done_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_grp_rd_req.valid && rb_pending_r));

endmodule
