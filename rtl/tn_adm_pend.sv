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
    output logic          [ NUM_PORTS-1:0][NUM_CLASSES-1:0][PEND_CNT_W-1:0] o_group,
    output logic          [ NUM_PORTS-1:0][NUM_CLASSES-1:0][PEND_CNT_W-1:0] o_class
);

  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES);

  logic [PEND_CNT_W-1:0] used_r;
  logic [PEND_CNT_W-1:0] used_nxt;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][PEND_CNT_W-1:0] group_r;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][PEND_CNT_W-1:0] group_nxt;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][PEND_CNT_W-1:0] class_r;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][PEND_CNT_W-1:0] class_nxt;
  logic wrap;

  always_comb begin
    used_nxt  = used_r;
    group_nxt = group_r;
    class_nxt = class_r;
    wrap      = 1'b0;

    // entries taken at the decision
    for (int k = 0; k < NUM_LANES; k++) begin
      logic [ PORT_IDX_W-1:0] port;
      logic [CLASS_IDX_W-1:0] tc;
      logic [CLASS_IDX_W-1:0] group;
      port  = i_take_port[k][PORT_IDX_W-1:0];
      tc    = i_take_tc[k][CLASS_IDX_W-1:0];
      group = i_take_pg[k][CLASS_IDX_W-1:0];
      if (i_take[k]) begin
        wrap |= used_nxt == PEND_CNT_W'(PEND_DEPTH);
        used_nxt += 1'b1;
        group_nxt[port][group] += 1'b1;
        class_nxt[port][tc] += 1'b1;
      end
    end

    // entries whose last copy reached its queue
    for (int k = 0; k < NUM_LANES; k++) begin
      logic [ PORT_IDX_W-1:0] port;
      logic [CLASS_IDX_W-1:0] tc;
      logic [CLASS_IDX_W-1:0] group;
      port  = i_done[k].port[PORT_IDX_W-1:0];
      tc    = i_done[k].tc[CLASS_IDX_W-1:0];
      group = i_done[k].pg[CLASS_IDX_W-1:0];
      if (i_done[k].valid) begin
        wrap |= used_nxt == '0 || group_nxt[port][group] == '0 || class_nxt[port][tc] == '0;
        used_nxt -= 1'b1;
        group_nxt[port][group] -= 1'b1;
        class_nxt[port][tc] -= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r  <= '0;
      group_r <= '0;
      class_r <= '0;
    end else begin
      used_r  <= used_nxt;
      group_r <= group_nxt;
      class_r <= class_nxt;
    end
  end

  assign o_used  = used_r;
  assign o_group = group_r;
  assign o_class = class_r;

  a_pend_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wrap);

  a_pend_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= PEND_CNT_W'(PEND_DEPTH));
endmodule
