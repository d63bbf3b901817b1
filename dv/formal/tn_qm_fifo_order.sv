module tn_qm_fifo_order #(
    parameter  int unsigned WIDTH      = 64,
    parameter  int unsigned DEPTH      = 16,
    parameter  int unsigned LANES      = 4,
    localparam int unsigned CNT_W      = $clog2(DEPTH + 1),
    localparam int unsigned LANE_W     = $clog2(LANES),
    localparam int unsigned RING_DEPTH = DEPTH / LANES,
    localparam int unsigned RING_PTR_W = $clog2(RING_DEPTH)
) (
    input  logic                                         i_check,
    output logic                                         o_ok,
    input  logic [ CNT_W-1:0]                            i_count,
    input  logic [LANE_W-1:0]                            i_wr_lane,
    input  logic [LANE_W-1:0]                            i_rd_lane,
    input  logic [ LANES-1:0][RING_PTR_W-1:0]            i_ring_wr,
    input  logic [ LANES-1:0][RING_PTR_W-1:0]            i_ring_rd,
    input  logic [ LANES-1:0][RING_DEPTH-1:0][WIDTH-1:0] i_ring,
    output logic [ DEPTH-1:0][     WIDTH-1:0]            o_entry
);

  // entries by age, the oldest first
  always_comb begin
    logic [LANE_W-1:0] lane;
    logic [RING_PTR_W-1:0] row;
    for (int age = 0; age < DEPTH; age++) begin
      lane = i_rd_lane + LANE_W'(age);
      row = i_ring_rd[lane] + RING_PTR_W'(age / LANES);
      o_entry[age] = i_ring[lane][row];
    end
  end

  // ring pointers agree with the count
  always_comb begin
    logic [LANE_W-1:0] offset;
    logic [CNT_W:0] held;
    o_ok = 32'(i_count) <= DEPTH && i_wr_lane == i_rd_lane + LANE_W'(i_count);
    for (int r = 0; r < LANES; r++) begin
      offset = LANE_W'(r) - i_rd_lane;
      held   = ((CNT_W + 1)'(i_count) + (CNT_W + 1)'(LANES - 1) - (CNT_W + 1)'(offset)) >> LANE_W;
      if ((CNT_W + 1)'(offset) >= (CNT_W + 1)'(i_count)) held = '0;
      if (RING_PTR_W'(i_ring_wr[r] - i_ring_rd[r]) != RING_PTR_W'(held)) o_ok = 1'b0;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_check) assert (o_ok);
  end
`endif

endmodule
