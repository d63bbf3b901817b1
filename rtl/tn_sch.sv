module tn_sch
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  tn_sch_cfg_t    [NUM_QUEUES-1:0]                   i_sch_cfg,
    input  tn_shaper_cfg_t [ NUM_PORTS-1:0]                   i_port_shaper,
    input  logic           [ NUM_PORTS-1:0][ NUM_CLASSES-1:0] i_pause,
    input  logic           [ NUM_PORTS-1:0]                   i_flush,
    input  logic           [NUM_QUEUES-1:0]                   i_wd_fwd,
    input  logic           [NUM_QUEUES-1:0]                   i_wd_drop,
    input  logic           [NUM_QUEUES-1:0]                   i_q_ready,
    input  logic           [NUM_QUEUES-1:0]                   i_q_backlog,
    output tn_deq_t        [           1:0]                   o_deq,
    input  tn_enq_t        [           1:0]                   i_deq_desc,
    input  logic           [ NUM_PORTS-1:0]                   i_desc_taken,
    input  logic           [ NUM_PORTS-1:0][EGR_CREDIT_W-1:0] i_rel_credit,
    input  logic           [ NUM_PORTS-1:0]                   i_port_idle
);
  localparam int unsigned Q_W = $clog2(NUM_QUEUES);
  localparam int unsigned CLASS_SH = $clog2(NUM_CLASSES);
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned CREDIT_W = $clog2(SEL_DEPTH + 1);
  // A queue that sends alone pays for the credit of every member that waits for its shaper
  // below the cap, so its debt reaches that many caps and quanta and a few packets.
  localparam int unsigned CAP_BYTES = 1 << 16;
  localparam int unsigned DEBT_BOUND = (NUM_CLASSES - 1) * (CAP_BYTES + (1 << QUANTUM_W))
      + (1 << (BYTES_W + 2));
  localparam int unsigned DEFICIT_W = $clog2(DEBT_BOUND) + 1;
  localparam int unsigned WIDE_W = DEFICIT_W + 2;
  localparam int unsigned SUM_W = DEFICIT_W + CLASS_SH;
  localparam int unsigned FLIGHT_W = 2;
  localparam int unsigned CHARGE_W = BYTES_W + 1;
  localparam int unsigned NUM_LEVELS = 1 << CLASS_W;
  localparam int unsigned WAIT_W = $clog2(SEL_DEPTH + 1);

  // cycles between drained selections of a port that is sending other classes
  localparam int unsigned DRAIN_PACE = 4096;
  localparam int unsigned PACE_W = $clog2(DRAIN_PACE + 1);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [NUM_CLASSES-1:0][NUM_CLASSES-1:0] order_t;

  localparam wide_t DEFICIT_MAX = wide_t'((1 << (DEFICIT_W - 1)) - 1);
  localparam wide_t DEFICIT_MIN = -wide_t'(1 << (DEFICIT_W - 1));

  // a queue that cannot be dequeued as fast as its share stops taking credit here
  localparam deficit_t DEFICIT_CAP = deficit_t'(CAP_BYTES);

  // selection on its way to the charge, one per lane
  typedef struct packed {
    logic               valid;
    logic [QUEUE_W-1:0] qid;
    logic               minimum;
    logic               drain;
  } sel_t;

  typedef struct packed {
    logic                valid;
    logic [QUEUE_W-1:0]  qid;
    logic [CHARGE_W-1:0] bytes;
    logic                minimum;
    logic                drain;
  } charge_t;

  logic           [ NUM_PORTS-1:0][ NUM_CLASSES-1:0] pause_r;
  logic           [ NUM_PORTS-1:0]                   flush_r;
  logic           [NUM_QUEUES-1:0]                   wd_fwd_r;
  logic           [NUM_QUEUES-1:0]                   wd_drop_r;
  logic           [ NUM_PORTS-1:0][    CREDIT_W-1:0] credit_r;
  logic           [ NUM_PORTS-1:0][    CREDIT_W-1:0] credit_nxt;
  deficit_t       [NUM_QUEUES-1:0]                   deficit_r;
  deficit_t       [NUM_QUEUES-1:0]                   deficit_nxt;
  logic           [NUM_QUEUES-1:0]                   deficit_clip;
  order_t         [ NUM_PORTS-1:0]                   above_r;
  order_t         [ NUM_PORTS-1:0]                   above_nxt;
  logic           [ NUM_PORTS-1:0][     CLASS_W-1:0] credit_group_r;
  logic           [ NUM_PORTS-1:0][     CLASS_W-1:0] credit_group_nxt;
  logic           [NUM_QUEUES-1:0]                   credit_mask_r;
  logic           [NUM_QUEUES-1:0]                   member_r;
  logic           [NUM_QUEUES-1:0]                   member_nxt;
  logic           [ NUM_PORTS-1:0]                   debt_r;
  logic           [ NUM_PORTS-1:0]                   debt_nxt;
  logic           [ NUM_PORTS-1:0]                   bubble_r;
  logic           [ NUM_PORTS-1:0]                   credit_on;
  logic           [ NUM_PORTS-1:0][    CLASS_SH-1:0] class_ptr_r;
  logic           [ NUM_PORTS-1:0][    CLASS_SH-1:0] class_ptr_nxt;
  logic           [NUM_QUEUES-1:0][    FLIGHT_W-1:0] q_flight_r;
  logic           [NUM_QUEUES-1:0][    FLIGHT_W-1:0] q_flight_nxt;
  logic           [ NUM_PORTS-1:0][    FLIGHT_W-1:0] p_flight_r;
  logic           [ NUM_PORTS-1:0][    FLIGHT_W-1:0] p_flight_nxt;
  logic           [ NUM_PORTS-1:0]                   req_r;
  logic           [ NUM_PORTS-1:0]                   req_nxt;
  logic           [ NUM_PORTS-1:0]                   granted_r;
  logic           [ NUM_PORTS-1:0][    CLASS_SH-1:0] granted_class_r;
  logic           [ NUM_PORTS-1:0]                   repeated;
  logic           [ NUM_PORTS-1:0][    CLASS_SH-1:0] req_class_r;
  logic           [ NUM_PORTS-1:0][    CLASS_SH-1:0] req_class_nxt;
  logic           [ NUM_PORTS-1:0]                   req_min_r;
  logic           [ NUM_PORTS-1:0]                   req_min_nxt;
  sel_t           [           1:0]                   sel_r;
  sel_t           [           1:0]                   sel_nxt;
  sel_t           [           1:0]                   ret_r;
  charge_t        [           1:0]                   charge_r;
  charge_t        [           1:0]                   charge_nxt;

  logic           [NUM_QUEUES-1:0]                   drain;
  logic           [NUM_QUEUES-1:0]                   allowed;
  logic           [NUM_QUEUES-1:0]                   waiting;
  logic           [NUM_QUEUES-1:0]                   charge_wait;
  logic           [NUM_QUEUES-1:0]                   selected_last;
  logic           [NUM_QUEUES-1:0]                   serve;
  logic           [NUM_QUEUES-1:0]                   open;
  logic           [NUM_QUEUES-1:0]                   eligible;
  logic           [NUM_QUEUES-1:0]                   outstanding;
  logic           [NUM_QUEUES-1:0]                   solvent;
  logic           [NUM_QUEUES-1:0]                   below_min;
  logic           [NUM_QUEUES-1:0]                   min_credit;
  logic           [NUM_QUEUES-1:0]                   max_debt;
  tn_shaper_cfg_t [NUM_QUEUES-1:0]                   min_cfg;
  tn_shaper_cfg_t [NUM_QUEUES-1:0]                   max_cfg;
  logic           [ NUM_PORTS-1:0]                   port_debt;
  logic           [NUM_QUEUES-1:0]                   max_on;
  logic           [ NUM_PORTS-1:0]                   port_on;
  logic           [ NUM_PORTS-1:0]                   p_charge_nxt;
  logic           [ NUM_PORTS-1:0]                   p_charge_r;
  logic           [ NUM_PORTS-1:0][    CLASS_SH-1:0] p_class_nxt;
  logic           [ NUM_PORTS-1:0][    CLASS_SH-1:0] p_class_r;
  logic           [ NUM_PORTS-1:0]                   p_min_nxt;
  logic           [ NUM_PORTS-1:0]                   p_min_r;
  logic           [ NUM_PORTS-1:0][    CHARGE_W-1:0] p_bytes_nxt;
  logic           [ NUM_PORTS-1:0][    CHARGE_W-1:0] p_bytes_r;
  logic           [NUM_QUEUES-1:0]                   q_busy_r;
  logic           [NUM_QUEUES-1:0]                   q_busy_nxt;
  logic           [ NUM_PORTS-1:0]                   p_busy_r;
  logic           [ NUM_PORTS-1:0]                   p_busy_nxt;
  logic           [ NUM_PORTS-1:0]                   req_drain;
  logic           [ NUM_PORTS-1:0]                   offer;
  logic           [           1:0][   NUM_PORTS-1:0] port_gnt;
  logic           [           1:0]                   grant;
  logic           [           1:0][  PORT_IDX_W-1:0] grant_port;
  logic           [ NUM_PORTS-1:0]                   granted;

  // release credits of egress, and whether each selection still waiting there was drained
  logic           [ NUM_PORTS-1:0][EGR_CREDIT_W-1:0] rel_credit_r;
  logic           [ NUM_PORTS-1:0][   SEL_DEPTH-1:0] drained_r;
  logic           [ NUM_PORTS-1:0][   SEL_DEPTH-1:0] drained_nxt;
  logic           [ NUM_PORTS-1:0][      WAIT_W-1:0] drained_wait;
  logic           [ NUM_PORTS-1:0]                   room_offer;
  logic           [ NUM_PORTS-1:0]                   room_choice;
  logic           [NUM_QUEUES-1:0]                   held;
  logic           [ NUM_PORTS-1:0]                   req_held;
  logic           [ NUM_PORTS-1:0]                   port_idle_r;
  logic           [ NUM_PORTS-1:0][      PACE_W-1:0] pace_r;
  logic           [ NUM_PORTS-1:0][      PACE_W-1:0] pace_nxt;
  logic           [ NUM_PORTS-1:0]                   drain_due;
  logic           [ NUM_PORTS-1:0]                   taken_drained_r;
  logic           [ NUM_PORTS-1:0]                   taken_drained_nxt;

  // token buckets
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      min_cfg[q] = i_sch_cfg[q].min_shaper;
      max_cfg[q] = i_sch_cfg[q].max_shaper;
    end
  end

  tn_sch_bucket #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_bucket (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_min_cfg     (min_cfg),
      .i_max_cfg     (max_cfg),
      .i_port_cfg    (i_port_shaper),
      .i_charge      (p_charge_r),
      .i_charge_class(p_class_r),
      .i_charge_min  (p_min_r),
      .i_charge_bytes(p_bytes_r),
      .o_min_credit  (min_credit),
      .o_max_debt    (max_debt),
      .o_port_debt   (port_debt),
      .o_max_on      (max_on),
      .o_port_on     (port_on)
  );

  // charges from the descriptors read two cycles earlier
  // The two lanes always charge different ports, so the charge is registered per port and
  // the bucket update starts from flops of its own.
  always_comb begin
    p_charge_nxt = '0;
    p_class_nxt = '0;
    p_min_nxt = '0;
    p_bytes_nxt = '0;
    for (int k = 0; k < 2; k++) begin
      if (charge_nxt[k].valid && !charge_nxt[k].drain) begin
        p_charge_nxt[charge_nxt[k].qid[Q_W-1:CLASS_SH]] = 1'b1;
        p_class_nxt[charge_nxt[k].qid[Q_W-1:CLASS_SH]] = charge_nxt[k].qid[CLASS_SH-1:0];
        p_min_nxt[charge_nxt[k].qid[Q_W-1:CLASS_SH]] = charge_nxt[k].minimum;
        p_bytes_nxt[charge_nxt[k].qid[Q_W-1:CLASS_SH]] = charge_nxt[k].bytes;
      end
    end
  end

  always_comb begin
    selected_last = '0;
    for (int k = 0; k < 2; k++) begin
      if (sel_r[k].valid) selected_last[sel_r[k].qid[Q_W-1:0]] = 1'b1;
    end
  end

  // discard room and pace
  // A drained selection takes a release credit of egress when its discard begins. A watchdog
  // drain is selected only while the credits exceed the drained selections still waiting,
  // counting the request in the second stage, so the egress port never holds its other classes
  // behind a discard that waits for a credit. A drained selection still takes a place ahead of
  // the packet being sent, so a port that holds a packet of another class takes one drained
  // selection per DRAIN_PACE cycles. A flushed port has no other class and is exempt.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      drained_wait[p] = WAIT_W'($countones(drained_r[p]));
      drain_due[p] = port_idle_r[p] || (32'(pace_r[p]) == DRAIN_PACE)
          || (taken_drained_r[p] && (32'(drained_wait[p]) + 32'(credit_r[p]) == SEL_DEPTH));
      room_offer[p] = 32'(rel_credit_r[p]) > 32'(drained_wait[p]);
      room_choice[p] = 32'(rel_credit_r[p]) > 32'(drained_wait[p]) + 32'(req_r[p] && req_drain[p]);
    end
  end

  // eligibility
  // The wait for a charge reads whether a shaper is on from the bucket, which takes it at the
  // refill that also fills the bucket, so a selection made before a shaper is on is covered by
  // a burst of at least one packet.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [Q_W-1:0] q;
        q = Q_W'(p * NUM_CLASSES + c);
        drain[q] = flush_r[p] || wd_drop_r[q];
        allowed[q] = drain[q] || ((!pause_r[p][c] || wd_fwd_r[q]) && !max_debt[q] && !port_debt[p]);
        charge_wait[q] = !drain[q] && ((max_on[q] && q_busy_r[q]) || (port_on[p] && p_busy_r[p]));
        waiting[q] = charge_wait[q] || (!drain[q] && max_on[q] && selected_last[q]);
        held[q] = wd_drop_r[q] && !flush_r[p] && !(room_choice[p] && drain_due[p]);
        serve[q] = i_q_backlog[q] && allowed[q] && !waiting[q] && !held[q];
        open[q] = i_q_backlog[q] && (drain[q] || !pause_r[p][c] || wd_fwd_r[q]) && !held[q];
        eligible[q] = serve[q] && i_q_ready[q] && !selected_last[q];
        outstanding[q] = q_busy_r[q] || (req_r[p] && (req_class_r[p] == CLASS_SH'(c)));
        solvent[q] = !deficit_r[q][DEFICIT_W-1];
        below_min[q] = min_credit[q] && !drain[q];
      end
    end
  end

  // per-port choice: queues below their minimum first, then the highest group, then dwrr
  // The tier, the group and the largest deficit are taken from the queues that may be served,
  // and the port waits while the chosen queue refetches its head. The largest deficit is read
  // from the registered compare matrix, one cycle late, so while the group has an eligible
  // queue that is neither outstanding nor in debt the choice is made among those only. The
  // debt condition matters because passing over in favour of a queue in debt hands the low
  // quanta extra slots at short packets. A selection is outstanding from its request until its
  // charge.
  always_comb begin
    logic [NUM_CLASSES-1:0] candidate;
    logic [NUM_CLASSES-1:0] ready;
    logic [NUM_CLASSES-1:0] fresh;
    logic [NUM_CLASSES-1:0] choice;
    logic [NUM_CLASSES-1:0] best;
    logic [NUM_CLASSES-1:0] pick;
    logic [NUM_CLASSES-1:0] contender;
    logic [ NUM_LEVELS-1:0] level;
    logic [    CLASS_W-1:0] top_group;
    logic                   top_min;
    for (int p = 0; p < NUM_PORTS; p++) begin
      top_min = (serve[p*NUM_CLASSES+:NUM_CLASSES] & below_min[p*NUM_CLASSES+:NUM_CLASSES]) != '0;
      level   = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        contender[c] = serve[p*NUM_CLASSES+c] && (below_min[p*NUM_CLASSES+c] || !top_min);
        if (contender[c]) level[i_sch_cfg[p*NUM_CLASSES+c].group] = 1'b1;
      end
      top_group = '0;
      for (int g = 0; g < NUM_LEVELS; g++) begin
        if (level[g]) top_group = CLASS_W'(g);
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        candidate[c] = contender[c] && (i_sch_cfg[p*NUM_CLASSES+c].group == top_group);
      end
      ready = eligible[p*NUM_CLASSES+:NUM_CLASSES];

      // largest deficit, among the eligible solvent candidates with none outstanding if any
      fresh = candidate & ready & ~outstanding[p*NUM_CLASSES+:NUM_CLASSES]
          & solvent[p*NUM_CLASSES+:NUM_CLASSES];
      choice = (top_min || (fresh == '0)) ? candidate : fresh;
      for (int a = 0; a < NUM_CLASSES; a++) begin
        best[a] = choice[a];
        for (int b = 0; b < NUM_CLASSES; b++) begin
          if (b != a && choice[b] && above_r[p][b][a] && !top_min) best[a] = 1'b0;
        end
      end
      pick = best & ready;

      // the request still waiting for the arbiter may take the last credit
      req_nxt[p] = (pick != '0) && (credit_r[p] > CREDIT_W'(req_r[p]));
      req_class_nxt[p] = '0;
      for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
        if (pick[c]) req_class_nxt[p] = CLASS_SH'(c);
      end
      for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
        if (pick[c] && (CLASS_SH'(c) >= class_ptr_r[p])) req_class_nxt[p] = CLASS_SH'(c);
      end
      req_min_nxt[p] = top_min;
    end
  end

  // second stage: drop a request whose queue was just selected, whose class was just paused
  // or whose shaper waits for a charge, then grant two ports with rotating priority
  // The offer reads registered state only. A queue selected in the last cycle is the one
  // granted to its port then, so its class is compared with the registered grant instead of
  // decoding sel_r, and the charge wait needs no sel_r term once that queue is left out.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      repeated[p] = granted_r[p] && (granted_class_r[p] == req_class_r[p]);
      req_drain[p] = drain[p*NUM_CLASSES+int'(req_class_r[p])];
      req_held[p] = !flush_r[p] && !(room_offer[p] && drain_due[p]);
      offer[p] = req_r[p] && !repeated[p]
          && (req_drain[p] ? !req_held[p] : (allowed[p*NUM_CLASSES+int'(req_class_r[p])]
          && !charge_wait[p*NUM_CLASSES+int'(req_class_r[p])]));
    end
  end

  tn_arb #(
      .NUM_REQ(NUM_PORTS),
      .NUM_GNT(2)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      ({offer, offer}),
      .o_gnt      (port_gnt),
      .o_gnt_valid(grant),
      .o_gnt_idx  (grant_port)
  );

  always_comb begin
    granted = port_gnt[0] | port_gnt[1];
    for (int k = 0; k < 2; k++) begin
      logic [CLASS_SH-1:0] grant_class;
      grant_class = '0;
      sel_nxt[k].minimum = 1'b0;
      sel_nxt[k].drain = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_gnt[k][p]) begin
          grant_class = grant_class | req_class_r[p];
          sel_nxt[k].minimum = sel_nxt[k].minimum | req_min_r[p];
          sel_nxt[k].drain = sel_nxt[k].drain | req_drain[p];
        end
      end
      sel_nxt[k].valid = grant[k];
      sel_nxt[k].qid   = QUEUE_W'({grant_port[k], grant_class});
    end
  end

  // the descriptor of a selection returns in the lane it was selected in
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      charge_nxt[k].valid   = i_deq_desc[k].valid;
      charge_nxt[k].qid     = i_deq_desc[k].qid;
      charge_nxt[k].bytes   = CHARGE_W'(i_deq_desc[k].desc.bytes) + CHARGE_W'(WIRE_OVERHEAD);
      charge_nxt[k].minimum = ret_r[k].minimum;
      charge_nxt[k].drain   = ret_r[k].drain;
    end
  end

  // credits, class pointers and charges in flight
  // A selection is counted in flight from the cycle after it shows on o_deq, which keeps the
  // arbiter out of the flight counters. The port busy bit takes the grant at once. The queue
  // busy bit takes it from sel_r one cycle later, and the wait for a charge covers that cycle
  // with selected_last, so no decode of the grant reaches the 128 queue bits.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      credit_nxt[p] = credit_r[p] - CREDIT_W'(granted[p]) + CREDIT_W'(i_desc_taken[p]);
      class_ptr_nxt[p] = granted[p] ? req_class_r[p] + CLASS_SH'(1) : class_ptr_r[p];
      p_flight_nxt[p] = p_flight_r[p];
    end
    q_flight_nxt = q_flight_r;
    for (int k = 0; k < 2; k++) begin
      if (sel_r[k].valid) begin
        q_flight_nxt[sel_r[k].qid[Q_W-1:0]] = q_flight_nxt[sel_r[k].qid[Q_W-1:0]] + 1'b1;
        p_flight_nxt[sel_r[k].qid[Q_W-1:CLASS_SH]] =
            p_flight_nxt[sel_r[k].qid[Q_W-1:CLASS_SH]] + 1'b1;
      end
      if (charge_r[k].valid) begin
        q_flight_nxt[charge_r[k].qid[Q_W-1:0]] = q_flight_nxt[charge_r[k].qid[Q_W-1:0]] - 1'b1;
        p_flight_nxt[charge_r[k].qid[Q_W-1:CLASS_SH]] =
            p_flight_nxt[charge_r[k].qid[Q_W-1:CLASS_SH]] - 1'b1;
      end
    end
  end

  // drain bits of the waiting selections, oldest first, shifted out as egress takes them
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      int unsigned waiting_after;
      waiting_after = SEL_DEPTH - 32'(credit_r[p]) - 32'(i_desc_taken[p]);
      for (int k = 0; k < SEL_DEPTH; k++) begin
        if (i_desc_taken[p]) drained_nxt[p][k] = (k + 1 < SEL_DEPTH) && drained_r[p][k+1];
        else drained_nxt[p][k] = drained_r[p][k];
        if (granted[p] && (k == waiting_after)) drained_nxt[p][k] = req_drain[p];
      end
    end
  end

  // cycles since the last drained selection, and whether egress last took a drained one
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      taken_drained_nxt[p] = i_desc_taken[p] ? drained_r[p][0] : taken_drained_r[p];
      if (granted[p] && req_drain[p]) pace_nxt[p] = '0;
      else if (32'(pace_r[p]) < DRAIN_PACE) pace_nxt[p] = pace_r[p] + 1'b1;
      else pace_nxt[p] = pace_r[p];
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) q_busy_nxt[q] = q_flight_nxt[q] != '0;
    for (int p = 0; p < NUM_PORTS; p++) p_busy_nxt[p] = (p_flight_nxt[p] != '0) || granted[p];
  end

  // deficits
  // The two lanes always charge different ports, so one subtractor per port reads the deficit
  // of the charged class rather than one per queue. The credit is added ahead of the charge,
  // which keeps one adder off the path from the returned descriptor. Drained packets are not
  // charged, because a held queue misses the credits and its debt would grow for the whole
  // drain.
  always_comb begin
    logic  [   CLASS_SH-1:0] charge_class;
    logic  [    BYTES_W-1:0] charge;
    logic                    charge_hit;
    wide_t [NUM_CLASSES-1:0] credited;
    wide_t                   port_charged;
    wide_t                   charged;
    credit_group_nxt = credit_group_r;
    for (int p = 0; p < NUM_PORTS; p++) begin
      charge_class = '0;
      charge = '0;
      charge_hit = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (i_deq_desc[k].valid && !ret_r[k].minimum && !ret_r[k].drain
            && (i_deq_desc[k].qid[Q_W-1:CLASS_SH] == PORT_IDX_W'(p))) begin
          charge_class = i_deq_desc[k].qid[CLASS_SH-1:0];
          charge = i_deq_desc[k].desc.bytes;
          charge_hit = 1'b1;
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        credited[c] = wide_t'(deficit_r[p*NUM_CLASSES+c]);
        if (credit_on[p] && credit_mask_r[p*NUM_CLASSES+c])
          credited[c] = credited[c] + wide_t'(i_sch_cfg[p*NUM_CLASSES+c].quantum);
      end
      port_charged = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (charge_class == CLASS_SH'(c)) begin
          port_charged = port_charged | credited[c];
          if (charge_hit) credit_group_nxt[p] = i_sch_cfg[p*NUM_CLASSES+c].group;
        end
      end
      port_charged = port_charged - wide_t'(charge);

      // an empty queue gives up a positive deficit but keeps a debt
      for (int c = 0; c < NUM_CLASSES; c++) begin
        charged = (charge_hit && (charge_class == CLASS_SH'(c))) ? port_charged : credited[c];
        if (!i_q_backlog[p*NUM_CLASSES+c] && (charged > 0)) charged = '0;
        deficit_clip[p*NUM_CLASSES+c] = (charged > DEFICIT_MAX) || (charged < DEFICIT_MIN);
        if (charged > DEFICIT_MAX) deficit_nxt[p*NUM_CLASSES+c] = deficit_t'(DEFICIT_MAX);
        else if (charged < DEFICIT_MIN) deficit_nxt[p*NUM_CLASSES+c] = deficit_t'(DEFICIT_MIN);
        else deficit_nxt[p*NUM_CLASSES+c] = deficit_t'(charged);
      end
    end
  end

  // credit
  // Each port sums the deficits of the queues of its last charged group that hold packets and
  // are not paused or held, taken from a register to keep the sum off the input paths. A
  // negative sum credits the queues it was taken over in the next cycle, and the sum of that
  // cycle is dropped because it was taken before the credit. A queue at the cap is left out of
  // both. A queue that waits for its shaper is still credited, because one that may be served
  // for only a cycle or two per packet would take about one credit per packet, and its debt
  // would grow without bound at a small quantum.
  always_comb begin
    sum_t sum;
    for (int p = 0; p < NUM_PORTS; p++) begin
      sum = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        member_nxt[p*NUM_CLASSES+c] = open[p*NUM_CLASSES+c]
            && (i_sch_cfg[p*NUM_CLASSES+c].group == credit_group_r[p])
            && (deficit_r[p*NUM_CLASSES+c] < DEFICIT_CAP);
        if (member_r[p*NUM_CLASSES+c]) sum = sum + sum_t'(deficit_r[p*NUM_CLASSES+c]);
      end
      debt_nxt[p]  = sum < 0;
      credit_on[p] = debt_r[p] && !bubble_r[p];
    end
  end

  // deficit order per port, a over b
  always_comb begin
    above_nxt = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int a = 0; a < NUM_CLASSES; a++) begin
        for (int b = a + 1; b < NUM_CLASSES; b++) begin
          above_nxt[p][b][a] = deficit_r[p*NUM_CLASSES+a] < deficit_r[p*NUM_CLASSES+b];
          above_nxt[p][a][b] = !above_nxt[p][b][a]
              && (deficit_r[p*NUM_CLASSES+a] != deficit_r[p*NUM_CLASSES+b]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    req_class_r     <= req_class_nxt;
    granted_class_r <= req_class_r;
    req_min_r       <= req_min_nxt;
    p_class_r       <= p_class_nxt;
    p_min_r         <= p_min_nxt;
    p_bytes_r       <= p_bytes_nxt;
    above_r         <= above_nxt;
    member_r        <= member_nxt;
    credit_mask_r   <= member_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pause_r        <= '0;
      flush_r        <= '0;
      wd_fwd_r       <= '0;
      wd_drop_r      <= '0;
      credit_r       <= {NUM_PORTS{CREDIT_W'(SEL_DEPTH)}};
      deficit_r      <= '0;
      credit_group_r <= '0;
      debt_r         <= '0;
      bubble_r       <= '0;
      q_flight_r     <= '0;
      p_flight_r     <= '0;
      req_r          <= '0;
      granted_r      <= '0;
      class_ptr_r    <= '0;
      sel_r          <= '0;
      ret_r          <= '0;
      charge_r       <= '0;
      p_charge_r     <= '0;
      q_busy_r       <= '0;
      p_busy_r       <= '0;
    end else begin
      pause_r        <= i_pause;
      flush_r        <= i_flush;
      wd_fwd_r       <= i_wd_fwd;
      wd_drop_r      <= i_wd_drop;
      credit_r       <= credit_nxt;
      deficit_r      <= deficit_nxt;
      credit_group_r <= credit_group_nxt;
      debt_r         <= debt_nxt;
      bubble_r       <= credit_on;
      q_flight_r     <= q_flight_nxt;
      p_flight_r     <= p_flight_nxt;
      req_r          <= req_nxt;
      granted_r      <= granted;
      class_ptr_r    <= class_ptr_nxt;
      sel_r          <= sel_nxt;
      ret_r          <= sel_r;
      charge_r       <= charge_nxt;
      p_charge_r     <= p_charge_nxt;
      q_busy_r       <= q_busy_nxt;
      p_busy_r       <= p_busy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_credit_r    <= {NUM_PORTS{EGR_CREDIT_W'(EGR_CREDITS)}};
      drained_r       <= '0;
      port_idle_r     <= '1;
      pace_r          <= {NUM_PORTS{PACE_W'(DRAIN_PACE)}};
      taken_drained_r <= '0;
    end else begin
      rel_credit_r    <= i_rel_credit;
      drained_r       <= drained_nxt;
      port_idle_r     <= i_port_idle;
      pace_r          <= pace_nxt;
      taken_drained_r <= taken_drained_nxt;
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      o_deq[k].valid = sel_r[k].valid;
      o_deq[k].qid   = sel_r[k].qid;
    end
  end

  a_two_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(sel_r[0].valid && sel_r[1].valid)
      || (sel_r[0].qid[Q_W-1:CLASS_SH] != sel_r[1].qid[Q_W-1:CLASS_SH]));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(credit_r[p]) <= SEL_DEPTH);

    a_credit_spent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !granted[p] || (credit_r[p] != '0));

    a_credit_returned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_desc_taken[p] || (32'(credit_r[p]) < SEL_DEPTH) || granted[p]);

    a_port_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(p_flight_r[p]) <= SEL_DEPTH);

    a_drained_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(drained_r[p]) >> (SEL_DEPTH - 32'(credit_r[p]))) == 0);

    a_drain_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(granted[p] && req_drain[p] && !flush_r[p])
      || ((32'(rel_credit_r[p]) > 32'(drained_wait[p])) && drain_due[p]));

    a_request_eligible :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !req_nxt[p] || eligible[p*NUM_CLASSES+int'(req_class_nxt[p])]);
  end

  a_deficit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deficit_clip == '0);

  for (genvar k = 0; k < 2; k++) begin : g_select_check
    a_selected_eligible :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !sel_nxt[k].valid || sel_nxt[k].drain || allowed[sel_nxt[k].qid[Q_W-1:0]]);

    a_charge_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !charge_r[k].valid || ((q_flight_r[charge_r[k].qid[Q_W-1:0]] != '0)
      && (p_flight_r[charge_r[k].qid[Q_W-1:CLASS_SH]] != '0)));

    a_desc_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_deq_desc[k].valid == ret_r[k].valid)
      && (!ret_r[k].valid || (i_deq_desc[k].qid == ret_r[k].qid)));
  end
endmodule
