module tn_adm_queue_port
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned PORT_IDX_W  = $clog2(NUM_PORTS),
    localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES),
    localparam int unsigned COPY_CNT_W  = $clog2(NUM_PORTS + 1),
    localparam int unsigned ALPHA_VAL_W = COUNT_W + ALPHA_MAX - ALPHA_ONE,
    localparam int unsigned SLACK_W     = ALPHA_VAL_W + 4
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic        [  PORT_IDX_W-1:0]                  i_port,
    // decisions on the outputs and registered dequeues
    input  logic        [             1:0]                  i_admit,
    input  logic        [             1:0]                  i_copy,
    input  logic        [             1:0][ COPY_CNT_W-1:0] i_copies,
    input  logic        [             1:0][CLASS_IDX_W-1:0] i_tc,
    input  logic        [             1:0][    NCELL_W-1:0] i_cells,
    input  logic        [             1:0][     PORT_W-1:0] i_src_port,
    input  logic        [             1:0][    CLASS_W-1:0] i_pg,
    input  tn_enq_t     [             1:0]                  i_deq,
    // egress profiles, config stage
    input  tn_q_cfg_t   [NUM_PROFILES-1:0]                  i_q_cfg,
    input  logic        [ NUM_CLASSES-1:0][  PROFILE_W-1:0] i_q_profile,
    input  logic        [             1:0][CLASS_IDX_W-1:0] i_sel_tc,
    input  tn_color_e   [             1:0]                  i_color,
    // lookup stage
    input  logic        [             1:0][CLASS_IDX_W-1:0] i_cfg_tc,
    input  logic        [     COUNT_W-1:0]                  i_free_cells,
    input  logic        [     COUNT_W-1:0]                  i_free_desc,
    // slack stage
    input  logic        [             1:0][CLASS_IDX_W-1:0] i_look_tc,
    output logic        [ NUM_CLASSES-1:0][    COUNT_W-1:0] o_ing_desc,
    output logic        [ NUM_CLASSES-1:0][    COUNT_W-1:0] o_q_cells,
    output logic        [ NUM_CLASSES-1:0][    COUNT_W-1:0] o_q_desc,
    output logic        [             1:0]                  o_lossless,
    output logic signed [             1:0][    SLACK_W-1:0] o_slack_cells,
    output logic signed [             1:0][    SLACK_W-1:0] o_slack_mark,
    output logic signed [             1:0][    SLACK_W-1:0] o_slack_desc,
    output logic                                            o_wrap
);

  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned QUEUE_IDX_W = PORT_IDX_W + CLASS_IDX_W;
  localparam int unsigned DELTA_W = NCELL_W + 4;
  localparam int unsigned SUM_W = COUNT_W + NCELL_W + 3;

  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    logic signed [DELTA_W-1:0] cells;
    logic signed [DELTA_W-1:0] desc;
  } adm_delta_t;

  // egress profile fields of one queue, picked per lane
  typedef struct packed {
    logic               lossless;
    logic [ALPHA_W-1:0] cell_code;
    logic [ALPHA_W-1:0] desc_code;
    logic [COUNT_W-1:0] cell_min;
    logic [COUNT_W-1:0] desc_min;
    logic [COUNT_W-1:0] mark;
  } adm_qsel_t;

  logic        [NUM_CLASSES-1:0][    COUNT_W-1:0] dpg_r;
  logic        [NUM_CLASSES-1:0][    COUNT_W-1:0] dpg_nxt;
  logic        [NUM_CLASSES-1:0][    COUNT_W-1:0] qcells_r;
  logic        [NUM_CLASSES-1:0][    COUNT_W-1:0] qcells_nxt;
  logic        [NUM_CLASSES-1:0][    COUNT_W-1:0] qdesc_r;
  logic        [NUM_CLASSES-1:0][    COUNT_W-1:0] qdesc_nxt;
  logic        [NUM_CLASSES-1:0]                  dpg_wrap;
  logic        [NUM_CLASSES-1:0]                  qcells_wrap;
  logic        [NUM_CLASSES-1:0]                  qdesc_wrap;

  adm_qsel_t   [  NUM_LANES-1:0]                  qsel_r;
  adm_qsel_t   [  NUM_LANES-1:0]                  qsel_nxt;
  logic        [  NUM_LANES-1:0][ALPHA_VAL_W-1:0] cell_alpha;
  logic        [  NUM_LANES-1:0][ALPHA_VAL_W-1:0] desc_alpha;
  logic        [  NUM_LANES-1:0]                  lossless_r;
  logic        [  NUM_LANES-1:0][  ALPHA_VAL_W:0] thr_cells_r;
  logic        [  NUM_LANES-1:0][  ALPHA_VAL_W:0] thr_desc_r;
  logic        [  NUM_LANES-1:0][    COUNT_W-1:0] thr_mark_r;

  logic        [  NUM_LANES-1:0][    COUNT_W-1:0] look_cells_r;
  logic        [  NUM_LANES-1:0][    COUNT_W-1:0] look_desc_r;
  adm_delta_t  [  NUM_LANES-1:0]                  look_delta_r;
  adm_delta_t  [  NUM_LANES-1:0]                  now_delta;
  logic signed [  NUM_LANES-1:0][    SLACK_W-1:0] slack_cells_r;
  logic signed [  NUM_LANES-1:0][    SLACK_W-1:0] slack_cells_nxt;
  logic signed [  NUM_LANES-1:0][    SLACK_W-1:0] slack_mark_r;
  logic signed [  NUM_LANES-1:0][    SLACK_W-1:0] slack_mark_nxt;
  logic signed [  NUM_LANES-1:0][    SLACK_W-1:0] slack_desc_r;
  logic signed [  NUM_LANES-1:0][    SLACK_W-1:0] slack_desc_nxt;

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

  // counter changes of this cycle as seen by queue (i_port, tc)
  function automatic adm_delta_t queue_delta(
      input logic [PORT_IDX_W-1:0] port, input logic [CLASS_IDX_W-1:0] tc,
      input logic [NUM_LANES-1:0] admit, input logic [NUM_LANES-1:0] copy,
      input logic [NUM_LANES-1:0][CLASS_IDX_W-1:0] lane_tc,
      input logic [NUM_LANES-1:0][NCELL_W-1:0] cells, input tn_enq_t [NUM_LANES-1:0] deq);
    adm_delta_t delta;
    delta = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (admit[k] && copy[k] && lane_tc[k] == tc) begin
        delta.cells = delta.cells + DELTA_W'(cells[k]);
        delta.desc  = delta.desc + 1'b1;
      end
      if (deq[k].valid && deq[k].qid[QUEUE_IDX_W-1:0] == QUEUE_IDX_W'({port, tc})) begin
        delta.cells = delta.cells - DELTA_W'(deq[k].desc.cells);
        delta.desc  = delta.desc - 1'b1;
      end
    end
    return delta;
  endfunction

  // queue counters of this egress port, descriptor counters of this ingress port
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [QUEUE_IDX_W-1:0] queue;
      sum_t group_up;
      sum_t group_down;
      sum_t cells_up;
      sum_t cells_down;
      sum_t desc_up;
      sum_t desc_down;
      queue = QUEUE_IDX_W'({i_port, CLASS_IDX_W'(c)});
      group_up = '0;
      group_down = '0;
      cells_up = '0;
      cells_down = '0;
      desc_up = '0;
      desc_down = '0;
      for (int k = 0; k < NUM_LANES; k++) begin
        if (i_admit[k] && i_src_port[k][PORT_IDX_W-1:0] == i_port
            && i_pg[k][CLASS_IDX_W-1:0] == CLASS_IDX_W'(c)) begin
          group_up += sum_t'(i_copies[k]);
        end
        if (i_deq[k].valid && i_deq[k].desc.port[PORT_IDX_W-1:0] == i_port
            && i_deq[k].desc.pg[CLASS_IDX_W-1:0] == CLASS_IDX_W'(c)) begin
          group_down += sum_t'(1);
        end

        if (i_admit[k] && i_copy[k] && i_tc[k] == CLASS_IDX_W'(c)) begin
          cells_up += sum_t'(i_cells[k]);
          desc_up += sum_t'(1);
        end
        if (i_deq[k].valid && i_deq[k].qid[QUEUE_IDX_W-1:0] == queue) begin
          cells_down += sum_t'(i_deq[k].desc.cells);
          desc_down += sum_t'(1);
        end
      end
      {dpg_wrap[c], dpg_nxt[c]} = update(dpg_r[c], group_up, group_down);
      {qcells_wrap[c], qcells_nxt[c]} = update(qcells_r[c], cells_up, cells_down);
      {qdesc_wrap[c], qdesc_nxt[c]} = update(qdesc_r[c], desc_up, desc_down);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dpg_r    <= '0;
      qcells_r <= '0;
      qdesc_r  <= '0;
    end else begin
      dpg_r    <= dpg_nxt;
      qcells_r <= qcells_nxt;
      qdesc_r  <= qdesc_nxt;
    end
  end

  // egress profile of queue (i_port, tc) per lane, config stage
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      tn_q_cfg_t qcfg;
      qcfg = i_q_cfg[i_q_profile[i_sel_tc[l]]];
      qsel_nxt[l].lossless = qcfg.lossless;
      case (i_color[l])
        COLOR_GREEN: qsel_nxt[l].cell_code = qcfg.alpha[0];
        COLOR_YELLOW: qsel_nxt[l].cell_code = qcfg.alpha[1];
        default: qsel_nxt[l].cell_code = qcfg.alpha[2];
      endcase
      qsel_nxt[l].desc_code = qcfg.desc_alpha;
      qsel_nxt[l].cell_min = qcfg.min;
      qsel_nxt[l].desc_min = qcfg.desc_min;
      qsel_nxt[l].mark = qcfg.mark;
    end
  end

  // thresholds and counts, lookup stage
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_alpha
    tn_adm_alpha u_cell_alpha (
        .i_code (qsel_r[l].cell_code),
        .i_free (i_free_cells),
        .o_value(cell_alpha[l])
    );

    tn_adm_alpha u_desc_alpha (
        .i_code (qsel_r[l].desc_code),
        .i_free (i_free_desc),
        .o_value(desc_alpha[l])
    );
  end

  always_ff @(posedge i_clk) begin
    qsel_r <= qsel_nxt;
    for (int l = 0; l < NUM_LANES; l++) begin
      lossless_r[l]   <= qsel_r[l].lossless;
      thr_cells_r[l]  <= (ALPHA_VAL_W + 1)'(qsel_r[l].cell_min) + (ALPHA_VAL_W + 1)'(cell_alpha[l]);
      thr_desc_r[l]   <= (ALPHA_VAL_W + 1)'(qsel_r[l].desc_min) + (ALPHA_VAL_W + 1)'(desc_alpha[l]);
      thr_mark_r[l]   <= qsel_r[l].mark;
      look_cells_r[l] <= qcells_r[i_cfg_tc[l]];
      look_desc_r[l]  <= qdesc_r[i_cfg_tc[l]];
      look_delta_r[l] <= queue_delta(i_port, i_cfg_tc[l], i_admit, i_copy, i_tc, i_cells, i_deq);
    end
  end

  // slack stage
  // The lookup missed the counter updates of its own cycle and of this one, so both are added
  // here. Slack is the room left under a limit, a copy is over it when slack <= pending.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic signed [SLACK_W-1:0] cells_before;
      logic signed [SLACK_W-1:0] desc_before;
      now_delta[l] = queue_delta(i_port, i_look_tc[l], i_admit, i_copy, i_tc, i_cells, i_deq);
      cells_before = $signed(SLACK_W'(look_cells_r[l])) + SLACK_W'(look_delta_r[l].cells) +
          SLACK_W'(now_delta[l].cells);
      desc_before = $signed(SLACK_W'(look_desc_r[l])) + SLACK_W'(look_delta_r[l].desc) +
          SLACK_W'(now_delta[l].desc);
      slack_cells_nxt[l] = $signed(SLACK_W'(thr_cells_r[l])) - cells_before;
      slack_mark_nxt[l] = $signed(SLACK_W'(thr_mark_r[l])) - cells_before;
      slack_desc_nxt[l] = $signed(SLACK_W'(thr_desc_r[l])) - desc_before;
    end
  end

  always_ff @(posedge i_clk) begin
    slack_cells_r <= slack_cells_nxt;
    slack_mark_r  <= slack_mark_nxt;
    slack_desc_r  <= slack_desc_nxt;
  end

  assign o_ing_desc = dpg_r;
  assign o_q_cells = qcells_r;
  assign o_q_desc = qdesc_r;
  assign o_lossless = lossless_r;
  assign o_slack_cells = slack_cells_r;
  assign o_slack_mark = slack_mark_r;
  assign o_slack_desc = slack_desc_r;
  assign o_wrap = dpg_wrap != '0 || qcells_wrap != '0 || qdesc_wrap != '0;
endmodule
