module tn_buf_link_formal
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 16,
    parameter  int unsigned ROWS       = 8,
    localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS),
    localparam int unsigned LINK_DEPTH = NUM_PORTS,
    localparam int unsigned SKIP_DEPTH = 2 * NUM_PORTS
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic [1:0]                 i_lane_valid,
    input logic [1:0][PORT_IDX_W-1:0] i_lane_port,
    input logic [1:0]                 i_lane_link,
    input logic [1:0]                 i_lane_here
);

  // rows, link values and reads do not change the queue counts, so they are tied off

  // start in reset
  // the solver takes its first state from this initial value
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // the two lanes come from two ports, and one bank takes one cell write per cycle
  always_comb begin
    assume (!(i_lane_valid[0] && i_lane_valid[1] && i_lane_port[0] == i_lane_port[1]));
    assume (!(i_lane_valid[0] && i_lane_valid[1] && i_lane_here[0] && i_lane_here[1]));
  end

  // cells of each port that can still take a link or a skip in this bank
  logic [NUM_PORTS-1:0] last_here_r;
  logic [NUM_PORTS-1:0] prev_here_r;
  logic [          1:0] link_wr;
  logic [          1:0] skip_wr;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      link_wr[lane] = i_lane_valid[lane] && i_lane_link[lane] && last_here_r[i_lane_port[lane]];
      skip_wr[lane] = i_lane_valid[lane] && i_lane_link[lane] && prev_here_r[i_lane_port[lane]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_here_r <= '0;
      prev_here_r <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (i_lane_valid[lane]) begin
          last_here_r[i_lane_port[lane]] <= i_lane_here[lane];
          prev_here_r[i_lane_port[lane]] <= i_lane_link[lane] && last_here_r[i_lane_port[lane]];
        end
      end
    end
  end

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

endmodule
