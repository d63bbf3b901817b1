module tn_adm_queue_port
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned PORT_IDX_W  = $clog2(NUM_PORTS),
    localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES),
    localparam int unsigned COPY_CNT_W  = $clog2(NUM_PORTS + 1),
    localparam int unsigned ALPHA_VAL_W = COUNT_W + ALPHA_MAX - ALPHA_ONE,
    localparam int unsigned SLACK_W     = ALPHA_VAL_W + 4,
    localparam int unsigned NUM_HITS    = 4
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  logic    [  PORT_IDX_W-1:0]                                  i_port,
    // decisions on the outputs and registered dequeues
    input  logic    [             1:0]                                  i_admit,
    input  logic    [             1:0]                                  i_copy,
    // copy masks of the output stage, from register copies in tn_adm_pool
    input  logic    [             1:0][   NUM_PORTS-1:0]                i_copies,
    input  logic    [             1:0][ CLASS_IDX_W-1:0]                i_tc,
    input  logic    [             1:0][     NCELL_W-1:0]                i_cells,
    input  logic    [             1:0][      PORT_W-1:0]                i_src_port,
    input  logic    [             1:0][     CLASS_W-1:0]                i_pg,
    input  tn_enq_t [             1:0]                                  i_deq,
    // egress profile of each lane's queue, config stage
    input  logic    [ NUM_CLASSES-1:0][   PROFILE_W-1:0]                i_q_profile,
    input  logic    [             1:0][ CLASS_IDX_W-1:0]                i_sel_tc,
    // lookup stage
    input  logic    [             1:0][ CLASS_IDX_W-1:0]                i_cfg_tc,
    input  logic    [             1:0][NUM_PROFILES-1:0][ALPHA_VAL_W:0] i_thr_cells,
    input  logic    [NUM_PROFILES-1:0][   ALPHA_VAL_W:0]                i_thr_desc,
    input  logic    [NUM_PROFILES-1:0][     COUNT_W-1:0]                i_thr_mark,
    input  logic    [NUM_PROFILES-1:0]                                  i_lossless,
    // slack stage
    input  logic    [             1:0][ CLASS_IDX_W-1:0]                i_look_tc,
    output logic    [ NUM_CLASSES-1:0][     COUNT_W-1:0]                o_ing_desc,
    output logic    [ NUM_CLASSES-1:0][     COUNT_W-1:0]                o_q_cells,
    output logic    [ NUM_CLASSES-1:0][     COUNT_W-1:0]                o_q_desc,
    output logic    [             1:0]                                  o_lossless,
    input  logic    [             1:0][     NCELL_W-1:0]                i_slack_cells,
    input  logic    [     NCELL_W-1:0]                                  i_look_first_cells,
    // decision stage, one bit per hit pattern of the decisions before
    output logic    [             1:0][    NUM_HITS-1:0]                o_over_cells,
    output logic    [             1:0][    NUM_HITS-1:0]                o_marked,
    output logic    [             1:0][    NUM_HITS-1:0]                o_over_desc,
    output logic    [    NUM_HITS-1:0]                                  o_over_cells_first,
    output logic    [    NUM_HITS-1:0]                                  o_marked_first,
    output logic    [    NUM_HITS-1:0]                                  o_over_desc_first,
    output logic                                                        o_wrap
);

  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned QUEUE_IDX_W = PORT_IDX_W + CLASS_IDX_W;
  localparam int unsigned DELTA_W = NCELL_W + 4;
  localparam int unsigned PEND_W = NCELL_W + 3;
  typedef logic [COUNT_STEP_W-1:0] step_t;

  typedef struct packed {
    logic signed [DELTA_W-1:0] cells;
    logic signed [DELTA_W-1:0] desc;
  } adm_delta_t;

  logic        [NUM_CLASSES-1:0][   COUNT_W-1:0] dpg_r;
  logic        [NUM_CLASSES-1:0][   COUNT_W-1:0] dpg_nxt;
  logic        [NUM_CLASSES-1:0][   COUNT_W-1:0] qcells_r;
  logic        [NUM_CLASSES-1:0][   COUNT_W-1:0] qcells_nxt;
  logic        [NUM_CLASSES-1:0][   COUNT_W-1:0] qdesc_r;
  logic        [NUM_CLASSES-1:0][   COUNT_W-1:0] qdesc_nxt;
  logic        [NUM_CLASSES-1:0]                 dpg_wrap;
  logic        [NUM_CLASSES-1:0]                 qcells_wrap;
  logic        [NUM_CLASSES-1:0]                 qdesc_wrap;
  logic                                          wrap_r;

  logic        [  NUM_LANES-1:0][ PROFILE_W-1:0] profile_r;
  logic        [  NUM_LANES-1:0]                 lossless_r;
  logic        [  NUM_LANES-1:0][ ALPHA_VAL_W:0] thr_cells_r;
  logic        [  NUM_LANES-1:0][ ALPHA_VAL_W:0] thr_desc_r;
  logic        [  NUM_LANES-1:0][   COUNT_W-1:0] thr_mark_r;

  logic signed [  NUM_LANES-1:0][   SLACK_W-1:0] look_cells_r;
  logic signed [  NUM_LANES-1:0][   SLACK_W-1:0] look_desc_r;
  adm_delta_t  [  NUM_LANES-1:0]                 now_delta;
  logic signed [  NUM_LANES-1:0][   SLACK_W-1:0] slack_cells_nxt;
  logic signed [  NUM_LANES-1:0][   SLACK_W-1:0] slack_mark_nxt;
  logic signed [  NUM_LANES-1:0][   SLACK_W-1:0] slack_desc_nxt;
  logic        [  NUM_LANES-1:0][  NUM_HITS-1:0] over_cells_r;
  logic        [  NUM_LANES-1:0][  NUM_HITS-1:0] marked_r;
  logic        [  NUM_LANES-1:0][  NUM_HITS-1:0] over_desc_r;
  logic        [   NUM_HITS-1:0]                 over_cells_first_r;
  logic        [   NUM_HITS-1:0]                 marked_first_r;
  logic        [   NUM_HITS-1:0]                 over_desc_first_r;
  logic        [  NUM_LANES-1:0][COPY_CNT_W-1:0] copy_count;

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
    for (int k = 0; k < NUM_LANES; k++) begin
      copy_count[k] = COPY_CNT_W'(tn_count_copies(MAX_PORTS'(i_copies[k])));
    end

    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [QUEUE_IDX_W-1:0] queue;
      step_t group_up;
      step_t group_down;
      step_t cells_up;
      step_t cells_down;
      step_t desc_up;
      step_t desc_down;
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
          group_up += step_t'(copy_count[k]);
        end
        if (i_deq[k].valid && i_deq[k].desc.port[PORT_IDX_W-1:0] == i_port
            && i_deq[k].desc.pg[CLASS_IDX_W-1:0] == CLASS_IDX_W'(c)) begin
          group_down += step_t'(1);
        end

        if (i_admit[k] && i_copy[k] && i_tc[k] == CLASS_IDX_W'(c)) begin
          cells_up += step_t'(i_cells[k]);
          desc_up += step_t'(1);
        end
        if (i_deq[k].valid && i_deq[k].qid[QUEUE_IDX_W-1:0] == queue) begin
          cells_down += step_t'(i_deq[k].desc.cells);
          desc_down += step_t'(1);
        end
      end
      {dpg_wrap[c], dpg_nxt[c]} = tn_count_step(dpg_r[c], group_up, group_down);
      {qcells_wrap[c], qcells_nxt[c]} = tn_count_step(qcells_r[c], cells_up, cells_down);
      {qdesc_wrap[c], qdesc_nxt[c]} = tn_count_step(qdesc_r[c], desc_up, desc_down);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dpg_r    <= '0;
      qcells_r <= '0;
      qdesc_r  <= '0;
      wrap_r   <= 1'b0;
    end else begin
      dpg_r    <= dpg_nxt;
      qcells_r <= qcells_nxt;
      qdesc_r  <= qdesc_nxt;
      wrap_r   <= dpg_wrap != '0 || qcells_wrap != '0 || qdesc_wrap != '0;
    end
  end

  // egress profile of queue (i_port, tc) per lane, config stage
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      profile_r[l] <= i_q_profile[i_sel_tc[l]];
    end
  end

  // thresholds and counts, lookup stage, with the counter updates of the lookup cycle
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      adm_delta_t delta;
      delta = queue_delta(i_port, i_cfg_tc[l], i_admit, i_copy, i_tc, i_cells, i_deq);
      lossless_r[l]   <= i_lossless[profile_r[l]];
      thr_cells_r[l]  <= i_thr_cells[l][profile_r[l]];
      thr_desc_r[l]   <= i_thr_desc[profile_r[l]];
      thr_mark_r[l]   <= i_thr_mark[profile_r[l]];
      look_cells_r[l] <= $signed(SLACK_W'(qcells_r[i_cfg_tc[l]])) + SLACK_W'(delta.cells);
      look_desc_r[l]  <= $signed(SLACK_W'(qdesc_r[i_cfg_tc[l]])) + SLACK_W'(delta.desc);
    end
  end

  // slack stage
  // Slack is the room left under a limit after the updates of the lookup cycle, and it comes
  // from registers. A copy is over the limit when the slack is at most the updates of this
  // cycle plus the pending copies, which are narrow and arrive late.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      now_delta[l] = queue_delta(i_port, i_look_tc[l], i_admit, i_copy, i_tc, i_cells, i_deq);
      slack_cells_nxt[l] = $signed(SLACK_W'(thr_cells_r[l])) - $signed(look_cells_r[l]);
      slack_mark_nxt[l] = $signed(SLACK_W'(thr_mark_r[l])) - $signed(look_cells_r[l]);
      slack_desc_nxt[l] = $signed(SLACK_W'(thr_desc_r[l])) - $signed(look_desc_r[l]);
    end
  end

  // The decision stage adds the copies decided in the cycle before, which hit this queue in
  // one of four patterns of the two lanes. Each pattern is compared here and one is picked there,
  // which keeps the compares out of the loop from one decision to the next.
  always_ff @(posedge i_clk) begin
    for (int v = 0; v < NUM_HITS; v++) begin
      logic [PEND_W-1:0] cells;
      logic [PEND_W-1:0] desc;
      logic [PEND_W-1:0] cells_first;
      cells = '0;
      desc  = '0;
      for (int k = 0; k < NUM_LANES; k++) begin
        if (v[k]) begin
          cells = cells + PEND_W'(i_slack_cells[k]);
          desc  = desc + 1'b1;
        end
      end
      cells_first = cells + PEND_W'(i_look_first_cells);
      for (int l = 0; l < NUM_LANES; l++) begin
        logic signed [SLACK_W-1:0] cells_after;
        logic signed [SLACK_W-1:0] desc_after;
        cells_after = $signed(SLACK_W'(cells)) + SLACK_W'(now_delta[l].cells);
        desc_after  = $signed(SLACK_W'(desc)) + SLACK_W'(now_delta[l].desc);
        over_cells_r[l][v] <= $signed(slack_cells_nxt[l]) <= cells_after;
        marked_r[l][v]     <= $signed(slack_mark_nxt[l]) <= cells_after;
        over_desc_r[l][v]  <= $signed(slack_desc_nxt[l]) <= desc_after;
      end
      begin
        logic signed [SLACK_W-1:0] cells_after;
        logic signed [SLACK_W-1:0] desc_after;
        cells_after = $signed(SLACK_W'(cells_first)) + SLACK_W'(now_delta[1].cells);
        desc_after  = $signed(SLACK_W'(desc + 1'b1)) + SLACK_W'(now_delta[1].desc);
        over_cells_first_r[v] <= $signed(slack_cells_nxt[1]) <= cells_after;
        marked_first_r[v]     <= $signed(slack_mark_nxt[1]) <= cells_after;
        over_desc_first_r[v]  <= $signed(slack_desc_nxt[1]) <= desc_after;
      end
    end
  end

  assign o_ing_desc = dpg_r;
  assign o_q_cells = qcells_r;
  assign o_q_desc = qdesc_r;
  assign o_lossless = lossless_r;
  assign o_over_cells = over_cells_r;
  assign o_marked = marked_r;
  assign o_over_desc = over_desc_r;
  assign o_over_cells_first = over_cells_first_r;
  assign o_marked_first = marked_first_r;
  assign o_over_desc_first = over_desc_first_r;
  assign o_wrap = wrap_r;
endmodule
