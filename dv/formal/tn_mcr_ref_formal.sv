module tn_mcr_ref_formal
  import tn_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 64,
    parameter int unsigned NUM_PORTS = 4
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic        [1:0][CELL_W-1:0] i_watch,
    input  logic        [1:0][ REF_W-1:0] i_watch_copies,
    input  tn_ref_upd_t [1:0]             i_ref_upd,
    output tn_ref_ret_t [1:0]             o_ref_ret
);

  localparam int unsigned NUM_ROWS = NUM_CELLS / NUM_BANKS;
  localparam int unsigned ROW_BITS = $clog2(NUM_ROWS);
  localparam int unsigned LATENCY = 3;

  logic init_done;

  tn_mcr_ref #(
      .NUM_CELLS(NUM_CELLS)
  ) u_ref (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(init_done),
      .i_ref_upd  (i_ref_upd),
      .o_ref_ret  (o_ref_ret)
  );

  // start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // two watched packets; every update belongs to one of them
  logic [1:0][CELL_W-1:0] watch_r;
  logic [1:0][REF_W-1:0] watch_copies_r;
  logic [1:0][1:0] hit;
  logic [1:0][REF_W-1:0] issued_r;
  logic [1:0][REF_W-1:0] issued_nxt;
  logic [1:0][REF_W-1:0] answered_r;
  logic [1:0][REF_W-1:0] answered_nxt;
  logic [LATENCY-1:0][1:0] delay_valid_r;
  logic [LATENCY-1:0][1:0][CELL_W-1:0] delay_tail_r;
  logic [1:0][1:0] answer_hit;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      for (int lane = 0; lane < 2; lane++) begin
        hit[w][lane] = i_ref_upd[lane].valid && i_ref_upd[lane].tail == i_watch[w];
        answer_hit[w][lane] = delay_valid_r[LATENCY-1][lane]
            && delay_tail_r[LATENCY-1][lane] == watch_r[w];
      end
      issued_nxt[w] = issued_r[w] + REF_W'(hit[w][0]) + REF_W'(hit[w][1]);
      if (issued_nxt[w] == watch_copies_r[w]) issued_nxt[w] = '0;
      answered_nxt[w] = answered_r[w];
      for (int lane = 0; lane < 2; lane++) begin
        if (answer_hit[w][lane]) begin
          answered_nxt[w] = answered_nxt[w] + 1'b1;
          if (answered_nxt[w] == watch_copies_r[w]) answered_nxt[w] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    watch_r        <= i_watch;
    watch_copies_r <= i_watch_copies;
    if (!i_rst_n) begin
      issued_r      <= '0;
      answered_r    <= '0;
      delay_valid_r <= '0;
    end else begin
      issued_r      <= issued_nxt;
      answered_r    <= answered_nxt;
      delay_valid_r <= {delay_valid_r[LATENCY-2:0], i_ref_upd[1].valid, i_ref_upd[0].valid};
    end
    delay_tail_r <= {delay_tail_r[LATENCY-2:0], i_ref_upd[1].tail, i_ref_upd[0].tail};
  end

  // legal environment
`ifdef FORMAL
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) begin
      assume (i_watch == watch_r);
      assume (i_watch_copies == watch_copies_r);
    end
    for (int w = 0; w < 2; w++) begin
      assume (i_watch[w][CELL_W-1:BANK_W+ROW_BITS] == '0);
      assume (i_watch_copies[w] >= REF_W'(2) && i_watch_copies[w] <= REF_W'(NUM_PORTS));
    end
    assume (i_watch[0] != i_watch[1]);
    for (int lane = 0; lane < 2; lane++) begin
      if (i_ref_upd[lane].valid) begin
        assume (i_rst_n && init_done);
        assume (hit[0][lane] || hit[1][lane]);
        assume (!hit[0][lane] || i_ref_upd[lane].copies == i_watch_copies[0]);
        assume (!hit[1][lane] || i_ref_upd[lane].copies == i_watch_copies[1]);
      end
    end
    if (i_ref_upd[0].valid && i_ref_upd[1].valid) begin
      assume (i_ref_upd[0].tail[BANK_W-1:0] != i_ref_upd[1].tail[BANK_W-1:0]);
    end
  end
`endif

  // the answer that completes a watched packet is the one after its last copy
  for (genvar w = 0; w < 2; w++) begin : gen_watch
    for (genvar lane = 0; lane < 2; lane++) begin : gen_lane
      logic [REF_W-1:0] answered_before;

      assign answered_before = (lane == 1 && answer_hit[w][0]) ?
          ((answered_r[w] + 1'b1 == watch_copies_r[w]) ? '0 : answered_r[w] + 1'b1) : answered_r[w];

      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !answer_hit[w][lane] || o_ref_ret[lane].last == (answered_before + 1'b1 == watch_copies_r[w]));
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane_answer
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ref_ret[lane].valid == delay_valid_r[LATENCY-1][lane]);
  end

endmodule
