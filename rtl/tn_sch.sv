module tn_sch
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  tn_sch_cfg_t [NUM_QUEUES-1:0]                  i_sch_cfg,
    input  logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0] i_pause,
    input  logic        [ NUM_PORTS-1:0]                  i_flush,
    input  logic        [NUM_QUEUES-1:0]                  i_q_ready,
    output tn_deq_t     [           1:0]                  o_deq,
    input  tn_enq_t     [           1:0]                  i_deq_desc,
    input  logic        [ NUM_PORTS-1:0]                  i_desc_taken
);
  localparam int unsigned Q_W = $clog2(NUM_QUEUES);
  localparam int unsigned CLASS_SH = $clog2(NUM_CLASSES);
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned CREDIT_W = $clog2(SEL_DEPTH + 1);
  localparam int unsigned DEFICIT_W = QUANTUM_W + 3;

  // a selected queue counts as backlogged this long, which covers the head refetch in tn_qm
  localparam int unsigned RECENT = 15;
  localparam int unsigned RECENT_W = $clog2(RECENT + 1);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  logic     [ NUM_PORTS-1:0][NUM_CLASSES-1:0] pause_r;
  logic     [ NUM_PORTS-1:0]                  flush_r;
  logic     [ NUM_PORTS-1:0][   CREDIT_W-1:0] credit_r;
  logic     [ NUM_PORTS-1:0][   CREDIT_W-1:0] credit_nxt;
  deficit_t [NUM_QUEUES-1:0]                  deficit_r;
  deficit_t [NUM_QUEUES-1:0]                  deficit_nxt;
  logic     [ NUM_PORTS-1:0][   CLASS_SH-1:0] class_ptr_r;
  logic     [ NUM_PORTS-1:0][   CLASS_SH-1:0] class_ptr_nxt;
  logic     [NUM_QUEUES-1:0][   RECENT_W-1:0] recent_r;
  logic     [NUM_QUEUES-1:0][   RECENT_W-1:0] recent_nxt;
  logic     [ NUM_PORTS-1:0]                  req_r;
  logic     [ NUM_PORTS-1:0]                  repeat_r;
  logic     [ NUM_PORTS-1:0]                  repeat_nxt;
  logic     [ NUM_PORTS-1:0]                  req_nxt;
  logic     [ NUM_PORTS-1:0][   CLASS_SH-1:0] req_class_r;
  logic     [ NUM_PORTS-1:0][   CLASS_SH-1:0] req_class_nxt;
  tn_deq_t  [           1:0]                  deq_r;
  tn_deq_t  [           1:0]                  deq_nxt;

  logic     [NUM_QUEUES-1:0]                  selected_last;
  logic     [NUM_QUEUES-1:0]                  eligible;
  logic     [NUM_QUEUES-1:0]                  top;
  logic     [NUM_QUEUES-1:0]                  refill;
  logic     [NUM_QUEUES-1:0]                  active;
  logic     [NUM_QUEUES-1:0]                  pending;
  logic     [ NUM_PORTS-1:0]                  offer;
  logic     [           1:0][  NUM_PORTS-1:0] port_gnt;
  logic     [           1:0]                  grant;
  logic     [           1:0][ PORT_IDX_W-1:0] grant_port;
  logic     [ NUM_PORTS-1:0]                  granted;

  always_comb begin
    pending = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (req_r[p]) pending[p*NUM_CLASSES+int'(req_class_r[p])] = 1'b1;
    end
  end

  always_comb begin
    selected_last = '0;
    for (int k = 0; k < 2; k++) begin
      if (deq_r[k].valid) selected_last[deq_r[k].qid[Q_W-1:0]] = 1'b1;
    end
  end

  // eligibility
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        eligible[p*NUM_CLASSES+c] = i_q_ready[p*NUM_CLASSES+c]
            && !selected_last[p*NUM_CLASSES+c]
            && (flush_r[p] || !pause_r[p][c]);
      end
    end
  end

  // a queue that is neither ready nor requested nor recently selected is taken as empty
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      active[q] = i_q_ready[q] || pending[q] || (recent_r[q] != '0);
    end
  end

  // per-port choice: highest eligible group, then dwrr among positive deficits
  always_comb begin
    logic [NUM_CLASSES-1:0] candidate;
    logic [NUM_CLASSES-1:0] owed;
    logic [    CLASS_W-1:0] top_group;
    top = '0;
    refill = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      top_group = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        top[p*NUM_CLASSES+c] = eligible[p*NUM_CLASSES+c];
        for (int d = 0; d < NUM_CLASSES; d++) begin
          if (eligible[p*NUM_CLASSES+d]
              && (i_sch_cfg[p*NUM_CLASSES+d].group > i_sch_cfg[p*NUM_CLASSES+c].group)) begin
            top[p*NUM_CLASSES+c] = 1'b0;
          end
        end
        candidate[c] = top[p*NUM_CLASSES+c] && (deficit_r[p*NUM_CLASSES+c] > 0);
        if (top[p*NUM_CLASSES+c]) top_group = top_group | i_sch_cfg[p*NUM_CLASSES+c].group;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        owed[c] = ((recent_r[p*NUM_CLASSES+c] != '0) || pending[p*NUM_CLASSES+c])
            && (deficit_r[p*NUM_CLASSES+c] > 0)
            && (i_sch_cfg[p*NUM_CLASSES+c].group == top_group);
      end

      // a round ends when no queue of the group is left with a positive deficit, counting a
      // recently selected queue whose head is still being refetched; the cap of one quantum
      // keeps a paused queue from growing its deficit without bound
      if ((top[p*NUM_CLASSES+:NUM_CLASSES] != '0) && (candidate == '0) && (owed == '0)) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          refill[p*NUM_CLASSES+c] = (i_sch_cfg[p*NUM_CLASSES+c].group == top_group)
              && active[p*NUM_CLASSES+c]
              && (deficit_r[p*NUM_CLASSES+c] <= deficit_t'(i_sch_cfg[p*NUM_CLASSES+c].quantum));
        end
      end

      // the request still waiting for the arbiter may take the last credit
      req_nxt[p] = (candidate != '0) && (credit_r[p] > CREDIT_W'(req_r[p]));
      req_class_nxt[p] = '0;
      for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
        if (candidate[c]) req_class_nxt[p] = CLASS_SH'(c);
      end
      for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
        if (candidate[c] && (CLASS_SH'(c) >= class_ptr_r[p])) req_class_nxt[p] = CLASS_SH'(c);
      end
    end
  end

  // second stage: drop a request whose queue was just selected or whose class was just paused,
  // then grant two ports with rotating priority
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      offer[p] = req_r[p] && !repeat_r[p] && (flush_r[p] || !pause_r[p][req_class_r[p]]);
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
      deq_nxt[k].valid = grant[k];
      deq_nxt[k].qid   = QUEUE_W'({grant_port[k], req_class_r[grant_port[k]]});
    end
  end

  // credits, class pointers and deficits
  always_comb begin
    logic     [BYTES_W-1:0] charge;
    deficit_t               charged;
    for (int p = 0; p < NUM_PORTS; p++) begin
      credit_nxt[p] = credit_r[p] - CREDIT_W'(granted[p]) + CREDIT_W'(i_desc_taken[p]);
      class_ptr_nxt[p] = granted[p] ? req_class_r[p] + CLASS_SH'(1) : class_ptr_r[p];
      repeat_nxt[p] = granted[p] && (req_class_nxt[p] == req_class_r[p]);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        recent_nxt[p*NUM_CLASSES+c] = (recent_r[p*NUM_CLASSES+c] != '0)
            ? recent_r[p*NUM_CLASSES+c] - RECENT_W'(1) : '0;
        if (granted[p] && (req_class_r[p] == CLASS_SH'(c))) begin
          recent_nxt[p*NUM_CLASSES+c] = RECENT_W'(RECENT);
        end
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      charge = '0;
      for (int k = 0; k < 2; k++) begin
        if (i_deq_desc[k].valid && (i_deq_desc[k].qid[Q_W-1:0] == Q_W'(q))) begin
          charge = i_deq_desc[k].desc.bytes;
        end
      end

      // the refill decision arrives late, so both sums are formed ahead of it; an empty queue
      // gives up a positive deficit but keeps a debt
      charged = deficit_r[q] - deficit_t'(charge);
      if (!active[q] && (deficit_r[q] > 0)) deficit_nxt[q] = '0;
      else if (refill[q]) deficit_nxt[q] = charged + deficit_t'(i_sch_cfg[q].quantum);
      else deficit_nxt[q] = charged;
    end
  end

  always_ff @(posedge i_clk) begin
    req_class_r <= req_class_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pause_r     <= '0;
      flush_r     <= '0;
      credit_r    <= {NUM_PORTS{CREDIT_W'(SEL_DEPTH)}};
      deficit_r   <= '0;
      recent_r    <= '0;
      req_r       <= '0;
      repeat_r    <= '0;
      class_ptr_r <= '0;
      deq_r       <= '0;
    end else begin
      pause_r     <= i_pause;
      flush_r     <= i_flush;
      credit_r    <= credit_nxt;
      deficit_r   <= deficit_nxt;
      recent_r    <= recent_nxt;
      req_r       <= req_nxt;
      repeat_r    <= repeat_nxt;
      class_ptr_r <= class_ptr_nxt;
      deq_r       <= deq_nxt;
    end
  end

  assign o_deq = deq_r;

  a_two_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(deq_r[0].valid && deq_r[1].valid)
      || (deq_r[0].qid[Q_W-1:CLASS_SH] != deq_r[1].qid[Q_W-1:CLASS_SH]));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(credit_r[p]) <= SEL_DEPTH);

    a_credit_spent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !granted[p] || (credit_r[p] != '0));

    a_credit_returned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_desc_taken[p] || (32'(credit_r[p]) < SEL_DEPTH) || granted[p]);
  end

  for (genvar k = 0; k < 2; k++) begin : g_select_check
    a_selected_eligible :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !deq_nxt[k].valid || eligible[deq_nxt[k].qid[Q_W-1:0]]);
  end
endmodule
