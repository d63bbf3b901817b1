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
  localparam int unsigned ALPHA_VAL_W = COUNT_W + ALPHA_MAX - ALPHA_ONE;
  localparam int unsigned FREE_W = COUNT_W + 2;
  localparam int unsigned DELTA_W = NCELL_W + 4;
  localparam int unsigned LIMIT_W = PEND_CNT_W + 2;
  localparam int unsigned PIPE_CYCLES = 5;
  localparam int unsigned TAG_W = 3;
  localparam int unsigned SKID_W = $clog2(PKT_SKID) + 2;
  localparam int unsigned PEND_ROOM_N = 4;
  localparam int unsigned NUM_HITS = 4;
  localparam int unsigned POOL_N = 3 * NUM_PORTS + 1;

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

  // pipeline registers
  tn_pkt_t       [   NUM_LANES-1:0]                                   pkt_r;
  adm_info_t     [   NUM_LANES-1:0]                                   cfg_info_r;
  adm_info_t     [   NUM_LANES-1:0]                                   cfg_info_nxt;
  logic signed   [      FREE_W-1:0]                                   cfg_pool_thr_r;
  logic signed   [      FREE_W-1:0]                                   cfg_pool_thr_nxt;
  adm_info_t     [   NUM_LANES-1:0]                                   look_info_r;
  adm_info_t     [   NUM_LANES-1:0]                                   look_info_nxt;
  port_mask_t    [   NUM_LANES-1:0]                                   look_lossless_r;
  logic          [   NUM_LANES-1:0][  PEND_CNT_W-1:0]                 look_pcnt_r;
  logic signed   [   NUM_LANES-1:0][     DELTA_W-1:0]                 look_pcnt_delta_r;
  adm_info_t     [   NUM_LANES-1:0]                                   slack_info_r;
  port_mask_t    [   NUM_LANES-1:0]                                   slack_lossless_r;
  logic          [   NUM_LANES-1:0][   NUM_PORTS-1:0][  NUM_HITS-1:0] slack_over_cells;
  logic          [   NUM_LANES-1:0][   NUM_PORTS-1:0][  NUM_HITS-1:0] slack_marked;
  logic          [   NUM_LANES-1:0][   NUM_PORTS-1:0][  NUM_HITS-1:0] slack_over_desc;
  logic          [   NUM_PORTS-1:0][    NUM_HITS-1:0]                 slack_over_cells_first;
  logic          [   NUM_PORTS-1:0][    NUM_HITS-1:0]                 slack_marked_first;
  logic          [   NUM_PORTS-1:0][    NUM_HITS-1:0]                 slack_over_desc_first;
  logic          [   NUM_LANES-1:0][      POOL_N-1:0]                 slack_pool_short;
  logic          [   NUM_LANES-1:0]                                   slack_pcnt_r;
  logic          [   NUM_LANES-1:0]                                   slack_pcnt_nxt;
  logic          [   NUM_LANES-1:0][ PEND_ROOM_N-1:0]                 slack_pend_full_r;
  adm_info_t     [   NUM_LANES-1:0]                                   out_info_r;
  adm_info_t     [   NUM_LANES-1:0]                                   out_info_nxt;

  // input registers
  tn_enq_t       [   NUM_LANES-1:0]                                   deq_r;
  tn_pend_done_t [   NUM_LANES-1:0]                                   pend_done_r;

  // counters
  logic          [   NUM_PORTS-1:0][ NUM_CLASSES-1:0][   COUNT_W-1:0] dpg_r;
  logic          [  NUM_QUEUES-1:0][     COUNT_W-1:0]                 qcells_r;
  logic          [  NUM_QUEUES-1:0][     COUNT_W-1:0]                 qdesc_r;
  logic          [     COUNT_W-1:0]                                   dused_r;
  logic          [     COUNT_W-1:0]                                   free_cells;
  // egress thresholds per profile, lookup stage
  logic          [   NUM_LANES-1:0][NUM_PROFILES-1:0][ ALPHA_VAL_W:0] prof_thr_cells;
  logic          [NUM_PROFILES-1:0][   ALPHA_VAL_W:0]                 prof_thr_desc;
  logic          [NUM_PROFILES-1:0][     COUNT_W-1:0]                 prof_thr_mark;
  logic          [NUM_PROFILES-1:0]                                   prof_lossless;
  logic          [  PEND_CNT_W-1:0]                                   pused;
  logic          [  PEND_CNT_W-1:0]                                   pused_next;
  logic          [   NUM_PORTS-1:0][ NUM_CLASSES-1:0][PEND_CNT_W-1:0] ppg;
  logic          [   NUM_PORTS-1:0][ NUM_CLASSES-1:0][PEND_CNT_W-1:0] pcnt;
  logic          [   NUM_LANES-1:0]                                   take;

  logic          [             3:0]                                   wrap;
  logic          [   NUM_PORTS-1:0]                                   port_wrap;
  logic                                                               error_r;
  logic                                                               pkt_ready_r;
  logic                                                               ready_last_r;
  logic          [   NUM_PORTS-1:0]                                   port_busy_r;
  logic          [   NUM_PORTS-1:0]                                   port_busy_nxt;
  logic          [       TAG_W-1:0]                                   cycle_r;
  logic          [       TAG_W-1:0]                                   cycle_nxt;
  logic          [      SKID_W-1:0]                                   enq_skid_r;
  logic          [      SKID_W-1:0]                                   enq_skid_nxt;
  logic          [      SKID_W-1:0]                                   rel_skid_r;
  logic          [      SKID_W-1:0]                                   rel_skid_nxt;

  // per-port results in port order
  logic          [   NUM_PORTS-1:0][   NUM_LANES-1:0]                 port_lossless;
  logic          [   NUM_PORTS-1:0][   NUM_LANES-1:0][  NUM_HITS-1:0] port_over_cells;
  logic          [   NUM_PORTS-1:0][   NUM_LANES-1:0][  NUM_HITS-1:0] port_marked;
  logic          [   NUM_PORTS-1:0][   NUM_LANES-1:0][  NUM_HITS-1:0] port_over_desc;
  port_mask_t    [   NUM_PORTS-1:0][   NUM_LANES-1:0]                 out_decided;

  // counter updates of this cycle, seen from each lane
  logic signed   [   NUM_LANES-1:0][     DELTA_W-1:0]                 now_pcnt_delta;
  logic          [   NUM_LANES-1:0]                                   out_admit;

  logic          [   NUM_LANES-1:0][ CLASS_IDX_W-1:0]                 pkt_tc;
  tn_color_e     [   NUM_LANES-1:0]                                   pkt_color;

  // decision ports
  tn_drop_e      [   NUM_LANES-1:0]                                   out_reason;
  logic          [   NUM_LANES-1:0]                                   out_entry;
  logic          [   NUM_LANES-1:0]                                   out_admit_nxt;
  port_mask_t    [   NUM_LANES-1:0]                                   out_copies;
  port_mask_t    [   NUM_LANES-1:0]                                   out_over_cells;
  port_mask_t    [   NUM_LANES-1:0]                                   out_over_desc;
  port_mask_t    [   NUM_LANES-1:0]                                   out_mark;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deq_r       <= '0;
      pend_done_r <= '0;
    end else begin
      deq_r       <= i_deq;
      pend_done_r <= i_pend_done;
    end
  end

  // descriptors in use
  tn_adm_queue #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CELLS  (NUM_CELLS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_admit     (out_admit),
      .i_copies    ({out_info_r[1].copies, out_info_r[0].copies}),
      .i_deq       ({deq_r[1].valid, deq_r[0].valid}),
      .i_q_cfg     (i_q_cfg),
      .i_color     (pkt_color),
      .i_free_cells(free_cells),
      .o_thr_cells (prof_thr_cells),
      .o_thr_desc  (prof_thr_desc),
      .o_thr_mark  (prof_thr_mark),
      .o_lossless  (prof_lossless),
      .o_desc_used (dused_r),
      .o_wrap      (wrap[0])
  );

  // queue counters, thresholds and slack, one block per port
  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_port
    tn_adm_queue_port #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_CLASSES(NUM_CLASSES)
    ) u_port (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_port            (PORT_IDX_W'(e)),
        .i_admit           (out_admit),
        .i_copy            ({out_info_r[1].copies[e], out_info_r[0].copies[e]}),
        .i_copies          (out_decided[e]),
        .i_tc              ({out_info_r[1].tc, out_info_r[0].tc}),
        .i_cells           ({out_info_r[1].desc.cells, out_info_r[0].desc.cells}),
        .i_src_port        ({out_info_r[1].desc.port, out_info_r[0].desc.port}),
        .i_pg              ({out_info_r[1].desc.pg, out_info_r[0].desc.pg}),
        .i_deq             (deq_r),
        .i_q_profile       (i_q_profile[e*NUM_CLASSES+:NUM_CLASSES]),
        .i_sel_tc          (pkt_tc),
        .i_cfg_tc          ({cfg_info_r[1].tc, cfg_info_r[0].tc}),
        .i_thr_cells       (prof_thr_cells),
        .i_thr_desc        (prof_thr_desc),
        .i_thr_mark        (prof_thr_mark),
        .i_lossless        (prof_lossless),
        .i_look_tc         ({look_info_r[1].tc, look_info_r[0].tc}),
        .i_slack_cells     ({slack_info_r[1].desc.cells, slack_info_r[0].desc.cells}),
        .i_look_first_cells(look_info_r[0].desc.cells),
        .o_ing_desc        (dpg_r[e]),
        .o_q_cells         (qcells_r[e*NUM_CLASSES+:NUM_CLASSES]),
        .o_q_desc          (qdesc_r[e*NUM_CLASSES+:NUM_CLASSES]),
        .o_lossless        (port_lossless[e]),
        .o_over_cells      (port_over_cells[e]),
        .o_marked          (port_marked[e]),
        .o_over_desc       (port_over_desc[e]),
        .o_over_cells_first(slack_over_cells_first[e]),
        .o_marked_first    (slack_marked_first[e]),
        .o_over_desc_first (slack_over_desc_first[e]),
        .o_wrap            (port_wrap[e])
    );
  end

  assign wrap[3] = port_wrap != '0;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int e = 0; e < NUM_PORTS; e++) begin
        look_lossless_r[l][e] = port_lossless[e][l];
        slack_over_cells[l][e] = port_over_cells[e][l];
        slack_marked[l][e] = port_marked[e][l];
        slack_over_desc[l][e] = port_over_desc[e][l];
      end
    end
  end

  // pending entries
  always_comb begin
    for (int k = 0; k < NUM_LANES; k++) begin
      take[k] = out_admit[k] && out_info_r[k].entry;
    end
  end

  tn_adm_pend #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_pend (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_take     (take),
      .i_take_port({out_info_r[1].desc.port, out_info_r[0].desc.port}),
      .i_take_tc  ({CLASS_W'(out_info_r[1].tc), CLASS_W'(out_info_r[0].tc)}),
      .i_take_pg  ({out_info_r[1].desc.pg, out_info_r[0].desc.pg}),
      .i_done     (pend_done_r),
      .o_used     (pused),
      .o_used_next(pused_next),
      .o_group    (ppg),
      .o_class    (pcnt),
      .o_wrap     (wrap[1])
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
      .o_headroom_used(o_headroom_used),
      .o_wrap         (wrap[2])
  );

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
    for (int l = 0; l < NUM_LANES; l++) begin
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
      pkt_tc[l] = tc;
      pkt_color[l] = pkt.meta.color;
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
    end
  end

  // slack stage
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic signed [PEND_CNT_W+1:0] pcnt_now;

      pcnt_now = $signed((PEND_CNT_W + 2)'(look_pcnt_r[l])) + (PEND_CNT_W + 2)
          '($signed(look_pcnt_delta_r[l])) + (PEND_CNT_W + 2)'($signed(now_pcnt_delta[l]));
      slack_pcnt_nxt[l] = pcnt_now != '0;
    end
  end

  tn_adm_pool #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CELLS  (NUM_CELLS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_pool (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_desc_used      (dused_r),
      .i_pool_thr       (cfg_pool_thr_r),
      .i_look_copies    ({look_info_r[1].copies, look_info_r[0].copies}),
      .i_look_lossless  (look_lossless_r),
      .i_lookup_copies  ({look_info_nxt[1].copies, look_info_nxt[0].copies}),
      .i_decision_admit (out_admit_nxt),
      .i_decision_copies(out_copies),
      .i_deq_valid      ({i_deq[1].valid, i_deq[0].valid}),
      .o_short          (slack_pool_short),
      .o_decided        (out_decided)
  );

  // Pused in the decision stage is the count after this cycle's updates, so its compares are
  // made here, once for every number of entries the decisions before it can add.
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int k = 0; k < PEND_ROOM_N; k++) begin
        slack_pend_full_r[l][k] <= $signed(LIMIT_W'(pused_next)) + $signed(LIMIT_W'(k)) >=
            $signed(look_info_r[l].pend_limit);
      end
    end
  end

  // decision stage
  tn_adm_dec #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_dec (
      .i_valid           ({slack_info_r[1].valid, slack_info_r[0].valid}),
      .i_reason          ({slack_info_r[1].reason, slack_info_r[0].reason}),
      .i_copies          ({slack_info_r[1].copies, slack_info_r[0].copies}),
      .i_lossless        (slack_lossless_r),
      .i_mcast           ({slack_info_r[1].mcast, slack_info_r[0].mcast}),
      .i_port            ({slack_info_r[1].desc.port, slack_info_r[0].desc.port}),
      .i_tc              ({slack_info_r[1].tc, slack_info_r[0].tc}),
      .i_ecn             ({slack_info_r[1].ecn, slack_info_r[0].ecn}),
      .i_over_cells      (slack_over_cells),
      .i_marked          (slack_marked),
      .i_over_desc       (slack_over_desc),
      .i_over_cells_first(slack_over_cells_first),
      .i_marked_first    (slack_marked_first),
      .i_over_desc_first (slack_over_desc_first),
      .i_pool_short      (slack_pool_short),
      .i_pcnt_busy       (slack_pcnt_r),
      .i_prev_admit      (out_admit),
      .i_prev_entry      ({out_info_r[1].entry, out_info_r[0].entry}),
      .i_prev_copies     ({out_info_r[1].copies, out_info_r[0].copies}),
      .i_prev_port       ({out_info_r[1].desc.port, out_info_r[0].desc.port}),
      .i_prev_tc         ({out_info_r[1].tc, out_info_r[0].tc}),
      .i_pend_full       (slack_pend_full_r),
      .o_reason          (out_reason),
      .o_entry           (out_entry),
      .o_admit           (out_admit_nxt),
      .o_copies          (out_copies),
      .o_over_cells      (out_over_cells),
      .o_over_desc       (out_over_desc),
      .o_mark            (out_mark)
  );

  always_comb begin
    out_info_nxt = slack_info_r;
    for (int l = 0; l < NUM_LANES; l++) begin
      out_info_nxt[l].reason = out_reason[l];
      out_info_nxt[l].entry = out_entry[l];
      out_info_nxt[l].copies = out_copies[l];
      out_info_nxt[l].over_cells = out_over_cells[l];
      out_info_nxt[l].over_desc = out_over_desc[l];
      out_info_nxt[l].mark = out_mark[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_r        <= '0;
      cfg_info_r   <= '0;
      look_info_r  <= '0;
      slack_info_r <= '0;
      out_info_r   <= '0;
      out_admit    <= '0;
    end else begin
      pkt_r        <= i_pkt;
      cfg_info_r   <= cfg_info_nxt;
      look_info_r  <= look_info_nxt;
      slack_info_r <= look_info_r;
      out_info_r   <= out_info_nxt;
      out_admit    <= out_admit_nxt;
    end
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    cfg_pool_thr_r <= cfg_pool_thr_nxt;
    for (int l = 0; l < NUM_LANES; l++) begin
      logic [ PORT_IDX_W-1:0] port;
      logic [CLASS_IDX_W-1:0] tc;
      port = cfg_info_r[l].desc.port[PORT_IDX_W-1:0];
      tc   = cfg_info_r[l].tc;
      look_pcnt_r[l] <= pcnt[port][tc];
      look_pcnt_delta_r[l] <= pcnt_delta(
          cfg_info_r[l].desc.port, tc, out_info_r, out_admit, pend_done_r
      );
    end
    slack_lossless_r <= look_lossless_r;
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
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_ready_r <= 1'b0;
      port_busy_r <= '0;
      error_r     <= 1'b0;
    end else begin
      pkt_ready_r <= i_enq_ready && i_rel_ready && !i_hold;
      port_busy_r <= port_busy_nxt;
      error_r     <= wrap != '0;
    end
  end

  assign o_pkt_ready = pkt_ready_r;
  assign o_port_busy = port_busy_r;
  assign o_error = error_r;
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

endmodule
