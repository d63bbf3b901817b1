module tn_adm_queue
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CELLS   = 32768,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic [        1:0]                i_admit,
    input  logic [        1:0][NUM_PORTS-1:0] i_copies,
    input  logic [        1:0]                i_deq,
    output logic [COUNT_W-1:0]                o_desc_used,
    output logic [COUNT_W-1:0]                o_free_desc,
    output logic                              o_wrap
);

  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned DESC_CAP = NUM_CELLS - NUM_QUEUES;
  localparam int unsigned COPY_CNT_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned FREE_W = COUNT_W + 2;
  localparam int unsigned SUM_W = COUNT_W + NCELL_W + 3;

  typedef logic signed [SUM_W-1:0] sum_t;

  logic [COUNT_W-1:0] dused_r;
  logic [COUNT_W-1:0] dused_nxt;
  logic [COUNT_W-1:0] free_desc_r;
  logic [COUNT_W-1:0] free_desc_nxt;
  logic dused_wrap;

  // Admissions are added before dequeues are taken away, so the top is checked on the sum of
  // the admissions alone. A count that would leave [0, max] is held at the bound it passed.
  function automatic logic [COUNT_W:0] update(input logic [COUNT_W-1:0] count, input sum_t up,
                                              input sum_t down);
    sum_t raised;
    sum_t sum;
    logic wrap;
    raised = sum_t'(count) + up;
    sum = raised - down;
    wrap = sum < 0 || raised > sum_t'({COUNT_W{1'b1}});
    if (sum < 0) return {wrap, COUNT_W'(0)};
    if (sum > sum_t'({COUNT_W{1'b1}})) return {wrap, {COUNT_W{1'b1}}};
    return {wrap, sum[COUNT_W-1:0]};
  endfunction

  // descriptors in use
  always_comb begin
    logic [NUM_LANES-1:0][COPY_CNT_W-1:0] copies;
    sum_t used_up;
    sum_t used_down;
    used_up   = '0;
    used_down = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      // held in an unsigned count first, because a size cast keeps the sign of $countones
      copies[k] = COPY_CNT_W'($countones(i_copies[k]));
      if (i_admit[k]) used_up += sum_t'(copies[k]);
      if (i_deq[k]) used_down += sum_t'(1);
    end
    {dused_wrap, dused_nxt} = update(dused_r, used_up, used_down);
  end

  // free descriptor count less the margin
  always_comb begin
    logic signed [FREE_W-1:0] desc_left;
    desc_left = $signed(FREE_W'(DESC_CAP)) - $signed(FREE_W'(dused_r)) -
        $signed(FREE_W'(FREE_MARGIN));
    free_desc_nxt = desc_left < 0 ? '0 : COUNT_W'(desc_left);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dused_r     <= '0;
      free_desc_r <= '0;
    end else begin
      dused_r     <= dused_nxt;
      free_desc_r <= free_desc_nxt;
    end
  end

  assign o_desc_used = dused_r;
  assign o_free_desc = free_desc_r;
  assign o_wrap = dused_wrap;
endmodule
