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
  localparam int unsigned WORD_W = 2 * NUM_PORTS;

  // initialization sweep, two groups per word
  logic init_active_r;
  logic init_active_nxt;
  logic init_done_r;
  logic init_done_nxt;
  logic [WORD_ADDR_W-1:0] init_word_r;
  logic [WORD_ADDR_W-1:0] init_word_nxt;

  always_comb begin
    init_word_nxt   = init_word_r;
    init_active_nxt = init_active_r;
    init_done_nxt   = init_done_r;
    if (init_active_r) begin
      init_word_nxt = init_word_r + 1'b1;
      if (init_word_r == WORD_ADDR_W'(NUM_WORDS - 1)) begin
        init_active_nxt = 1'b0;
        init_done_nxt   = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_active_r <= 1'b1;
      init_done_r   <= 1'b0;
      init_word_r   <= '0;
    end else begin
      init_active_r <= init_active_nxt;
      init_done_r   <= init_done_nxt;
      init_word_r   <= init_word_nxt;
    end
  end

  assign o_init_done = init_done_r;

  // table writes, the same into both copies
  logic                   wr_valid;
  logic                   ram_we;
  logic [WORD_ADDR_W-1:0] ram_waddr;
  logic [            1:0] ram_wmask;
  logic [     WORD_W-1:0] ram_wdata;

  assign wr_valid = i_grp_wr.valid && (32'(i_grp_wr.group) < NUM_GROUPS);

  always_comb begin
    ram_we    = init_active_r || wr_valid;
    ram_waddr = init_active_r ? init_word_r : i_grp_wr.group[1+:WORD_ADDR_W];
    ram_wmask = init_active_r ? 2'b11 : (i_grp_wr.group[0] ? 2'b10 : 2'b01);
    ram_wdata = init_active_r ? '0 : {2{i_grp_wr.ports[NUM_PORTS-1:0]}};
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

  // one table copy per lookup lane
  logic [1:0] lane_re;
  logic [1:0][WORD_ADDR_W-1:0] lane_raddr;
  logic [1:0] lane_slot;
  logic [1:0][WORD_W-1:0] lane_rdata;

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
  end

  for (genvar lane = 0; lane < 2; lane++) begin : gen_copy
    tn_ram_1r1w #(
        .WIDTH (WORD_W),
        .DEPTH (NUM_WORDS),
        .MASK_W(2)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (lane_re[lane]),
        .i_raddr(lane_raddr[lane]),
        .o_rdata(lane_rdata[lane]),
        .i_we   (ram_we),
        .i_waddr(ram_waddr),
        .i_wmask(ram_wmask),
        .i_wdata(ram_wdata)
    );
  end

  // slot select and output registers
  logic [1:0] slot_r;
  logic rb_read_r;
  logic [1:0][NUM_PORTS-1:0] lane_ports;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_ports[lane] = slot_r[lane] ? lane_rdata[lane][NUM_PORTS+:NUM_PORTS]
          : lane_rdata[lane][0+:NUM_PORTS];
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
    slot_r <= lane_slot;
    for (int lane = 0; lane < 2; lane++) o_grp_ports[lane] <= MAX_PORTS'(lane_ports[lane]);
    o_grp_rd_data <= MAX_PORTS'(lane_ports[1]);
  end

  // group table checks
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_grp_wr.valid || init_done_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_grp_rd_req.valid && rb_pending_r));

endmodule
