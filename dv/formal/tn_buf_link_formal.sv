module tn_buf_link_formal
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 16,
    parameter  int unsigned ROWS       = 8,
    localparam int unsigned LINK_DEPTH = NUM_PORTS,
    localparam int unsigned SKIP_DEPTH = 2 * NUM_PORTS,
    localparam int unsigned COUNT_W    = $clog2(NUM_PORTS + 1)
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [1:0] i_lane_valid,
    input logic [1:0] i_lane_link,
    input logic [1:0] i_lane_here,
    input logic [1:0] i_lane_last,
    input logic [1:0] i_lane_prev
);

  // start in reset
  // the solver takes its first state from this initial value
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // ports are counted, not named: last_r ports have their last cell in this bank, and prev_r
  // ports have the cell before it here, linked to the last one
  logic [COUNT_W-1:0] last_r;
  logic [COUNT_W-1:0] prev_r;
  logic [COUNT_W+1:0] last_nxt;
  logic [COUNT_W+1:0] prev_nxt;
  logic [1:0] link_wr;
  logic [1:0] skip_wr;
  logic [1:0] last_used;
  logic [1:0] prev_used;

  // lane flags: i_lane_last and i_lane_prev say whether the lane's port is one of those counted
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      last_used[lane] = i_lane_valid[lane] && i_lane_last[lane];
      prev_used[lane] = i_lane_valid[lane] && i_lane_prev[lane];
      link_wr[lane]   = last_used[lane] && i_lane_link[lane];
      skip_wr[lane]   = prev_used[lane] && i_lane_link[lane];
    end
    last_nxt = (COUNT_W + 2)'(last_r) - (COUNT_W + 2)'(last_used[0]) - (COUNT_W + 2)'(last_used[1])
        + (COUNT_W + 2)'(i_lane_valid[0] && i_lane_here[0])
        + (COUNT_W + 2)'(i_lane_valid[1] && i_lane_here[1]);
    prev_nxt = (COUNT_W + 2)'(prev_r) - (COUNT_W + 2)'(prev_used[0]) - (COUNT_W + 2)'(prev_used[1])
        + (COUNT_W + 2)'(link_wr[0]) + (COUNT_W + 2)'(link_wr[1]);
  end

  // two lanes are two ports, each counted at most once in a count, and a bank takes one cell
  // write per cycle
  always_comb begin
    assume (!(i_lane_valid[0] && i_lane_valid[1] && i_lane_here[0] && i_lane_here[1]));
    assume (32'(last_used[0]) + 32'(last_used[1]) <= 32'(last_r));
    assume (32'(prev_used[0]) + 32'(prev_used[1]) <= 32'(prev_r));
    assume (32'(last_nxt) <= NUM_PORTS);
    assume (32'(prev_nxt) <= NUM_PORTS);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
      prev_r <= '0;
    end else begin
      last_r <= COUNT_W'(last_nxt);
      prev_r <= COUNT_W'(prev_nxt);
    end
  end

  // rows, link values and reads do not change the queue counts, so they are tied off
  tn_buf_link #(
      .ROWS       (ROWS),
      .QUEUE_DEPTH(LINK_DEPTH)
  ) u_link (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(link_wr),
      .i_wr_row  ('0),
      .i_wr_next ('0),
      .i_rd_en   (1'b0),
      .i_rd_row  ('0),
      .o_rd_next ()
  );

  tn_buf_link #(
      .ROWS       (ROWS),
      .QUEUE_DEPTH(SKIP_DEPTH)
  ) u_skip (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(skip_wr),
      .i_wr_row  ('0),
      .i_wr_next ('0),
      .i_rd_en   (1'b0),
      .i_rd_row  ('0),
      .o_rd_next ()
  );

  // occupancy bounds
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (32'(u_link.count_r) <= LINK_DEPTH);
      assert (32'(u_skip.count_r) <= SKIP_DEPTH);
    end
  end

  // induction strengthening: the queue entries form one run from the head, and a count plus the
  // cells that can still add to it grows past the ports only in a cycle that adds a last cell
  localparam int unsigned LINK_IDX_W = $clog2(LINK_DEPTH);
  localparam int unsigned SKIP_IDX_W = $clog2(SKIP_DEPTH);

  logic [LINK_DEPTH-1:0][LINK_IDX_W-1:0] link_offset;
  logic [SKIP_DEPTH-1:0][SKIP_IDX_W-1:0] skip_offset;

  always_comb begin
    for (int e = 0; e < LINK_DEPTH; e++) link_offset[e] = LINK_IDX_W'(e) - u_link.head_r;
    for (int e = 0; e < SKIP_DEPTH; e++) skip_offset[e] = SKIP_IDX_W'(e) - u_skip.head_r;
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (32'(last_r) <= NUM_PORTS && 32'(prev_r) <= NUM_PORTS);
      assert (32'(u_link.count_r) + 32'(last_r) <= NUM_PORTS + 1);
      assert (32'(u_skip.count_r) + 32'(last_r) + 32'(prev_r) <= 2 * NUM_PORTS + 1);
      assert (u_link.tail_r == u_link.head_r + LINK_IDX_W'(u_link.count_r));
      assert (u_skip.tail_r == u_skip.head_r + SKIP_IDX_W'(u_skip.count_r));
      for (int e = 0; e < LINK_DEPTH; e++) begin
        assert (u_link.valid_r[e] == (32'(link_offset[e]) < 32'(u_link.count_r)));
      end
      for (int e = 0; e < SKIP_DEPTH; e++) begin
        assert (u_skip.valid_r[e] == (32'(skip_offset[e]) < 32'(u_skip.count_r)));
      end
    end
  end

endmodule
