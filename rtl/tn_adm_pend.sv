module tn_adm_pend
  import tn_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 16,
    parameter int unsigned NUM_CLASSES = 8
) (
    input  logic                                                            i_clk,
    input  logic                                                            i_rst_n,
    input  logic          [           1:0]                                  i_take,
    input  logic          [           1:0][     PORT_W-1:0]                 i_take_port,
    input  logic          [           1:0][    CLASS_W-1:0]                 i_take_tc,
    input  logic          [           1:0][    CLASS_W-1:0]                 i_take_pg,
    input  tn_pend_done_t [           1:0]                                  i_done,
    output logic          [PEND_CNT_W-1:0]                                  o_used,
    output logic          [PEND_CNT_W-1:0]                                  o_used_next,
    output logic          [ NUM_PORTS-1:0][NUM_CLASSES-1:0][PEND_CNT_W-1:0] o_group,
    output logic          [ NUM_PORTS-1:0][NUM_CLASSES-1:0][PEND_CNT_W-1:0] o_class,
    output logic                                                            o_wrap
);

  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES);

  localparam int unsigned LANE_CNT_W = 2;
  logic [PEND_CNT_W-1:0] used_r;
  logic [PEND_CNT_W-1:0] used_nxt;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][PEND_CNT_W-1:0] group_r;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][PEND_CNT_W-1:0] group_nxt;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][PEND_CNT_W-1:0] class_r;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][PEND_CNT_W-1:0] class_nxt;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] group_wrap;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] class_wrap;
  logic used_wrap;
  logic wrap_r;

  // count plus takes less releases, held inside [0, max] when it would leave it
  function automatic logic [PEND_CNT_W:0] update(
      input logic [PEND_CNT_W-1:0] count, input logic [LANE_CNT_W-1:0] up,
      input logic [LANE_CNT_W-1:0] down, input logic [PEND_CNT_W-1:0] max);
    logic [PEND_CNT_W:0] raised;
    logic [PEND_CNT_W:0] sum;
    raised = {1'b0, count} + (PEND_CNT_W + 1)'(up);
    sum = raised - (PEND_CNT_W + 1)'(down);
    if (raised < (PEND_CNT_W + 1)'(down)) return {1'b1, PEND_CNT_W'(0)};
    if (sum > {1'b0, max}) return {1'b1, max};
    return {1'b0, sum[PEND_CNT_W-1:0]};
  endfunction

  // takes before releases, every counter from its own hit counts
  always_comb begin
    logic [LANE_CNT_W-1:0] takes;
    logic [LANE_CNT_W-1:0] dones;
    takes = LANE_CNT_W'($countones(i_take));
    dones = '0;
    for (int k = 0; k < NUM_LANES; k++) dones += LANE_CNT_W'(i_done[k].valid);
    {used_wrap, used_nxt} = update(used_r, takes, dones, PEND_CNT_W'(PEND_DEPTH));

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [LANE_CNT_W-1:0] group_up;
        logic [LANE_CNT_W-1:0] group_down;
        logic [LANE_CNT_W-1:0] class_up;
        logic [LANE_CNT_W-1:0] class_down;
        group_up   = '0;
        group_down = '0;
        class_up   = '0;
        class_down = '0;
        for (int k = 0; k < NUM_LANES; k++) begin
          if (i_take[k] && i_take_port[k][PORT_IDX_W-1:0] == PORT_IDX_W'(p)) begin
            group_up += LANE_CNT_W'(i_take_pg[k][CLASS_IDX_W-1:0] == CLASS_IDX_W'(c));
            class_up += LANE_CNT_W'(i_take_tc[k][CLASS_IDX_W-1:0] == CLASS_IDX_W'(c));
          end
          if (i_done[k].valid && i_done[k].port[PORT_IDX_W-1:0] == PORT_IDX_W'(p)) begin
            group_down += LANE_CNT_W'(i_done[k].pg[CLASS_IDX_W-1:0] == CLASS_IDX_W'(c));
            class_down += LANE_CNT_W'(i_done[k].tc[CLASS_IDX_W-1:0] == CLASS_IDX_W'(c));
          end
        end
        {group_wrap[p][c], group_nxt[p][c]} = update(group_r[p][c], group_up, group_down, '1);
        {class_wrap[p][c], class_nxt[p][c]} = update(class_r[p][c], class_up, class_down, '1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r  <= '0;
      group_r <= '0;
      class_r <= '0;
      wrap_r  <= 1'b0;
    end else begin
      used_r  <= used_nxt;
      group_r <= group_nxt;
      class_r <= class_nxt;
      wrap_r  <= used_wrap || group_wrap != '0 || class_wrap != '0;
    end
  end

  assign o_used = used_r;
  assign o_used_next = used_nxt;
  assign o_group = group_r;
  assign o_class = class_r;
  assign o_wrap = wrap_r;

  a_pend_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= PEND_CNT_W'(PEND_DEPTH));
endmodule
