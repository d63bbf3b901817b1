module tn_cell_owner_check
  import tn_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 32768
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic     [1:0]             i_alloc_ok,
    input logic     [1:0][CELL_W-1:0] i_alloc_cell,
    input logic     [1:0]             i_alloc_take,
    input tn_free_t [1:0]             i_free
);
  logic        [NUM_CELLS-1:0] allocated_r;
  logic        [          1:0] take;
  logic        [          1:0] double_alloc;
  logic        [          1:0] double_free;
  logic        [          1:0] out_of_range;
  int unsigned                 double_allocs;
  int unsigned                 double_frees;

  // A testbench that injects a fault on purpose clears this and reads the counts instead.
  bit                          stop_on_error = 1'b1;

  // classify this cycle's allocations and frees against the state before it
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      take[lane] = i_alloc_take[lane] && i_alloc_ok[lane];
      out_of_range[lane] = (take[lane] && 32'(i_alloc_cell[lane]) >= NUM_CELLS)
          || (i_free[lane].valid && 32'(i_free[lane].addr) >= NUM_CELLS);
      double_alloc[lane] = take[lane] && allocated_r[i_alloc_cell[lane]];
      double_free[lane] = i_free[lane].valid && !allocated_r[i_free[lane].addr];
    end

    if (take[0] && take[1] && i_alloc_cell[0] == i_alloc_cell[1]) double_alloc[1] = 1'b1;
    if (i_free[0].valid && i_free[1].valid && i_free[0].addr == i_free[1].addr) begin
      double_free[1] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allocated_r   <= '0;
      double_allocs <= 0;
      double_frees  <= 0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (i_free[lane].valid) allocated_r[i_free[lane].addr] <= 1'b0;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (take[lane]) allocated_r[i_alloc_cell[lane]] <= 1'b1;
      end
      double_allocs <= double_allocs + 32'(double_alloc[0]) + 32'(double_alloc[1]);
      double_frees  <= double_frees + 32'(double_free[0]) + 32'(double_free[1]);
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane_check
    a_no_double_alloc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !stop_on_error) !double_alloc[lane])
    else $error("cell %0d allocated while it is already allocated", i_alloc_cell[lane]);

    a_no_double_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !stop_on_error) !double_free[lane])
    else $error("cell %0d freed while it is free", i_free[lane].addr);

    a_cell_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_of_range[lane])
    else $error("cell index out of range on lane %0d", lane);
  end
endmodule

bind tn_fl tn_cell_owner_check #(
    .NUM_CELLS(NUM_CELLS)
) u_cell_owner (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_alloc_ok  (o_alloc_ok),
    .i_alloc_cell(o_alloc_cell),
    .i_alloc_take(i_alloc_take),
    .i_free      (i_free)
);
