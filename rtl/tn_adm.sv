module tn_adm
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CELLS   = 32768,
    parameter  int unsigned NUM_CLASSES = 8,
    parameter  int unsigned NUM_GROUPS  = 4096,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic                                                             i_clk,
    input  logic                                                             i_rst_n,
    input  tn_pg_cfg_t    [NUM_PROFILES-1:0]                                 i_pg_cfg,
    input  tn_q_cfg_t     [NUM_PROFILES-1:0]                                 i_q_cfg,
    input  logic          [   NUM_PORTS-1:0][NUM_CLASSES-1:0][PROFILE_W-1:0] i_pg_profile,
    input  logic          [  NUM_QUEUES-1:0][  PROFILE_W-1:0]                i_q_profile,
    input  tn_glb_cfg_t                                                      i_glb_cfg,
    input  logic          [   NUM_PORTS-1:0]                                 i_flush,
    input  logic          [  NUM_QUEUES-1:0]                                 i_wd_drop,
    input  tn_charge_t    [             1:0]                                 i_charge,
    input  tn_free_t      [             1:0]                                 i_free,
    input  tn_pkt_t       [             1:0]                                 i_pkt,
    output logic                                                             o_pkt_ready,
    input  logic                                                             i_hold,
    output tn_grp_rd_t    [             1:0]                                 o_grp_rd,
    /* verilator lint_off UNUSEDSIGNAL */
    // bits at and above NUM_PORTS name no port of this build
    input  logic          [             1:0][  MAX_PORTS-1:0]                i_grp_ports,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [   NUM_PORTS-1:0][NUM_CLASSES-1:0]                o_doom,
    output tn_enq_t       [             1:0]                                 o_enq,
    input  logic                                                             i_enq_ready,
    output tn_pend_t      [             1:0]                                 o_pend,
    input  tn_pend_done_t [             1:0]                                 i_pend_done,
    output logic          [     COUNT_W-1:0]                                 o_pend_used,
    output tn_rel_t       [             1:0]                                 o_rel,
    input  logic                                                             i_rel_ready,
    input  tn_enq_t       [             1:0]                                 i_deq,
    output logic          [   NUM_PORTS-1:0][NUM_CLASSES-1:0]                o_xoff,
    output tn_drop_evt_t  [             1:0]                                 o_drop_evt,
    output tn_copy_drop_t [             1:0]                                 o_copy_drop,
    output tn_mark_evt_t  [             1:0]                                 o_mark_evt,
    output logic          [   NUM_PORTS-1:0]                                 o_port_busy,
    output logic          [   NUM_PORTS-1:0][NUM_CLASSES-1:0][  COUNT_W-1:0] o_ing_cells,
    output logic          [   NUM_PORTS-1:0][NUM_CLASSES-1:0][  COUNT_W-1:0] o_ing_desc,
    output logic          [  NUM_QUEUES-1:0][    COUNT_W-1:0]                o_q_cells,
    output logic          [  NUM_QUEUES-1:0][    COUNT_W-1:0]                o_q_desc,
    output logic          [     COUNT_W-1:0]                                 o_shared_used,
    output logic          [     COUNT_W-1:0]                                 o_headroom_used,
    output logic          [     COUNT_W-1:0]                                 o_desc_used,
    output logic                                                             o_error
);

  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned DESC_CAP = NUM_CELLS - NUM_QUEUES;
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES);
  localparam int unsigned QUEUE_IDX_W = $clog2(NUM_QUEUES);
  localparam int unsigned ALPHA_VAL_W = COUNT_W + ALPHA_MAX - ALPHA_ONE;
  localparam int unsigned FREE_W = COUNT_W + 2;
  localparam int unsigned DELTA_W = NCELL_W + 4;
  localparam int unsigned PEND_W = NCELL_W + 3;
  localparam int unsigned SLACK_W = ALPHA_VAL_W + 4;
  localparam int unsigned LIMIT_W = PEND_CNT_W + 2;
  localparam int unsigned COPY_CNT_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned PIPE_CYCLES = 5;
  localparam int unsigned TAG_W = 3;
  localparam int unsigned SKID_W = $clog2(PKT_SKID) + 2;

  typedef logic [NUM_PORTS-1:0] port_mask_t;

  // packet state carried from the configuration stage to the output
  typedef struct packed {
    logic                      valid;
    logic [TAG_W-1:0]          tag;
    tn_drop_e                  reason;
    logic                      mcast;
    logic                      queue_valid;
    logic [PORT_IDX_W-1:0]     dest;
    logic [CLASS_IDX_W-1:0]    tc;
    logic                      lossless;
    logic                      ecn;
    logic signed [LIMIT_W-1:0] pend_limit;
    port_mask_t                copies;
    port_mask_t                flush;
    port_mask_t                watchdog;
    port_mask_t                over_cells;
    port_mask_t                over_desc;
    port_mask_t                mark;
    logic                      entry;
    tn_desc_t                  desc;
  } adm_info_t;

  // egress profile fields of one queue, picked per lane and port
  typedef struct packed {
    logic               lossless;
    logic [ALPHA_W-1:0] cell_code;
    logic [ALPHA_W-1:0] desc_code;
    logic [COUNT_W-1:0] cell_min;
    logic [COUNT_W-1:0] desc_min;
    logic [COUNT_W-1:0] mark;
  } adm_qsel_t;

  typedef struct packed {
    logic [ALPHA_VAL_W:0] cells;
    logic [ALPHA_VAL_W:0] desc;
    logic [COUNT_W-1:0]   mark;
  } adm_thr_t;

  typedef struct packed {
    logic signed [SLACK_W-1:0] cells;
    logic signed [SLACK_W-1:0] mark;
    logic signed [SLACK_W-1:0] desc;
  } adm_slack_t;

  typedef struct packed {
    logic signed [DELTA_W-1:0] cells;
    logic signed [DELTA_W-1:0] desc;
  } adm_delta_t;

  typedef struct packed {
    logic [PEND_W-1:0] cells;
    logic [PEND_W-1:0] desc;
  } adm_pend_t;

  // pipeline registers
  tn_pkt_t       [ NUM_LANES-1:0]                                   pkt_r;
  adm_info_t     [ NUM_LANES-1:0]                                   cfg_info_r;
  adm_info_t     [ NUM_LANES-1:0]                                   cfg_info_nxt;
  adm_qsel_t     [ NUM_LANES-1:0][  NUM_PORTS-1:0]                  cfg_qsel_r;
  adm_qsel_t     [ NUM_LANES-1:0][  NUM_PORTS-1:0]                  cfg_qsel_nxt;
  logic signed   [    FREE_W-1:0]                                   cfg_pool_thr_r;
  logic signed   [    FREE_W-1:0]                                   cfg_pool_thr_nxt;
  adm_info_t     [ NUM_LANES-1:0]                                   look_info_r;
  adm_info_t     [ NUM_LANES-1:0]                                   look_info_nxt;
  adm_thr_t      [ NUM_LANES-1:0][  NUM_PORTS-1:0]                  look_thr_r;
  adm_thr_t      [ NUM_LANES-1:0][  NUM_PORTS-1:0]                  look_thr_nxt;
  port_mask_t    [ NUM_LANES-1:0]                                   look_lossless_r;
  logic          [ NUM_LANES-1:0][  NUM_PORTS-1:0][    COUNT_W-1:0] look_cells_r;
  logic          [ NUM_LANES-1:0][  NUM_PORTS-1:0][    COUNT_W-1:0] look_desc_r;
  adm_delta_t    [ NUM_LANES-1:0][  NUM_PORTS-1:0]                  look_delta_r;
  logic          [   COUNT_W-1:0]                                   look_pool_r;
  logic signed   [   DELTA_W-1:0]                                   look_pool_delta_r;
  logic signed   [    FREE_W-1:0]                                   look_pool_thr_r;
  logic          [ NUM_LANES-1:0][ PEND_CNT_W-1:0]                  look_pcnt_r;
  logic signed   [ NUM_LANES-1:0][    DELTA_W-1:0]                  look_pcnt_delta_r;
  adm_info_t     [ NUM_LANES-1:0]                                   slack_info_r;
  port_mask_t    [ NUM_LANES-1:0]                                   slack_lossless_r;
  adm_slack_t    [ NUM_LANES-1:0][  NUM_PORTS-1:0]                  slack_r;
  adm_slack_t    [ NUM_LANES-1:0][  NUM_PORTS-1:0]                  slack_nxt;
  logic signed   [ NUM_LANES-1:0][    SLACK_W-1:0]                  slack_pool_r;
  logic signed   [ NUM_LANES-1:0][    SLACK_W-1:0]                  slack_pool_nxt;
  logic          [ NUM_LANES-1:0]                                   slack_pcnt_r;
  logic          [ NUM_LANES-1:0]                                   slack_pcnt_nxt;
  adm_info_t     [ NUM_LANES-1:0]                                   out_info_r;
  adm_info_t     [ NUM_LANES-1:0]                                   out_info_nxt;

  // input registers
  tn_enq_t       [ NUM_LANES-1:0]                                   deq_r;
  tn_pend_done_t [ NUM_LANES-1:0]                                   pend_done_r;

  // counters
  logic          [ NUM_PORTS-1:0][NUM_CLASSES-1:0][    COUNT_W-1:0] dpg_r;
  logic          [NUM_QUEUES-1:0][    COUNT_W-1:0]                  qcells_r;
  logic          [NUM_QUEUES-1:0][    COUNT_W-1:0]                  qdesc_r;
  logic          [   COUNT_W-1:0]                                   dused_r;
  logic          [   COUNT_W-1:0]                                   free_cells;
  logic          [   COUNT_W-1:0]                                   free_desc_r;
  port_mask_t    [ NUM_LANES-1:0]                                   admit_copies;
  logic          [ NUM_LANES-1:0][    CLASS_W-1:0]                  admit_tc;
  logic          [ NUM_LANES-1:0][    NCELL_W-1:0]                  admit_cells;
  logic          [ NUM_LANES-1:0][     PORT_W-1:0]                  admit_port;
  logic          [ NUM_LANES-1:0][    CLASS_W-1:0]                  admit_pg;
  logic          [PEND_CNT_W-1:0]                                   pused;
  logic          [ NUM_PORTS-1:0][NUM_CLASSES-1:0][ PEND_CNT_W-1:0] ppg;
  logic          [ NUM_PORTS-1:0][NUM_CLASSES-1:0][ PEND_CNT_W-1:0] pcnt;
  logic          [ NUM_LANES-1:0]                                   take;
  logic          [ NUM_LANES-1:0][     PORT_W-1:0]                  take_port;
  logic          [ NUM_LANES-1:0][    CLASS_W-1:0]                  take_tc;
  logic          [ NUM_LANES-1:0][    CLASS_W-1:0]                  take_pg;
  logic          [ NUM_LANES-1:0][  NUM_PORTS-1:0][ALPHA_VAL_W-1:0] cell_alpha;
  logic          [ NUM_LANES-1:0][  NUM_PORTS-1:0][ALPHA_VAL_W-1:0] desc_alpha;

  logic                                                             pkt_ready_r;
  logic                                                             ready_last_r;
  logic          [ NUM_PORTS-1:0]                                   port_busy_r;
  logic          [ NUM_PORTS-1:0]                                   port_busy_nxt;
  logic          [     TAG_W-1:0]                                   cycle_r;
  logic          [     TAG_W-1:0]                                   cycle_nxt;
  logic          [    SKID_W-1:0]                                   enq_skid_r;
  logic          [    SKID_W-1:0]                                   enq_skid_nxt;
  logic          [    SKID_W-1:0]                                   rel_skid_r;
  logic          [    SKID_W-1:0]                                   rel_skid_nxt;

  // counter updates of this cycle, seen from each lane
  adm_delta_t    [ NUM_LANES-1:0][  NUM_PORTS-1:0]                  now_delta;
  logic signed   [   DELTA_W-1:0]                                   now_pool_delta;
  logic signed   [ NUM_LANES-1:0][    DELTA_W-1:0]                  now_pcnt_delta;
  logic          [ NUM_LANES-1:0]                                   out_admit;

  function automatic logic [COPY_CNT_W-1:0] count_copies(input port_mask_t mask);
    return COPY_CNT_W'($countones(mask));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deq_r       <= '0;
      pend_done_r <= '0;
    end else begin
      deq_r       <= i_deq;
      pend_done_r <= i_pend_done;
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_LANES; k++) begin
      out_admit[k] = out_info_r[k].valid && out_info_r[k].reason == DROP_NONE
          && out_info_r[k].copies != '0;
    end
  end

  // descriptor and queue accounting
  always_comb begin
    for (int k = 0; k < NUM_LANES; k++) begin
      admit_copies[k] = out_info_r[k].copies;
      admit_tc[k]     = CLASS_W'(out_info_r[k].tc);
      admit_cells[k]  = out_info_r[k].desc.cells;
      admit_port[k]   = out_info_r[k].desc.port;
      admit_pg[k]     = out_info_r[k].desc.pg;
    end
  end

  tn_adm_queue #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CELLS  (NUM_CELLS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_admit    (out_admit),
      .i_copies   (admit_copies),
      .i_tc       (admit_tc),
      .i_cells    (admit_cells),
      .i_port     (admit_port),
      .i_pg       (admit_pg),
      .i_deq      (deq_r),
      .o_ing_desc (dpg_r),
      .o_q_cells  (qcells_r),
      .o_q_desc   (qdesc_r),
      .o_desc_used(dused_r),
      .o_free_desc(free_desc_r)
  );

  // pending entries
  always_comb begin
    for (int k = 0; k < NUM_LANES; k++) begin
      take[k]      = out_admit[k] && out_info_r[k].entry;
      take_port[k] = out_info_r[k].desc.port;
      take_tc[k]   = CLASS_W'(out_info_r[k].tc);
      take_pg[k]   = out_info_r[k].desc.pg;
    end
  end

  tn_adm_pend #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_pend (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_take     (take),
      .i_take_port(take_port),
      .i_take_tc  (take_tc),
      .i_take_pg  (take_pg),
      .i_done     (pend_done_r),
      .o_used     (pused),
      .o_group    (ppg),
      .o_class    (pcnt)
  );

  tn_adm_ing #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_ing (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pg_cfg       (i_pg_cfg),
      .i_pg_profile   (i_pg_profile),
      .i_shared_size  (i_glb_cfg.shared_size),
      .i_charge       (i_charge),
      .i_free         (i_free),
      .i_desc         (dpg_r),
      .i_pend         (ppg),
      .o_free_cells   (free_cells),
      .o_xoff         (o_xoff),
      .o_doom         (o_doom),
      .o_cells        (o_ing_cells),
      .o_shared_used  (o_shared_used),
      .o_headroom_used(o_headroom_used)
  );

  // counter changes of this cycle as seen by queue (port, tc)
  function automatic adm_delta_t queue_delta(
      input logic [PORT_IDX_W-1:0] port, input logic [CLASS_IDX_W-1:0] tc,
      input adm_info_t [NUM_LANES-1:0] info, input logic [NUM_LANES-1:0] admit,
      input tn_enq_t [NUM_LANES-1:0] deq);
    adm_delta_t delta;
    delta = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (admit[k] && info[k].copies[port] && info[k].tc == tc) begin
        delta.cells = delta.cells + DELTA_W'(info[k].desc.cells);
        delta.desc  = delta.desc + 1'b1;
      end
      if (deq[k].valid && deq[k].qid[QUEUE_IDX_W-1:0] == QUEUE_IDX_W'({port, tc})) begin
        delta.cells = delta.cells - DELTA_W'(deq[k].desc.cells);
        delta.desc  = delta.desc - 1'b1;
      end
    end
    return delta;
  endfunction

  // pending-entry changes of this cycle as seen by (ingress port, tc)
  function automatic logic signed [DELTA_W-1:0] pcnt_delta(
      input logic [PORT_W-1:0] port, input logic [CLASS_IDX_W-1:0] tc,
      input adm_info_t [NUM_LANES-1:0] info, input logic [NUM_LANES-1:0] admit,
      input tn_pend_done_t [NUM_LANES-1:0] done);
    logic signed [DELTA_W-1:0] delta;
    delta = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (admit[k] && info[k].entry && info[k].desc.port == port && info[k].tc == tc) begin
        delta = delta + 1'b1;
      end
      if (done[k].valid && done[k].port == port && done[k].tc[CLASS_IDX_W-1:0] == tc) begin
        delta = delta - 1'b1;
      end
    end
    return delta;
  endfunction

  always_comb begin
    now_pool_delta = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (out_admit[k])
        now_pool_delta = now_pool_delta + DELTA_W'(count_copies(out_info_r[k].copies));
      if (deq_r[k].valid) now_pool_delta = now_pool_delta - 1'b1;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        now_delta[l][e] =
            queue_delta(PORT_IDX_W'(e), look_info_r[l].tc, out_info_r, out_admit, deq_r);
      end
      now_pcnt_delta[l] = pcnt_delta(look_info_r[l].desc.port, look_info_r[l].tc, out_info_r,
                                     out_admit, pend_done_r);
    end
  end

  // group lookup, answered when the packet is in the configuration stage
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      o_grp_rd[l].valid = i_pkt[l].valid && i_pkt[l].meta.mcast;
      o_grp_rd[l].group = i_pkt[l].meta.dest;
    end
  end

  // configuration stage and packet checks
  always_comb begin
    cfg_pool_thr_nxt = $signed(FREE_W'(DESC_CAP)) - $signed(FREE_W'(i_glb_cfg.desc_reserve));
    for (int l = 0; l < NUM_LANES; l++) begin
      tn_pkt_t pkt;
      logic [CLASS_IDX_W-1:0] tc;
      logic [CLASS_IDX_W-1:0] group;
      logic [PORT_IDX_W-1:0] port;
      logic lossless;
      logic dest_ok;

      pkt = pkt_r[l];
      tc = pkt.meta.tc[CLASS_IDX_W-1:0];
      group = pkt.meta.pg[CLASS_IDX_W-1:0];
      port = pkt.port[PORT_IDX_W-1:0];
      lossless = i_pg_cfg[i_pg_profile[port][group]].lossless;
      if (pkt.meta.mcast) begin
        dest_ok = 32'(pkt.meta.dest) < NUM_GROUPS;
      end else begin
        dest_ok = pkt.meta.dest < GROUP_W'(NUM_PORTS);
      end

      cfg_info_nxt[l] = '0;
      cfg_info_nxt[l].valid = pkt.valid;
      cfg_info_nxt[l].tag = cycle_r - TAG_W'(1);
      cfg_info_nxt[l].mcast = pkt.meta.mcast;
      cfg_info_nxt[l].queue_valid = !pkt.meta.mcast && dest_ok;
      cfg_info_nxt[l].dest = pkt.meta.dest[PORT_IDX_W-1:0];
      cfg_info_nxt[l].tc = tc;
      cfg_info_nxt[l].lossless = lossless;
      cfg_info_nxt[l].ecn = pkt.meta.ecn;
      if (lossless) begin
        cfg_info_nxt[l].pend_limit = LIMIT_W'(PEND_DEPTH);
      end else begin
        cfg_info_nxt[l].pend_limit = $signed(LIMIT_W'(PEND_DEPTH)) -
            $signed(LIMIT_W'(i_glb_cfg.pend_reserve));
      end
      cfg_info_nxt[l].desc.head = pkt.head;
      cfg_info_nxt[l].desc.tail = pkt.tail;
      cfg_info_nxt[l].desc.bytes = pkt.bytes;
      cfg_info_nxt[l].desc.cells = pkt.cells;
      cfg_info_nxt[l].desc.port = pkt.port;
      cfg_info_nxt[l].desc.pg = pkt.meta.pg;

      if (pkt.reason == DROP_INGRESS && lossless) begin
        cfg_info_nxt[l].reason = DROP_HEADROOM;
      end else if (pkt.reason != DROP_NONE) begin
        cfg_info_nxt[l].reason = pkt.reason;
      end else if (!dest_ok) begin
        cfg_info_nxt[l].reason = DROP_BAD_DEST;
      end else begin
        cfg_info_nxt[l].reason = DROP_NONE;
      end

      // egress profile of every queue (e, tc)
      for (int e = 0; e < NUM_PORTS; e++) begin
        tn_q_cfg_t qcfg;
        qcfg = i_q_cfg[i_q_profile[{PORT_IDX_W'(e), tc}]];
        cfg_qsel_nxt[l][e].lossless = qcfg.lossless;
        case (pkt.meta.color)
          COLOR_GREEN: cfg_qsel_nxt[l][e].cell_code = qcfg.alpha[0];
          COLOR_YELLOW: cfg_qsel_nxt[l][e].cell_code = qcfg.alpha[1];
          default: cfg_qsel_nxt[l][e].cell_code = qcfg.alpha[2];
        endcase
        cfg_qsel_nxt[l][e].desc_code = qcfg.desc_alpha;
        cfg_qsel_nxt[l][e].cell_min = qcfg.min;
        cfg_qsel_nxt[l][e].desc_min = qcfg.desc_min;
        cfg_qsel_nxt[l][e].mark = qcfg.mark;
      end
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_alpha
    for (genvar e = 0; e < NUM_PORTS; e++) begin : g_port_alpha
      tn_adm_alpha u_cell_alpha (
          .i_code (cfg_qsel_r[l][e].cell_code),
          .i_free (free_cells),
          .o_value(cell_alpha[l][e])
      );

      tn_adm_alpha u_desc_alpha (
          .i_code (cfg_qsel_r[l][e].desc_code),
          .i_free (free_desc_r),
          .o_value(desc_alpha[l][e])
      );
    end
  end

  // lookup stage: destination set, copy checks and thresholds
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      adm_info_t  info;
      port_mask_t dests;
      port_mask_t watchdog;

      info  = cfg_info_r[l];
      dests = '0;
      if (info.mcast) begin
        dests = i_grp_ports[l][NUM_PORTS-1:0];
      end else begin
        dests[info.dest] = 1'b1;
      end
      if (!info.valid || info.reason != DROP_NONE) dests = '0;
      for (int e = 0; e < NUM_PORTS; e++) begin
        watchdog[e] = i_wd_drop[{PORT_IDX_W'(e), info.tc}];
      end

      look_info_nxt[l] = info;
      look_info_nxt[l].flush = dests & i_flush;
      look_info_nxt[l].watchdog = dests & ~i_flush & watchdog;
      look_info_nxt[l].copies = dests & ~i_flush & ~watchdog;
      if (info.reason == DROP_NONE && dests == '0) look_info_nxt[l].reason = DROP_BAD_DEST;

      for (int e = 0; e < NUM_PORTS; e++) begin
        look_thr_nxt[l][e].cells = (ALPHA_VAL_W + 1)'(cfg_qsel_r[l][e].cell_min)
                                 + (ALPHA_VAL_W + 1)'(cell_alpha[l][e]);
        look_thr_nxt[l][e].desc = (ALPHA_VAL_W + 1)'(cfg_qsel_r[l][e].desc_min)
                                + (ALPHA_VAL_W + 1)'(desc_alpha[l][e]);
        look_thr_nxt[l][e].mark = cfg_qsel_r[l][e].mark;
      end
    end
  end

  // slack stage
  // The lookup missed the counter updates of its own cycle and of this one, so both are added
  // here. Slack is the room left under a limit; a copy is over it when slack <= pending.
  always_comb begin
    logic signed [SLACK_W-1:0] pool_before;
    pool_before = $signed(SLACK_W'(look_pool_r)) + SLACK_W'(look_pool_delta_r) +
        SLACK_W'(now_pool_delta);
    for (int l = 0; l < NUM_LANES; l++) begin
      logic signed [SLACK_W-1:0] pool_thr;
      logic signed [PEND_CNT_W+1:0] pcnt_now;

      for (int e = 0; e < NUM_PORTS; e++) begin
        logic signed [SLACK_W-1:0] cells_before;
        logic signed [SLACK_W-1:0] desc_before;
        cells_before = $signed(SLACK_W'(look_cells_r[l][e])) + SLACK_W'(look_delta_r[l][e].cells) +
            SLACK_W'(now_delta[l][e].cells);
        desc_before = $signed(SLACK_W'(look_desc_r[l][e])) + SLACK_W'(look_delta_r[l][e].desc) +
            SLACK_W'(now_delta[l][e].desc);
        slack_nxt[l][e].cells = $signed(SLACK_W'(look_thr_r[l][e].cells)) - cells_before;
        slack_nxt[l][e].mark = $signed(SLACK_W'(look_thr_r[l][e].mark)) - cells_before;
        slack_nxt[l][e].desc = $signed(SLACK_W'(look_thr_r[l][e].desc)) - desc_before;
      end

      // the reserve is open only when every copy goes to a lossless queue
      if ((look_info_r[l].copies & ~look_lossless_r[l]) == '0) begin
        pool_thr = SLACK_W'(DESC_CAP);
      end else begin
        pool_thr = SLACK_W'(look_pool_thr_r);
      end
      slack_pool_nxt[l] = pool_thr - pool_before -
          $signed(SLACK_W'(count_copies(look_info_r[l].copies)));

      pcnt_now = $signed((PEND_CNT_W + 2)'(look_pcnt_r[l])) + (PEND_CNT_W + 2)
          '($signed(look_pcnt_delta_r[l])) + (PEND_CNT_W + 2)'($signed(now_pcnt_delta[l]));
      slack_pcnt_nxt[l] = pcnt_now != '0;
    end
  end

  // decision stage
  // Lane 1 sees lane 0 through the late terms only: lane 0's copy count, its entry and its
  // charge per port. Both versions of each lane 1 compare are built and one is picked.
  always_comb begin
    adm_pend_t [NUM_LANES-1:0][NUM_PORTS-1:0] pend;
    logic [PEND_W-1:0] pend_pool;
    logic [1:0] pend_entries;
    port_mask_t [NUM_LANES-1:0] over_cells;
    port_mask_t [NUM_LANES-1:0] over_desc;
    port_mask_t [NUM_LANES-1:0] marked;
    logic [NUM_LANES-1:0] entry;
    logic first_pend_full;
    logic first_pool_full;
    logic [NUM_LANES-1:0] same_source;
    logic first_entry;
    logic [COPY_CNT_W-1:0] first_copies;
    logic same_tc;
    logic entry_with_first;
    logic pend_full_alone;
    logic pend_full_with_first;
    logic signed [SLACK_W-1:0] pool_room;
    port_mask_t over_cells_with_first;
    port_mask_t over_desc_with_first;
    port_mask_t marked_with_first;
    port_mask_t first_here;
    port_mask_t cells_hit;
    port_mask_t desc_hit;
    port_mask_t mark_hit;

    pend_pool = '0;
    pend_entries = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (out_admit[k]) begin
        pend_pool = pend_pool + PEND_W'(count_copies(out_info_r[k].copies));
        pend_entries = pend_entries + 2'(out_info_r[k].entry);
      end
    end

    for (int l = 0; l < NUM_LANES; l++) begin
      same_source[l] = 1'b0;
      for (int k = 0; k < NUM_LANES; k++) begin
        same_source[l] |= out_admit[k] && out_info_r[k].entry
            && out_info_r[k].desc.port == slack_info_r[l].desc.port
            && out_info_r[k].tc == slack_info_r[l].tc;
      end
      for (int e = 0; e < NUM_PORTS; e++) begin
        pend[l][e] = '0;
        for (int k = 0; k < NUM_LANES; k++) begin
          if (out_admit[k] && out_info_r[k].copies[e] && out_info_r[k].tc == slack_info_r[l].tc)
          begin
            pend[l][e].cells = pend[l][e].cells + PEND_W'(out_info_r[k].desc.cells);
            pend[l][e].desc  = pend[l][e].desc + 1'b1;
          end
        end
      end
    end

    out_info_nxt = slack_info_r;

    // lane 0
    entry[0] = slack_info_r[0].mcast || slack_pcnt_r[0] || same_source[0];
    first_pend_full = $signed(LIMIT_W'(pused)) + $signed(LIMIT_W'(pend_entries)) >=
        slack_info_r[0].pend_limit;
    first_pool_full = $signed(slack_pool_r[0]) < $signed(SLACK_W'(pend_pool));
    for (int e = 0; e < NUM_PORTS; e++) begin
      over_cells[0][e] = slack_r[0][e].cells <= $signed(SLACK_W'(pend[0][e].cells));
      over_desc[0][e] = slack_r[0][e].desc <= $signed(SLACK_W'(pend[0][e].desc));
      marked[0][e] = slack_r[0][e].mark <= $signed(SLACK_W'(pend[0][e].cells));
    end

    // lane 1, with lane 0's terms taken late
    first_copies = '0;
    first_entry = 1'b0;
    same_tc = slack_info_r[0].tc == slack_info_r[1].tc;
    entry[1] = slack_info_r[1].mcast || slack_pcnt_r[1] || same_source[1];
    begin
      entry_with_first = entry[1] || (slack_info_r[1].desc.port == slack_info_r[0].desc.port
          && same_tc);
      pend_full_alone = $signed(LIMIT_W'(pused)) + $signed(LIMIT_W'(pend_entries)) >=
          slack_info_r[1].pend_limit;
      pend_full_with_first = $signed(LIMIT_W'(pused)) + $signed(LIMIT_W'(pend_entries)) + 1 >=
          slack_info_r[1].pend_limit;
      pool_room = $signed(slack_pool_r[1]) - $signed(SLACK_W'(pend_pool));
      for (int e = 0; e < NUM_PORTS; e++) begin
        logic [PEND_W-1:0] cells_with_first;
        over_cells[1][e] = slack_r[1][e].cells <= $signed(SLACK_W'(pend[1][e].cells));
        over_desc[1][e] = slack_r[1][e].desc <= $signed(SLACK_W'(pend[1][e].desc));
        marked[1][e] = slack_r[1][e].mark <= $signed(SLACK_W'(pend[1][e].cells));
        cells_with_first = pend[1][e].cells + PEND_W'(slack_info_r[0].desc.cells);
        over_cells_with_first[e] = slack_r[1][e].cells <= $signed(SLACK_W'(cells_with_first));
        over_desc_with_first[e] = slack_r[1][e].desc <= $signed(SLACK_W'(pend[1][e].desc + 1'b1));
        marked_with_first[e] = slack_r[1][e].mark <= $signed(SLACK_W'(cells_with_first));
      end

      // lane 0 result
      out_info_nxt[0].entry = entry[0];
      if (slack_info_r[0].reason == DROP_NONE && slack_info_r[0].copies != '0) begin
        if (entry[0] && first_pend_full) begin
          out_info_nxt[0].reason = DROP_PENDING_FULL;
        end else if (first_pool_full) begin
          out_info_nxt[0].reason = DROP_DESC_POOL;
        end
      end
      if (out_info_nxt[0].reason == DROP_NONE) begin
        out_info_nxt[0].over_cells = slack_info_r[0].copies & ~slack_lossless_r[0] & over_cells[0];
        out_info_nxt[0].over_desc = slack_info_r[0].copies & ~slack_lossless_r[0]
            & ~over_cells[0] & over_desc[0];
        out_info_nxt[0].copies = slack_info_r[0].copies & ~out_info_nxt[0].over_cells
            & ~out_info_nxt[0].over_desc;
        out_info_nxt[0].mark = slack_info_r[0].ecn ? out_info_nxt[0].copies & marked[0] : '0;
      end else begin
        out_info_nxt[0].copies = '0;
      end
      first_copies = count_copies(out_info_nxt[0].copies);
      first_entry  = slack_info_r[0].valid && out_info_nxt[0].copies != '0 && entry[0];

      // lane 1 result
      if (first_entry && entry_with_first) entry[1] = 1'b1;
      out_info_nxt[1].entry = entry[1];
      if (slack_info_r[1].reason == DROP_NONE && slack_info_r[1].copies != '0) begin
        if (entry[1] && (first_entry ? pend_full_with_first : pend_full_alone)) begin
          out_info_nxt[1].reason = DROP_PENDING_FULL;
        end else if (pool_room < $signed(SLACK_W'(first_copies))) begin
          out_info_nxt[1].reason = DROP_DESC_POOL;
        end
      end
      first_here = '0;
      cells_hit  = '0;
      desc_hit   = '0;
      mark_hit   = '0;
      if (out_info_nxt[1].reason == DROP_NONE) begin
        first_here = slack_info_r[0].valid && same_tc ? out_info_nxt[0].copies : '0;
        cells_hit = (first_here & over_cells_with_first) | (~first_here & over_cells[1]);
        desc_hit = (first_here & over_desc_with_first) | (~first_here & over_desc[1]);
        mark_hit = (first_here & marked_with_first) | (~first_here & marked[1]);
        out_info_nxt[1].over_cells = slack_info_r[1].copies & ~slack_lossless_r[1] & cells_hit;
        out_info_nxt[1].over_desc = slack_info_r[1].copies & ~slack_lossless_r[1] & ~cells_hit
            & desc_hit;
        out_info_nxt[1].copies = slack_info_r[1].copies & ~out_info_nxt[1].over_cells
            & ~out_info_nxt[1].over_desc;
        out_info_nxt[1].mark = slack_info_r[1].ecn ? out_info_nxt[1].copies & mark_hit : '0;
      end else begin
        out_info_nxt[1].copies = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_r        <= '0;
      cfg_info_r   <= '0;
      look_info_r  <= '0;
      slack_info_r <= '0;
      out_info_r   <= '0;
    end else begin
      pkt_r        <= i_pkt;
      cfg_info_r   <= cfg_info_nxt;
      look_info_r  <= look_info_nxt;
      slack_info_r <= look_info_r;
      out_info_r   <= out_info_nxt;
    end
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    cfg_qsel_r <= cfg_qsel_nxt;
    cfg_pool_thr_r <= cfg_pool_thr_nxt;
    look_thr_r <= look_thr_nxt;
    for (int l = 0; l < NUM_LANES; l++) begin
      logic [ PORT_IDX_W-1:0] port;
      logic [CLASS_IDX_W-1:0] tc;
      port = cfg_info_r[l].desc.port[PORT_IDX_W-1:0];
      tc   = cfg_info_r[l].tc;
      for (int e = 0; e < NUM_PORTS; e++) begin
        look_lossless_r[l][e] <= cfg_qsel_r[l][e].lossless;
        look_cells_r[l][e] <= qcells_r[{PORT_IDX_W'(e), tc}];
        look_desc_r[l][e] <= qdesc_r[{PORT_IDX_W'(e), tc}];
        look_delta_r[l][e] <= queue_delta(PORT_IDX_W'(e), tc, out_info_r, out_admit, deq_r);
      end
      look_pcnt_r[l] <= pcnt[port][tc];
      look_pcnt_delta_r[l] <= pcnt_delta(
          cfg_info_r[l].desc.port, tc, out_info_r, out_admit, pend_done_r
      );
    end
    look_pool_r <= dused_r;
    look_pool_delta_r <= now_pool_delta;
    look_pool_thr_r <= cfg_pool_thr_r;
    slack_lossless_r <= look_lossless_r;
    slack_r <= slack_nxt;
    slack_pool_r <= slack_pool_nxt;
    slack_pcnt_r <= slack_pcnt_nxt;
  end

  // outputs
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      // the tag and the pending limit end at the decision
      adm_info_t info;
      /* verilator lint_on UNUSEDSIGNAL */
      logic dropped;
      info = out_info_r[l];
      dropped = info.valid && !out_admit[l];

      o_enq[l].valid = out_admit[l] && !info.entry;
      o_enq[l].qid = QUEUE_W'({info.dest, info.tc});
      o_enq[l].desc = info.desc;
      o_enq[l].desc.mark = info.mark[info.dest];
      o_enq[l].desc.copies = REF_W'(1);

      o_pend[l].valid = out_admit[l] && info.entry;
      o_pend[l].copies = MAX_PORTS'(info.copies);
      o_pend[l].mark = MAX_PORTS'(info.mark);
      o_pend[l].tc = CLASS_W'(info.tc);
      o_pend[l].lossless = info.lossless;
      o_pend[l].desc = info.desc;

      o_rel[l].valid = dropped && info.desc.cells != '0;
      o_rel[l].head = info.desc.head;
      o_rel[l].cells = info.desc.cells;
      o_rel[l].port = info.desc.port;
      o_rel[l].pg = info.desc.pg;

      o_drop_evt[l].valid = info.valid && info.reason != DROP_NONE;
      o_drop_evt[l].reason = info.reason;
      o_drop_evt[l].queue_valid = info.queue_valid;
      o_drop_evt[l].qid = info.queue_valid ? QUEUE_W'({info.dest, info.tc}) : '0;
      o_drop_evt[l].port = info.desc.port;
      o_drop_evt[l].pg = info.desc.pg;

      o_copy_drop[l].tc = CLASS_W'(info.tc);
      o_copy_drop[l].cells = info.valid ? MAX_PORTS'(info.over_cells) : '0;
      o_copy_drop[l].desc = info.valid ? MAX_PORTS'(info.over_desc) : '0;
      o_copy_drop[l].flush = info.valid ? MAX_PORTS'(info.flush) : '0;
      o_copy_drop[l].watchdog = info.valid ? MAX_PORTS'(info.watchdog) : '0;

      o_mark_evt[l].tc = CLASS_W'(info.tc);
      o_mark_evt[l].ports = out_admit[l] ? MAX_PORTS'(info.mark) : '0;
    end
  end

  // egress ports with a copy past the flush check and not yet handed on
  always_comb begin
    port_busy_nxt = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (cfg_info_r[l].valid && look_info_nxt[l].reason == DROP_NONE) begin
        port_busy_nxt |= look_info_nxt[l].copies;
      end
      if (look_info_r[l].valid && look_info_r[l].reason == DROP_NONE) begin
        port_busy_nxt |= look_info_r[l].copies;
      end
      if (slack_info_r[l].valid && slack_info_r[l].reason == DROP_NONE) begin
        port_busy_nxt |= slack_info_r[l].copies;
      end
      if (slack_info_r[l].valid && out_info_nxt[l].reason == DROP_NONE) begin
        port_busy_nxt |= out_info_nxt[l].copies;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_ready_r <= 1'b0;
      port_busy_r <= '0;
    end else begin
      pkt_ready_r <= i_enq_ready && i_rel_ready && !i_hold;
      port_busy_r <= port_busy_nxt;
    end
  end

  assign o_pkt_ready = pkt_ready_r;
  assign o_port_busy = port_busy_r;
  assign o_pend_used = COUNT_W'(pused);
  assign o_ing_desc = dpg_r;
  assign o_q_cells = qcells_r;
  assign o_q_desc = qdesc_r;
  assign o_desc_used = dused_r;

  // checks
  // The pipeline never stalls, so every entry sent after a receiver drops its ready must fit
  // in the receiver's skid. The count includes the cycle in which ready went low.
  always_comb begin
    cycle_nxt = cycle_r + 1'b1;
    enq_skid_nxt = i_enq_ready ? '0 :
        enq_skid_r + SKID_W'($countones({o_enq[0].valid, o_enq[1].valid}));
    rel_skid_nxt = i_rel_ready ? '0 :
        rel_skid_r + SKID_W'($countones({o_rel[0].valid, o_rel[1].valid}));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r      <= '0;
      ready_last_r <= 1'b0;
      enq_skid_r   <= '0;
      rel_skid_r   <= '0;
    end else begin
      cycle_r      <= cycle_nxt;
      ready_last_r <= pkt_ready_r;
      enq_skid_r   <= enq_skid_nxt;
      rel_skid_r   <= rel_skid_nxt;
    end
  end

  a_pkt_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_last_r || (!i_pkt[0].valid && !i_pkt[1].valid));

  a_enq_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enq_skid_r <= SKID_W'(PKT_SKID));

  a_rel_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_skid_r <= SKID_W'(PKT_SKID));

  a_pend_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pused) + 32'($countones(
      take
  )) <= PEND_DEPTH);

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_lane_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !out_info_r[l].valid || out_info_r[l].tag == cycle_r - TAG_W'(PIPE_CYCLES));

    a_copy_masks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((out_info_r[l].copies & (out_info_r[l].flush | out_info_r[l].watchdog
        | out_info_r[l].over_cells | out_info_r[l].over_desc)) == '0)
      && ((out_info_r[l].mark & ~out_info_r[l].copies) == '0));
  end
  // detected errors
  assign o_error = 1'b0;

endmodule
