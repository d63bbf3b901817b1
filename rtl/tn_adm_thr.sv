module tn_adm_thr
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES),
    localparam int unsigned ALPHA_VAL_W = COUNT_W + ALPHA_MAX - ALPHA_ONE
) (
    input  logic                                                         i_clk,
    input  tn_q_cfg_t [NUM_PROFILES-1:0]                                 i_q_cfg,
    input  logic      [  NUM_QUEUES-1:0][  PROFILE_W-1:0]                i_q_profile,
    input  logic      [             1:0][CLASS_IDX_W-1:0]                i_tc,
    input  tn_color_e [             1:0]                                 i_color,
    input  logic      [     COUNT_W-1:0]                                 i_free_cells,
    input  logic      [     COUNT_W-1:0]                                 i_free_desc,
    output logic      [             1:0][  NUM_PORTS-1:0]                o_lossless,
    output logic      [             1:0][  NUM_PORTS-1:0][ALPHA_VAL_W:0] o_cells,
    output logic      [             1:0][  NUM_PORTS-1:0][ALPHA_VAL_W:0] o_desc,
    output logic      [             1:0][  NUM_PORTS-1:0][  COUNT_W-1:0] o_mark
);

  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);

  // egress profile fields of one queue, picked per lane and port
  typedef struct packed {
    logic               lossless;
    logic [ALPHA_W-1:0] cell_code;
    logic [ALPHA_W-1:0] desc_code;
    logic [COUNT_W-1:0] cell_min;
    logic [COUNT_W-1:0] desc_min;
    logic [COUNT_W-1:0] mark;
  } adm_qsel_t;

  adm_qsel_t [NUM_LANES-1:0][NUM_PORTS-1:0]                  qsel_r;
  adm_qsel_t [NUM_LANES-1:0][NUM_PORTS-1:0]                  qsel_nxt;
  logic      [NUM_LANES-1:0][NUM_PORTS-1:0][ALPHA_VAL_W-1:0] cell_alpha;
  logic      [NUM_LANES-1:0][NUM_PORTS-1:0][ALPHA_VAL_W-1:0] desc_alpha;
  logic      [NUM_LANES-1:0][NUM_PORTS-1:0]                  lossless_r;
  logic      [NUM_LANES-1:0][NUM_PORTS-1:0][  ALPHA_VAL_W:0] cells_r;
  logic      [NUM_LANES-1:0][NUM_PORTS-1:0][  ALPHA_VAL_W:0] desc_r;
  logic      [NUM_LANES-1:0][NUM_PORTS-1:0][    COUNT_W-1:0] mark_r;

  // egress profile of every queue (e, tc), config stage
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        tn_q_cfg_t qcfg;
        qcfg = i_q_cfg[i_q_profile[{PORT_IDX_W'(e), i_tc[l]}]];
        qsel_nxt[l][e].lossless = qcfg.lossless;
        case (i_color[l])
          COLOR_GREEN: qsel_nxt[l][e].cell_code = qcfg.alpha[0];
          COLOR_YELLOW: qsel_nxt[l][e].cell_code = qcfg.alpha[1];
          default: qsel_nxt[l][e].cell_code = qcfg.alpha[2];
        endcase
        qsel_nxt[l][e].desc_code = qcfg.desc_alpha;
        qsel_nxt[l][e].cell_min = qcfg.min;
        qsel_nxt[l][e].desc_min = qcfg.desc_min;
        qsel_nxt[l][e].mark = qcfg.mark;
      end
    end
  end

  // thresholds, lookup stage
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_alpha
    for (genvar e = 0; e < NUM_PORTS; e++) begin : g_port_alpha
      tn_adm_alpha u_cell_alpha (
          .i_code (qsel_r[l][e].cell_code),
          .i_free (i_free_cells),
          .o_value(cell_alpha[l][e])
      );

      tn_adm_alpha u_desc_alpha (
          .i_code (qsel_r[l][e].desc_code),
          .i_free (i_free_desc),
          .o_value(desc_alpha[l][e])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    qsel_r <= qsel_nxt;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        lossless_r[l][e] <= qsel_r[l][e].lossless;
        cells_r[l][e] <= (ALPHA_VAL_W + 1)'(qsel_r[l][e].cell_min)
            + (ALPHA_VAL_W + 1)'(cell_alpha[l][e]);
        desc_r[l][e] <= (ALPHA_VAL_W + 1)'(qsel_r[l][e].desc_min)
            + (ALPHA_VAL_W + 1)'(desc_alpha[l][e]);
        mark_r[l][e] <= qsel_r[l][e].mark;
      end
    end
  end

  assign o_lossless = lossless_r;
  assign o_cells = cells_r;
  assign o_desc = desc_r;
  assign o_mark = mark_r;
endmodule
