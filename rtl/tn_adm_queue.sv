module tn_adm_queue
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CELLS   = 32768,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned ALPHA_VAL_W = COUNT_W + ALPHA_MAX - ALPHA_ONE
) (
    input  logic                                                          i_clk,
    input  logic                                                          i_rst_n,
    input  logic      [             1:0]                                  i_admit,
    input  logic      [             1:0][   NUM_PORTS-1:0]                i_copies,
    input  logic      [             1:0]                                  i_deq,
    // egress profiles and lane colors, config stage
    input  tn_q_cfg_t [NUM_PROFILES-1:0]                                  i_q_cfg,
    input  tn_color_e [             1:0]                                  i_color,
    // lookup stage
    input  logic      [     COUNT_W-1:0]                                  i_free_cells,
    output logic      [             1:0][NUM_PROFILES-1:0][ALPHA_VAL_W:0] o_thr_cells,
    output logic      [NUM_PROFILES-1:0][   ALPHA_VAL_W:0]                o_thr_desc,
    output logic      [NUM_PROFILES-1:0][     COUNT_W-1:0]                o_thr_mark,
    output logic      [NUM_PROFILES-1:0]                                  o_lossless,
    output logic      [     COUNT_W-1:0]                                  o_desc_used,
    output logic                                                          o_wrap
);

  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned DESC_CAP = NUM_CELLS - NUM_QUEUES;
  localparam int unsigned COPY_CNT_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned FREE_W = COUNT_W + 2;

  typedef logic [COUNT_STEP_W-1:0] step_t;

  logic [COUNT_W-1:0] dused_r;
  logic [COUNT_W-1:0] dused_nxt;
  logic [COUNT_W-1:0] free_desc_r;
  logic [COUNT_W-1:0] free_desc_nxt;
  logic dused_wrap;
  logic wrap_r;

  // egress profile fields, the cell alpha code picked per lane by its color
  typedef struct packed {
    logic               lossless;
    logic [ALPHA_W-1:0] desc_code;
    logic [COUNT_W-1:0] cell_min;
    logic [COUNT_W-1:0] desc_min;
    logic [COUNT_W-1:0] mark;
  } adm_qprof_t;

  adm_qprof_t [NUM_PROFILES-1:0] prof_r;
  logic [NUM_LANES-1:0][NUM_PROFILES-1:0][ALPHA_W-1:0] cell_code_r;
  logic [NUM_LANES-1:0][NUM_PROFILES-1:0][ALPHA_VAL_W-1:0] cell_alpha;
  logic [NUM_PROFILES-1:0][ALPHA_VAL_W-1:0] desc_alpha;

  // descriptors in use
  always_comb begin
    logic [NUM_LANES-1:0][COPY_CNT_W-1:0] copies;
    step_t used_up;
    step_t used_down;
    used_up   = '0;
    used_down = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      // held in an unsigned count first, because a size cast keeps the sign of $countones
      copies[k] = COPY_CNT_W'($countones(i_copies[k]));
      if (i_admit[k]) used_up += step_t'(copies[k]);
      if (i_deq[k]) used_down += step_t'(1);
    end
    {dused_wrap, dused_nxt} = tn_count_step(dused_r, used_up, used_down);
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
      wrap_r      <= 1'b0;
    end else begin
      dused_r     <= dused_nxt;
      free_desc_r <= free_desc_nxt;
      wrap_r      <= dused_wrap;
    end
  end

  // egress thresholds once per profile, config stage then lookup stage
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_PROFILES; i++) begin
      prof_r[i].lossless  <= i_q_cfg[i].lossless;
      prof_r[i].desc_code <= i_q_cfg[i].desc_alpha;
      prof_r[i].cell_min  <= i_q_cfg[i].min;
      prof_r[i].desc_min  <= i_q_cfg[i].desc_min;
      prof_r[i].mark      <= i_q_cfg[i].mark;
      for (int l = 0; l < NUM_LANES; l++) begin
        case (i_color[l])
          COLOR_GREEN: cell_code_r[l][i] <= i_q_cfg[i].alpha[0];
          COLOR_YELLOW: cell_code_r[l][i] <= i_q_cfg[i].alpha[1];
          default: cell_code_r[l][i] <= i_q_cfg[i].alpha[2];
        endcase
      end
    end
  end

  for (genvar i = 0; i < NUM_PROFILES; i++) begin : g_profile
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      tn_adm_alpha u_cell_alpha (
          .i_code (cell_code_r[l][i]),
          .i_free (i_free_cells),
          .o_value(cell_alpha[l][i])
      );
    end

    tn_adm_alpha u_desc_alpha (
        .i_code (prof_r[i].desc_code),
        .i_free (free_desc_r),
        .o_value(desc_alpha[i])
    );
  end

  always_comb begin
    for (int i = 0; i < NUM_PROFILES; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        o_thr_cells[l][i] = (ALPHA_VAL_W + 1)'(prof_r[i].cell_min) +
            (ALPHA_VAL_W + 1)'(cell_alpha[l][i]);
      end
      o_thr_desc[i] = (ALPHA_VAL_W + 1)'(prof_r[i].desc_min) + (ALPHA_VAL_W + 1)'(desc_alpha[i]);
      o_thr_mark[i] = prof_r[i].mark;
      o_lossless[i] = prof_r[i].lossless;
    end
  end

  assign o_desc_used = dused_r;
  assign o_wrap = wrap_r;
endmodule
