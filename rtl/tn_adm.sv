module tn_adm
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CELLS   = 32768,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic                                                         i_clk,
    input  logic                                                         i_rst_n,
    input  tn_pg_cfg_t   [NUM_CLASSES-1:0]                               i_pg_cfg,
    input  tn_q_cfg_t    [NUM_CLASSES-1:0]                               i_q_cfg,
    /* verilator lint_off UNUSEDSIGNAL */
    // pend_reserve is read once the pending queue is built
    input  tn_glb_cfg_t                                                  i_glb_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  NUM_PORTS-1:0]                               i_flush,
    input  tn_charge_t   [            1:0]                               i_charge,
    input  tn_free_t     [            1:0]                               i_free,
    input  tn_pkt_t      [            1:0]                               i_pkt,
    output logic                                                         o_pkt_ready,
    output logic         [  NUM_PORTS-1:0][NUM_CLASSES-1:0]              o_doom,
    output tn_enq_t      [            1:0]                               o_enq,
    input  logic                                                         i_enq_ready,
    output tn_rel_t      [            1:0]                               o_rel,
    input  logic                                                         i_rel_ready,
    input  tn_enq_t      [            1:0]                               i_deq,
    output logic         [  NUM_PORTS-1:0][NUM_CLASSES-1:0]              o_xoff,
    output tn_drop_evt_t [            1:0]                               o_drop_evt,
    output tn_mark_evt_t [            1:0]                               o_mark_evt,
    output logic         [  NUM_PORTS-1:0]                               o_port_busy,
    output logic         [  NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] o_ing_cells,
    output logic         [  NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] o_ing_desc,
    output logic         [ NUM_QUEUES-1:0][    COUNT_W-1:0]              o_q_cells,
    output logic         [ NUM_QUEUES-1:0][    COUNT_W-1:0]              o_q_desc,
    output logic         [    COUNT_W-1:0]                               o_shared_used,
    output logic         [    COUNT_W-1:0]                               o_headroom_used,
    output logic         [    COUNT_W-1:0]                               o_desc_used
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
  localparam int unsigned PIPE_CYCLES = 5;
  localparam int unsigned TAG_W = 3;
  localparam int unsigned SKID_W = $clog2(PKT_SKID) + 2;

  // packet state carried from the configuration stage to the output
  typedef struct packed {
    logic               valid;
    logic [TAG_W-1:0]   tag;
    tn_drop_e           reason;
    logic               queue_valid;
    logic [QUEUE_W-1:0] qid;
    logic               lossless;
    logic               ecn;
    tn_desc_t           desc;
  } adm_info_t;

  // queue thresholds picked with the packet's configuration
  typedef struct packed {
    logic [COUNT_W-1:0]     cell_min;
    logic [ALPHA_VAL_W-1:0] cell_alpha;
    logic [COUNT_W-1:0]     desc_min;
    logic [ALPHA_VAL_W-1:0] desc_alpha;
    logic [COUNT_W-1:0]     mark;
    logic [COUNT_W-1:0]     desc_reserve;
  } adm_limit_t;

  typedef struct packed {
    logic signed [SLACK_W-1:0] cells;
    logic signed [SLACK_W-1:0] mark;
    logic signed [SLACK_W-1:0] desc;
    logic signed [SLACK_W-1:0] pool;
  } adm_slack_t;

  typedef struct packed {
    logic signed [DELTA_W-1:0] cells;
    logic signed [DELTA_W-1:0] desc;
    logic signed [DELTA_W-1:0] pool;
  } adm_delta_t;

  typedef struct packed {
    logic [PEND_W-1:0] cells;
    logic [PEND_W-1:0] desc;
    logic [PEND_W-1:0] pool;
  } adm_pend_t;

  // pipeline registers
  tn_pkt_t     [ NUM_LANES-1:0]                               pkt_r;
  adm_info_t   [ NUM_LANES-1:0]                               cfg_info_r;
  adm_info_t   [ NUM_LANES-1:0]                               cfg_info_nxt;
  adm_limit_t  [ NUM_LANES-1:0]                               cfg_limit_r;
  adm_limit_t  [ NUM_LANES-1:0]                               cfg_limit_nxt;
  adm_info_t   [ NUM_LANES-1:0]                               look_info_r;
  logic        [ NUM_LANES-1:0][    COUNT_W-1:0]              look_cells_r;
  logic        [ NUM_LANES-1:0][    COUNT_W-1:0]              look_desc_r;
  logic        [   COUNT_W-1:0]                               look_pool_r;
  logic        [ NUM_LANES-1:0][  ALPHA_VAL_W:0]              look_cell_thr_r;
  logic        [ NUM_LANES-1:0][  ALPHA_VAL_W:0]              look_cell_thr_nxt;
  logic        [ NUM_LANES-1:0][  ALPHA_VAL_W:0]              look_desc_thr_r;
  logic        [ NUM_LANES-1:0][  ALPHA_VAL_W:0]              look_desc_thr_nxt;
  logic        [ NUM_LANES-1:0][    COUNT_W-1:0]              look_mark_thr_r;
  logic signed [ NUM_LANES-1:0][    COUNT_W+1:0]              look_pool_thr_r;
  logic signed [ NUM_LANES-1:0][    COUNT_W+1:0]              look_pool_thr_nxt;
  adm_delta_t  [ NUM_LANES-1:0]                               look_delta_r;
  adm_info_t   [ NUM_LANES-1:0]                               slack_info_r;
  adm_slack_t  [ NUM_LANES-1:0]                               slack_r;
  adm_slack_t  [ NUM_LANES-1:0]                               slack_nxt;
  adm_info_t   [ NUM_LANES-1:0]                               out_info_r;
  adm_info_t   [ NUM_LANES-1:0]                               out_info_nxt;
  logic        [ NUM_LANES-1:0]                               out_admit_r;
  logic        [ NUM_LANES-1:0]                               out_admit_nxt;

  // input registers
  tn_enq_t     [ NUM_LANES-1:0]                               deq_r;

  // counters
  logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] dpg_r;
  logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] dpg_nxt;
  logic        [NUM_QUEUES-1:0][    COUNT_W-1:0]              qcells_r;
  logic        [NUM_QUEUES-1:0][    COUNT_W-1:0]              qcells_nxt;
  logic        [NUM_QUEUES-1:0][    COUNT_W-1:0]              qdesc_r;
  logic        [NUM_QUEUES-1:0][    COUNT_W-1:0]              qdesc_nxt;
  logic        [   COUNT_W-1:0]                               dused_r;
  logic        [   COUNT_W-1:0]                               dused_nxt;
  logic                                                       count_wrap;
  logic        [   COUNT_W-1:0]                               free_cells;
  logic        [   COUNT_W-1:0]                               free_desc_r;
  logic        [   COUNT_W-1:0]                               free_desc_nxt;
  logic        [ NUM_LANES-1:0][    ALPHA_W-1:0]              cell_code;
  logic        [ NUM_LANES-1:0][    ALPHA_W-1:0]              desc_code;
  logic        [ NUM_LANES-1:0][ALPHA_VAL_W-1:0]              cell_alpha;
  logic        [ NUM_LANES-1:0][ALPHA_VAL_W-1:0]              desc_alpha;

  logic                                                       pkt_ready_r;
  logic                                                       ready_last_r;
  logic        [ NUM_PORTS-1:0]                               port_busy_r;
  logic        [ NUM_PORTS-1:0]                               port_busy_nxt;
  logic        [     TAG_W-1:0]                               cycle_r;
  logic        [     TAG_W-1:0]                               cycle_nxt;
  logic        [    SKID_W-1:0]                               enq_skid_r;
  logic        [    SKID_W-1:0]                               enq_skid_nxt;
  logic        [    SKID_W-1:0]                               rel_skid_r;
  logic        [    SKID_W-1:0]                               rel_skid_nxt;

  // counter updates of this cycle and pending charges at the decision
  adm_delta_t  [ NUM_LANES-1:0]                               now_delta;
  adm_pend_t   [ NUM_LANES-1:0]                               out_pend;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deq_r <= '0;
    end else begin
      deq_r <= i_deq;
    end
  end

  // descriptor and queue accounting
  always_comb begin
    dpg_nxt    = dpg_r;
    qcells_nxt = qcells_r;
    qdesc_nxt  = qdesc_r;
    dused_nxt  = dused_r;
    count_wrap = 1'b0;
    for (int k = 0; k < NUM_LANES; k++) begin
      logic [ PORT_IDX_W-1:0] port;
      logic [CLASS_IDX_W-1:0] group;
      logic [QUEUE_IDX_W-1:0] queue;
      port  = out_info_r[k].desc.port[PORT_IDX_W-1:0];
      group = out_info_r[k].desc.pg[CLASS_IDX_W-1:0];
      queue = out_info_r[k].qid[QUEUE_IDX_W-1:0];
      if (out_info_r[k].valid && out_admit_r[k]) begin
        count_wrap |= dpg_nxt[port][group] == '1 || qdesc_nxt[queue] == '1 || dused_nxt == '1;
        count_wrap |= {1'b0, qcells_nxt[queue]} + (COUNT_W + 1)'(out_info_r[k].desc.cells)
            > (COUNT_W + 1)'({COUNT_W{1'b1}});
        dpg_nxt[port][group] += 1'b1;
        qcells_nxt[queue] += COUNT_W'(out_info_r[k].desc.cells);
        qdesc_nxt[queue] += 1'b1;
        dused_nxt += 1'b1;
      end
    end
    for (int k = 0; k < NUM_LANES; k++) begin
      logic [ PORT_IDX_W-1:0] port;
      logic [CLASS_IDX_W-1:0] group;
      logic [QUEUE_IDX_W-1:0] queue;
      port  = deq_r[k].desc.port[PORT_IDX_W-1:0];
      group = deq_r[k].desc.pg[CLASS_IDX_W-1:0];
      queue = deq_r[k].qid[QUEUE_IDX_W-1:0];
      if (deq_r[k].valid) begin
        count_wrap |= dpg_nxt[port][group] == '0 || qdesc_nxt[queue] == '0 || dused_nxt == '0;
        count_wrap |= qcells_nxt[queue] < COUNT_W'(deq_r[k].desc.cells);
        dpg_nxt[port][group] -= 1'b1;
        qcells_nxt[queue] -= COUNT_W'(deq_r[k].desc.cells);
        qdesc_nxt[queue] -= 1'b1;
        dused_nxt -= 1'b1;
      end
    end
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
      dpg_r       <= '0;
      qcells_r    <= '0;
      qdesc_r     <= '0;
      dused_r     <= '0;
      free_desc_r <= '0;
    end else begin
      dpg_r       <= dpg_nxt;
      qcells_r    <= qcells_nxt;
      qdesc_r     <= qdesc_nxt;
      dused_r     <= dused_nxt;
      free_desc_r <= free_desc_nxt;
    end
  end

  tn_adm_ing #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_ing (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pg_cfg       (i_pg_cfg),
      .i_shared_size  (i_glb_cfg.shared_size),
      .i_charge       (i_charge),
      .i_free         (i_free),
      .i_desc         (dpg_r),
      .o_free_cells   (free_cells),
      .o_xoff         (o_xoff),
      .o_doom         (o_doom),
      .o_cells        (o_ing_cells),
      .o_shared_used  (o_shared_used),
      .o_headroom_used(o_headroom_used)
  );

  // counter changes of this cycle as seen by a queue
  function automatic adm_delta_t queue_delta(
      input logic [QUEUE_W-1:0] qid, input adm_info_t [NUM_LANES-1:0] info,
      input logic [NUM_LANES-1:0] admit, input tn_enq_t [NUM_LANES-1:0] deq);
    adm_delta_t delta;
    delta = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (info[k].valid && admit[k]) begin
        delta.pool = delta.pool + 1'b1;
        if (info[k].qid == qid) begin
          delta.cells = delta.cells + DELTA_W'(info[k].desc.cells);
          delta.desc  = delta.desc + 1'b1;
        end
      end
      if (deq[k].valid) begin
        delta.pool = delta.pool - 1'b1;
        if (deq[k].qid == qid) begin
          delta.cells = delta.cells - DELTA_W'(deq[k].desc.cells);
          delta.desc  = delta.desc - 1'b1;
        end
      end
    end
    return delta;
  endfunction

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      now_delta[l] = queue_delta(look_info_r[l].qid, out_info_r, out_admit_r, deq_r);
    end
  end

  // configuration stage and fixed drop rules
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      tn_pkt_t    pkt;
      logic [CLASS_IDX_W-1:0] tc;
      logic [CLASS_IDX_W-1:0] group;
      logic [PORT_IDX_W-1:0] dest;
      logic dest_ok;

      pkt = pkt_r[l];
      tc = pkt.meta.tc[CLASS_IDX_W-1:0];
      group = pkt.meta.pg[CLASS_IDX_W-1:0];
      dest = pkt.meta.dest[PORT_IDX_W-1:0];
      dest_ok = pkt.meta.dest < GROUP_W'(NUM_PORTS);

      cfg_info_nxt[l].valid = pkt.valid;
      cfg_info_nxt[l].tag = cycle_r - TAG_W'(1);
      cfg_info_nxt[l].queue_valid = !pkt.meta.mcast && dest_ok;
      cfg_info_nxt[l].qid = cfg_info_nxt[l].queue_valid ? QUEUE_W'({dest, tc}) : '0;
      cfg_info_nxt[l].lossless = i_q_cfg[tc].lossless;
      cfg_info_nxt[l].ecn = pkt.meta.ecn;
      cfg_info_nxt[l].desc.head = pkt.head;
      cfg_info_nxt[l].desc.tail = pkt.tail;
      cfg_info_nxt[l].desc.bytes = pkt.bytes;
      cfg_info_nxt[l].desc.cells = pkt.cells;
      cfg_info_nxt[l].desc.mark = 1'b0;
      cfg_info_nxt[l].desc.copies = REF_W'(1);
      cfg_info_nxt[l].desc.port = pkt.port;
      cfg_info_nxt[l].desc.pg = pkt.meta.pg;

      if (pkt.reason == DROP_INGRESS && i_pg_cfg[group].lossless) begin
        cfg_info_nxt[l].reason = DROP_HEADROOM;
      end else if (pkt.reason != DROP_NONE) begin
        cfg_info_nxt[l].reason = pkt.reason;
      end else if (pkt.meta.mcast) begin
        cfg_info_nxt[l].reason = DROP_MCAST;
      end else if (!dest_ok) begin
        cfg_info_nxt[l].reason = DROP_BAD_DEST;
      end else if (i_flush[dest]) begin
        cfg_info_nxt[l].reason = DROP_FLUSH;
      end else begin
        cfg_info_nxt[l].reason = DROP_NONE;
      end

      cfg_limit_nxt[l].cell_min = i_q_cfg[tc].min;
      cfg_limit_nxt[l].cell_alpha = cell_alpha[l];
      cfg_limit_nxt[l].desc_min = i_q_cfg[tc].desc_min;
      cfg_limit_nxt[l].desc_alpha = desc_alpha[l];
      cfg_limit_nxt[l].mark = i_q_cfg[tc].mark;
      cfg_limit_nxt[l].desc_reserve = i_glb_cfg.desc_reserve;
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic [CLASS_IDX_W-1:0] tc;
      tc = pkt_r[l].meta.tc[CLASS_IDX_W-1:0];
      case (pkt_r[l].meta.color)
        COLOR_GREEN: cell_code[l] = i_q_cfg[tc].alpha[0];
        COLOR_YELLOW: cell_code[l] = i_q_cfg[tc].alpha[1];
        default: cell_code[l] = i_q_cfg[tc].alpha[2];
      endcase
      desc_code[l] = i_q_cfg[tc].desc_alpha;
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_alpha
    tn_adm_alpha u_cell_alpha (
        .i_code (cell_code[l]),
        .i_free (free_cells),
        .o_value(cell_alpha[l])
    );

    tn_adm_alpha u_desc_alpha (
        .i_code (desc_code[l]),
        .i_free (free_desc_r),
        .o_value(desc_alpha[l])
    );
  end

  // lookup stage thresholds
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      look_cell_thr_nxt[l] = (ALPHA_VAL_W + 1)'(cfg_limit_r[l].cell_min)
                           + (ALPHA_VAL_W + 1)'(cfg_limit_r[l].cell_alpha);
      look_desc_thr_nxt[l] = (ALPHA_VAL_W + 1)'(cfg_limit_r[l].desc_min)
                           + (ALPHA_VAL_W + 1)'(cfg_limit_r[l].desc_alpha);
      if (cfg_info_r[l].lossless) begin
        look_pool_thr_nxt[l] = (COUNT_W + 2)'(DESC_CAP);
      end else begin
        look_pool_thr_nxt[l] = $signed((COUNT_W + 2)'(DESC_CAP)) -
            $signed((COUNT_W + 2)'(cfg_limit_r[l].desc_reserve));
      end
    end
  end

  // slack stage
  // The lookup missed the counter updates of its own cycle and of this one, so both are added
  // here. Slack is the room left under a limit; a packet is over it when slack <= pending.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic signed [SLACK_W-1:0] cells_before;
      logic signed [SLACK_W-1:0] desc_before;
      logic signed [SLACK_W-1:0] pool_before;
      cells_before = $signed(SLACK_W'(look_cells_r[l])) + SLACK_W'(look_delta_r[l].cells) +
          SLACK_W'(now_delta[l].cells);
      desc_before = $signed(SLACK_W'(look_desc_r[l])) + SLACK_W'(look_delta_r[l].desc) +
          SLACK_W'(now_delta[l].desc);
      pool_before = $signed(SLACK_W'(look_pool_r)) + SLACK_W'(look_delta_r[l].pool) +
          SLACK_W'(now_delta[l].pool);
      slack_nxt[l].cells = $signed(SLACK_W'(look_cell_thr_r[l])) - cells_before;
      slack_nxt[l].mark = $signed(SLACK_W'(look_mark_thr_r[l])) - cells_before;
      slack_nxt[l].desc = $signed(SLACK_W'(look_desc_thr_r[l])) - desc_before;
      slack_nxt[l].pool = SLACK_W'($signed(look_pool_thr_r[l])) - pool_before;
    end
  end

  // decision stage
  // The packets decided last cycle are not yet in the counters, so their charges are pending.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      out_pend[l] = '0;
      for (int k = 0; k < NUM_LANES; k++) begin
        if (out_info_r[k].valid && out_admit_r[k]) begin
          out_pend[l].pool = out_pend[l].pool + 1'b1;
          if (out_info_r[k].qid == slack_info_r[l].qid) begin
            out_pend[l].cells = out_pend[l].cells + PEND_W'(out_info_r[k].desc.cells);
            out_pend[l].desc  = out_pend[l].desc + 1'b1;
          end
        end
      end
    end
  end

  function automatic tn_drop_e decide(
      input tn_drop_e fixed_reason, input logic lossless,
      input logic signed [SLACK_W-1:0] slack_cells, input logic signed [SLACK_W-1:0] slack_desc,
      input logic signed [SLACK_W-1:0] slack_pool, input adm_pend_t pend);
    logic over_cells;
    logic over_desc;
    logic over_pool;
    over_cells = slack_cells <= $signed(SLACK_W'(pend.cells));
    over_desc  = slack_desc <= $signed(SLACK_W'(pend.desc));
    over_pool  = slack_pool <= $signed(SLACK_W'(pend.pool));
    if (fixed_reason != DROP_NONE) return fixed_reason;
    if (lossless) return over_pool ? DROP_DESC_POOL : DROP_NONE;
    if (over_cells) return DROP_QUEUE_CELLS;
    if (over_desc) return DROP_QUEUE_DESC;
    if (over_pool) return DROP_DESC_POOL;
    return DROP_NONE;
  endfunction

  // lane 1 is decided both with and without lane 0's charge, then one is picked
  always_comb begin
    adm_pend_t pend_with_first;
    tn_drop_e  reason_alone;
    tn_drop_e  reason_after_first;
    logic      mark_alone;
    logic      mark_after_first;
    logic      same_queue;

    out_info_nxt = slack_info_r;

    out_info_nxt[0].reason = decide(
      slack_info_r[0].reason,
      slack_info_r[0].lossless,
      slack_r[0].cells,
      slack_r[0].desc,
      slack_r[0].pool,
      out_pend[0]
    );
    out_info_nxt[0].desc.mark = slack_info_r[0].ecn &&
        slack_r[0].mark <= $signed(SLACK_W'(out_pend[0].cells));
    out_admit_nxt[0] = out_info_nxt[0].reason == DROP_NONE;

    same_queue = slack_info_r[0].qid == slack_info_r[1].qid;
    pend_with_first = out_pend[1];
    pend_with_first.pool = pend_with_first.pool + 1'b1;
    if (same_queue) begin
      pend_with_first.cells = pend_with_first.cells + PEND_W'(slack_info_r[0].desc.cells);
      pend_with_first.desc  = pend_with_first.desc + 1'b1;
    end
    reason_alone = decide(
      slack_info_r[1].reason,
      slack_info_r[1].lossless,
      slack_r[1].cells,
      slack_r[1].desc,
      slack_r[1].pool,
      out_pend[1]
    );
    reason_after_first = decide(
      slack_info_r[1].reason,
      slack_info_r[1].lossless,
      slack_r[1].cells,
      slack_r[1].desc,
      slack_r[1].pool,
      pend_with_first
    );
    mark_alone = slack_r[1].mark <= $signed(SLACK_W'(out_pend[1].cells));
    mark_after_first = slack_r[1].mark <= $signed(SLACK_W'(pend_with_first.cells));

    if (slack_info_r[0].valid && out_admit_nxt[0]) begin
      out_info_nxt[1].reason = reason_after_first;
      out_info_nxt[1].desc.mark = slack_info_r[1].ecn && mark_after_first;
    end else begin
      out_info_nxt[1].reason = reason_alone;
      out_info_nxt[1].desc.mark = slack_info_r[1].ecn && mark_alone;
    end
    out_admit_nxt[1] = out_info_nxt[1].reason == DROP_NONE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_r        <= '0;
      cfg_info_r   <= '0;
      look_info_r  <= '0;
      slack_info_r <= '0;
      out_info_r   <= '0;
      out_admit_r  <= '0;
    end else begin
      pkt_r        <= i_pkt;
      cfg_info_r   <= cfg_info_nxt;
      look_info_r  <= cfg_info_r;
      slack_info_r <= look_info_r;
      out_info_r   <= out_info_nxt;
      out_admit_r  <= out_admit_nxt;
    end
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    cfg_limit_r <= cfg_limit_nxt;
    for (int l = 0; l < NUM_LANES; l++) begin
      look_cells_r[l] <= qcells_r[cfg_info_r[l].qid[QUEUE_IDX_W-1:0]];
      look_desc_r[l]  <= qdesc_r[cfg_info_r[l].qid[QUEUE_IDX_W-1:0]];
      look_delta_r[l] <= queue_delta(cfg_info_r[l].qid, out_info_r, out_admit_r, deq_r);
    end
    look_pool_r <= dused_r;
    look_cell_thr_r <= look_cell_thr_nxt;
    look_desc_thr_r <= look_desc_thr_nxt;
    for (int l = 0; l < NUM_LANES; l++) begin
      look_mark_thr_r[l] <= cfg_limit_r[l].mark;
    end
    look_pool_thr_r <= look_pool_thr_nxt;
    slack_r <= slack_nxt;
  end

  // outputs
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic dropped;
      dropped = out_info_r[l].valid && !out_admit_r[l];

      o_enq[l].valid = out_info_r[l].valid && out_admit_r[l];
      o_enq[l].qid = out_info_r[l].qid;
      o_enq[l].desc = out_info_r[l].desc;

      o_rel[l].valid = dropped && out_info_r[l].desc.cells != '0;
      o_rel[l].head = out_info_r[l].desc.head;
      o_rel[l].cells = out_info_r[l].desc.cells;
      o_rel[l].port = out_info_r[l].desc.port;
      o_rel[l].pg = out_info_r[l].desc.pg;

      o_drop_evt[l].valid = dropped;
      o_drop_evt[l].reason = out_info_r[l].reason;
      o_drop_evt[l].queue_valid = out_info_r[l].queue_valid;
      o_drop_evt[l].qid = out_info_r[l].qid;
      o_drop_evt[l].port = out_info_r[l].desc.port;
      o_drop_evt[l].pg = out_info_r[l].desc.pg;

      o_mark_evt[l].tc = CLASS_W'(out_info_r[l].qid[CLASS_IDX_W-1:0]);
      o_mark_evt[l].ports = '0;
      if (o_enq[l].valid && out_info_r[l].desc.mark) begin
        o_mark_evt[l].ports[PORT_W'(out_info_r[l].qid[CLASS_IDX_W+:PORT_IDX_W])] = 1'b1;
      end
    end
  end

  // egress ports with a packet past the flush check and not yet enqueued
  always_comb begin
    port_busy_nxt = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (cfg_info_nxt[l].valid && cfg_info_nxt[l].reason == DROP_NONE) begin
        port_busy_nxt[pkt_r[l].meta.dest[PORT_IDX_W-1:0]] = 1'b1;
      end
      if (cfg_info_r[l].valid && cfg_info_r[l].reason == DROP_NONE) begin
        port_busy_nxt[cfg_info_r[l].qid[CLASS_IDX_W+:PORT_IDX_W]] = 1'b1;
      end
      if (look_info_r[l].valid && look_info_r[l].reason == DROP_NONE) begin
        port_busy_nxt[look_info_r[l].qid[CLASS_IDX_W+:PORT_IDX_W]] = 1'b1;
      end
      if (out_info_nxt[l].valid && out_admit_nxt[l]) begin
        port_busy_nxt[out_info_nxt[l].qid[CLASS_IDX_W+:PORT_IDX_W]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_ready_r <= 1'b0;
      port_busy_r <= '0;
    end else begin
      pkt_ready_r <= i_enq_ready && i_rel_ready;
      port_busy_r <= port_busy_nxt;
    end
  end

  assign o_pkt_ready = pkt_ready_r;
  assign o_port_busy = port_busy_r;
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

  a_queue_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !count_wrap);

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_lane_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !out_info_r[l].valid || out_info_r[l].tag == cycle_r - TAG_W'(PIPE_CYCLES));
  end
endmodule
