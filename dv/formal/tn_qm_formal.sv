module tn_qm_formal
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 1,
    parameter  int unsigned NUM_CELLS   = 16,
    parameter  int unsigned NUM_CLASSES = 4,
    parameter  int unsigned CHECK       = 0,
    parameter  int unsigned ASSUMED     = '1,
    parameter  int unsigned PART        = 0,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    output logic                     o_init_done,
    input  tn_enq_t [           3:0] i_enq,
    output logic                     o_enq_ready,
    output logic    [NUM_QUEUES-1:0] o_q_ready,
    output logic    [NUM_QUEUES-1:0] o_q_backlog,
    input  tn_deq_t [           1:0] i_deq,
    output tn_enq_t [           1:0] o_deq_desc,
    output logic    [ NUM_PORTS-1:0] o_port_empty,
    output logic                     o_error
);
  localparam int unsigned Q_W = $clog2(NUM_QUEUES);
  localparam int unsigned SLOT_W = $clog2(NUM_CELLS);
  localparam int unsigned LEN_W = SLOT_W;
  localparam int unsigned STRIPES = 4;
  localparam int unsigned LINES = NUM_CELLS / STRIPES;
  localparam int unsigned LINE_W = $clog2(LINES);
  localparam int unsigned POOL_ROWS = NUM_CELLS / NUM_BANKS;
  localparam int unsigned ROW_W = $clog2(POOL_ROWS);
  localparam int unsigned DESC_W = $bits(tn_desc_t);
  localparam int unsigned ENTRY_W = DESC_W + SLOT_W;
  localparam int unsigned IN_DEPTH = 32;
  localparam int unsigned IN_ITEM_W = Q_W + DESC_W;
  localparam int unsigned WRITE_DEPTH = 16;
  localparam int unsigned WRITE_ITEM_W = ROW_W + ENTRY_W;
  localparam int unsigned SEQ_W = 6;
  localparam int unsigned SUM_W = SLOT_W + 4;
  localparam int unsigned READ_LANES = 2;

  // slot owners and pool write states of the shadow model
  localparam logic [1:0] OWN_FREE = 2'd0;
  localparam logic [1:0] OWN_TAKEN = 2'd1;
  localparam logic [1:0] OWN_QUEUED = 2'd2;
  localparam logic [1:0] WRITE_NONE = 2'd0;
  localparam logic [1:0] WRITE_STAGED = 2'd1;
  localparam logic [1:0] WRITE_PENDING = 2'd2;
  localparam logic [1:0] WRITE_DONE = 2'd3;

  tn_qm #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CELLS  (NUM_CELLS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_qm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_init_done (o_init_done),
      .i_enq       (i_enq),
      .o_enq_ready (o_enq_ready),
      .o_q_ready   (o_q_ready),
      .o_q_backlog (o_q_backlog),
      .i_deq       (i_deq),
      .o_deq_desc  (o_deq_desc),
      .o_port_empty(o_port_empty),
      .o_error     (o_error)
  );

  // slots held, counted from the design's own structures
  logic [SUM_W-1:0] held_total;

  always_comb begin
    held_total = '0;
    for (int s = 0; s < STRIPES; s++) begin
      held_total = held_total + SUM_W'(u_qm.u_free.stored_r[s]) + SUM_W'(u_qm.u_free.cache_cnt_r[s])
          + SUM_W'(u_qm.u_free.fetch_r[s]) + SUM_W'(u_qm.u_free.put_r[s]);
    end
    for (int k = 0; k < 4; k++) held_total = held_total + SUM_W'(u_qm.append_valid_r[k]);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      held_total = held_total + SUM_W'(u_qm.len_r[q]) + SUM_W'(1);
    end
  end

  // free slots, slots between allocation and append, and queued slots make up the pool
  a_slots_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(held_total) == NUM_CELLS);

`ifdef FORMAL
  logic started;
  logic [4:0] skid;
  tn_deq_t [1:0] last_deq;

  tn_qm_env #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_env (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_enq      (i_enq),
      .i_deq      (i_deq),
      .i_init_done(o_init_done),
      .i_enq_ready(o_enq_ready),
      .i_q_ready  (o_q_ready),
      .o_started  (started),
      .o_skid     (skid),
      .o_last_deq (last_deq)
  );

  // Every invariant belongs to one group and one part of it. A proof with CHECK set to a group
  // asserts that group and assumes the groups set in ASSUMED one cycle back, so each step of
  // the induction is split into smaller queries whose conjunction is the whole step. With PART
  // set, only that part of the group is asserted and the whole group is assumed one cycle back.
  // CHECK beyond the groups asserts none of them.
  `define TN_QM_HOLDS(ok, group, part, holds) \
  begin \
    if ((CHECK == 0 || CHECK == (group)) && (PART == 0 || PART == (part))) assert (holds); \
    if (!(holds)) ok = 1'b0; \
  end

  localparam int unsigned GROUPS = 6;

  logic check;

  assign check = started && i_rst_n;

  logic ok_free;
  logic ok_shadow;
  logic ok_writes;
  logic ok_heads;
  logic ok_counts;
  logic ok_room;
  logic [NUM_BANKS:0] order_ok;
  logic [GROUPS:1] groups_ok;
  logic [GROUPS:1] groups_ok_r;
  logic check_r;

  assign groups_ok = {
    ok_room && (&order_ok[NUM_BANKS-1:0]),
    ok_counts && order_ok[NUM_BANKS],
    ok_heads,
    ok_writes,
    ok_shadow,
    ok_free
  };

  always_ff @(posedge i_clk) begin
    check_r     <= check;
    groups_ok_r <= groups_ok;
  end

  always_comb begin
    if (check_r) begin
      for (int g = 1; g <= GROUPS; g++) begin
        if (CHECK != 0 && (CHECK != g || PART != 0) && ASSUMED[g]) assume (groups_ok_r[g]);
      end
    end
  end

  // shadow model of every slot
  logic [NUM_CELLS-1:0][            1:0]                                      owner_r;
  logic [NUM_CELLS-1:0][            1:0]                                      owner_nxt;
  logic [NUM_CELLS-1:0][        Q_W-1:0]                                      queue_r;
  logic [NUM_CELLS-1:0][        Q_W-1:0]                                      queue_nxt;
  logic [NUM_CELLS-1:0][      LEN_W-1:0]                                      place_r;
  logic [NUM_CELLS-1:0][      LEN_W-1:0]                                      place_nxt;
  logic [NUM_CELLS-1:0][     SLOT_W-1:0]                                      link_r;
  logic [NUM_CELLS-1:0][     SLOT_W-1:0]                                      link_nxt;
  logic [NUM_CELLS-1:0][            1:0]                                      write_r;
  logic [NUM_CELLS-1:0][            1:0]                                      write_nxt;
  logic [NUM_CELLS-1:0][      SEQ_W-1:0]                                      seq_r;
  logic [NUM_CELLS-1:0][      SEQ_W-1:0]                                      seq_nxt;
  logic [NUM_QUEUES-1:0][  NUM_CELLS-1:0][       SLOT_W-1:0]                  member_r;
  logic [NUM_QUEUES-1:0][  NUM_CELLS-1:0][       SLOT_W-1:0]                  member_nxt;

  // views of the memories and queues inside the unit
  logic [  STRIPES-1:0][      LINES-1:0][       SLOT_W-1:0]                   stripe_mem;
  logic [NUM_BANKS-1:0][  POOL_ROWS-1:0][       SLOT_W-1:0]                   pool_next;
  logic [NUM_BANKS-1:0][WRITE_DEPTH-1:0][ WRITE_ITEM_W-1:0]                   pending;
  logic [ IN_DEPTH-1:0][  IN_ITEM_W-1:0]                                      waiting;
  logic [NUM_BANKS-1:0][      SEQ_W-1:0]                                      push_seq;
  logic [NUM_BANKS-1:0][            3:0][WRITE_DEPTH/4-1:0][WRITE_ITEM_W-1:0] bank_ring;
  logic [NUM_BANKS-1:0][            3:0][              1:0]                   bank_ring_rd;
  logic [NUM_BANKS-1:0][            1:0]                                      bank_rd_lane;
  logic [NUM_BANKS-1:0][     SLOT_W-1:0]                                      bank_read;
  for (genvar s = 0; s < STRIPES; s++) begin : g_stripe_view
    for (genvar r = 0; r < LINES; r++) begin : g_line
      assign stripe_mem[s][r] = u_qm.u_free.g_stripe[s].u_ram.mem[r];
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_view
    for (genvar r = 0; r < POOL_ROWS; r++) begin : g_row
      assign pool_next[b][r] = u_qm.g_bank[b].u_bank.u_ram.mem[r][SLOT_W-1:0];
    end

    assign push_seq[b] = u_qm.g_bank[b].u_bank.push_seq_r;
    assign bank_ring[b] = u_qm.g_bank[b].u_bank.u_queue.ring_r;
    assign bank_ring_rd[b] = u_qm.g_bank[b].u_bank.u_queue.ring_rd_r;
    assign bank_rd_lane[b] = u_qm.g_bank[b].u_bank.u_queue.rd_lane_r;
    assign bank_read[b] = u_qm.g_bank[b].u_bank.u_ram.g_flops.mem_rdata[SLOT_W-1:0];

    tn_qm_fifo_order #(
        .WIDTH(WRITE_ITEM_W),
        .DEPTH(WRITE_DEPTH),
        .LANES(4)
    ) u_order (
        .i_check  (check && (CHECK == 0 || CHECK == 6)),
        .o_ok     (order_ok[b]),
        .i_count  (u_qm.g_bank[b].u_bank.u_queue.count_r),
        .i_wr_lane(u_qm.g_bank[b].u_bank.u_queue.wr_lane_r),
        .i_rd_lane(u_qm.g_bank[b].u_bank.u_queue.rd_lane_r),
        .i_ring_wr(u_qm.g_bank[b].u_bank.u_queue.ring_wr_r),
        .i_ring_rd(u_qm.g_bank[b].u_bank.u_queue.ring_rd_r),
        .i_ring   (u_qm.g_bank[b].u_bank.u_queue.ring_r),
        .o_entry  (pending[b])
    );
  end

  tn_qm_fifo_order #(
      .WIDTH(IN_ITEM_W),
      .DEPTH(IN_DEPTH),
      .LANES(4)
  ) u_in_order (
      .i_check  (check && (CHECK == 0 || CHECK == 5)),
      .o_ok     (order_ok[NUM_BANKS]),
      .i_count  (u_qm.u_in.count_r),
      .i_wr_lane(u_qm.u_in.wr_lane_r),
      .i_rd_lane(u_qm.u_in.rd_lane_r),
      .i_ring_wr(u_qm.u_in.ring_wr_r),
      .i_ring_rd(u_qm.u_in.ring_rd_r),
      .i_ring   (u_qm.u_in.ring_r),
      .o_entry  (waiting)
  );

  // shadow model update
  always_comb begin
    logic [NUM_QUEUES-1:0] deq_queue;
    logic [Q_W-1:0] q;
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] prev;
    logic [LEN_W-1:0] rank;
    logic [LEN_W-1:0] place;
    logic [BANK_W-1:0] bank;
    logic [SEQ_W-1:0] order;

    owner_nxt  = owner_r;
    queue_nxt  = queue_r;
    place_nxt  = place_r;
    link_nxt   = link_r;
    write_nxt  = write_r;
    seq_nxt    = seq_r;
    member_nxt = member_r;

    deq_queue = '0;
    for (int k = 0; k < 2; k++) begin
      if (i_deq[k].valid) deq_queue[i_deq[k].qid[Q_W-1:0]] = 1'b1;
    end

    // dequeues free the head and move the rest up
    for (int s = 0; s < NUM_CELLS; s++) begin
      if (owner_r[s] == OWN_QUEUED && deq_queue[queue_r[s]]) begin
        if (place_r[s] == '0) owner_nxt[s] = OWN_FREE;
        else place_nxt[s] = place_r[s] - LEN_W'(1);
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (deq_queue[q]) begin
        for (int p = 0; p < NUM_CELLS - 1; p++) member_nxt[q][p] = member_r[q][p+1];
      end
    end

    // pool writes leave their bank queue in order
    for (int s = 0; s < NUM_CELLS; s++) begin
      bank = BANK_W'(s);
      if (write_r[s] == WRITE_PENDING && u_qm.bank_count[bank] != '0
          && seq_r[s] == u_qm.bank_write_seq[bank] + SEQ_W'(1))
        write_nxt[s] = WRITE_DONE;
    end

    // pool writes enter their bank queue
    for (int k = 0; k < 4; k++) begin
      if (u_qm.write_valid_r[k]) begin
        slot  = u_qm.write_addr_r[k];
        bank  = slot[BANK_W-1:0];
        order = '0;
        for (int j = 0; j <= k; j++) begin
          if (u_qm.write_valid_r[j] && u_qm.write_addr_r[j][BANK_W-1:0] == bank)
            order = order + SEQ_W'(1);
        end
        write_nxt[slot] = WRITE_PENDING;
        seq_nxt[slot]   = push_seq[bank] + order;
      end
    end

    // appends link the new slot behind the tail or the lane before
    for (int k = 0; k < 4; k++) begin
      if (u_qm.append_valid_r[k]) begin
        q    = u_qm.append_qid_r[k];
        prev = u_qm.tail_r[q];
        rank = LEN_W'(1);
        for (int j = 0; j < k; j++) begin
          if (u_qm.append_valid_r[j] && u_qm.append_qid_r[j] == q) begin
            prev = u_qm.append_slot_r[j];
            rank = rank + LEN_W'(1);
          end
        end
        slot = u_qm.append_slot_r[k];
        owner_nxt[slot] = OWN_QUEUED;
        queue_nxt[slot] = q;
        place = u_qm.len_r[q] + rank - LEN_W'(deq_queue[q]);
        place_nxt[slot] = place;
        member_nxt[q][place] = slot;
        write_nxt[slot] = WRITE_NONE;
        link_nxt[prev] = slot;
        write_nxt[prev] = WRITE_STAGED;
      end
    end

    // allocations
    for (int k = 0; k < 4; k++) begin
      if (3'(k) < u_qm.take) begin
        slot = u_qm.slot[k];
        owner_nxt[slot] = OWN_TAKEN;
        write_nxt[slot] = WRITE_NONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_CELLS; s++) begin
        owner_r[s] <= (s < NUM_QUEUES) ? OWN_QUEUED : OWN_FREE;
        queue_r[s] <= Q_W'(s);
        place_r[s] <= '0;
        write_r[s] <= WRITE_NONE;
      end
      for (int q = 0; q < NUM_QUEUES; q++) member_r[q] <= {NUM_CELLS{SLOT_W'(q)}};
    end else begin
      owner_r  <= owner_nxt;
      queue_r  <= queue_nxt;
      place_r  <= place_nxt;
      write_r  <= write_nxt;
      member_r <= member_nxt;
    end
    link_r <= link_nxt;
    seq_r  <= seq_nxt;
  end

  // copies of every slot held by the free list
  logic [NUM_CELLS-1:0][5:0] free_hits;

  tn_qm_free_copies #(
      .NUM_CELLS(NUM_CELLS),
      .CHECKED  (CHECK == 0 || CHECK == 1)
  ) u_free_copies (
      .i_check      (check),
      .i_mem        (stripe_mem),
      .i_wr_ptr     (u_qm.u_free.wr_ptr_r),
      .i_rd_ptr     (u_qm.u_free.rd_ptr_r),
      .i_stored     (u_qm.u_free.stored_r),
      .i_fresh      (u_qm.u_free.fresh_r),
      .i_fetch      (u_qm.u_free.fetch_r),
      .i_fetch_fresh(u_qm.u_free.fetch_fresh_r),
      .i_fetch_row  (u_qm.u_free.fetch_row_r),
      .i_ram_rdata  (u_qm.u_free.ram_rdata),
      .i_cache      (u_qm.u_free.cache_r),
      .i_cache_wr   (u_qm.u_free.cache_wr_r),
      .i_cache_rd   (u_qm.u_free.cache_rd_r),
      .i_cache_cnt  (u_qm.u_free.cache_cnt_r),
      .i_put        (u_qm.u_free.put_r),
      .i_put_slot   (u_qm.u_free.put_slot_r),
      .i_take_ptr   (u_qm.u_free.take_ptr_r),
      .i_free_ptr   (u_qm.u_free.free_ptr_r),
      .o_copies     (free_hits),
      .o_ok         (ok_free)
  );

  // every slot is in exactly the place its owner says
  always_comb begin
    logic [2:0] lanes;
    logic [SLOT_W-1:0] next;
    logic [SLOT_W-1:0] held;
    logic [LINE_W-1:0] line;
    logic [1:0] at;
    logic listed;
    ok_shadow = 1'b1;
    if (check) begin
      `TN_QM_HOLDS(ok_shadow, 2, 1, 32'(held_total) == NUM_CELLS)

      // Each entry of the free list is also stated free on its own, so the other parts need not
      // derive it from the copy counts.
      for (int s = 0; s < STRIPES; s++) begin
        for (int r = 0; r < LINES; r++) begin
          line = LINE_W'(r);
          if (u_qm.u_free.fresh_r[s]) begin
            if (line >= u_qm.u_free.rd_ptr_r[s])
              `TN_QM_HOLDS(ok_shadow, 2, 1, owner_r[r*STRIPES+s] == OWN_FREE)
            listed = line < u_qm.u_free.wr_ptr_r[s];
          end else begin
            line   = line - u_qm.u_free.rd_ptr_r[s];
            listed = (LINE_W + 1)'(line) < u_qm.u_free.stored_r[s];
          end
          if (listed) `TN_QM_HOLDS(ok_shadow, 2, 1, owner_r[stripe_mem[s][r]] == OWN_FREE)
        end
        if (u_qm.u_free.fetch_r[s]) begin
          held = u_qm.u_free.fetch_fresh_r[s] ? {u_qm.u_free.fetch_row_r[s], 2'(s)}
              : u_qm.u_free.ram_rdata[s];
          `TN_QM_HOLDS(ok_shadow, 2, 1, owner_r[held] == OWN_FREE)
        end
        for (int i = 0; i < 4; i++) begin
          at = u_qm.u_free.cache_rd_r[s] + 2'(i);
          if (3'(i) < u_qm.u_free.cache_cnt_r[s])
            `TN_QM_HOLDS(ok_shadow, 2, 1, owner_r[u_qm.u_free.cache_r[s][at]] == OWN_FREE)
        end
        if (u_qm.u_free.put_r[s])
          `TN_QM_HOLDS(ok_shadow, 2, 1, owner_r[u_qm.u_free.put_slot_r[s]] == OWN_FREE)
      end

      for (int c = 0; c < NUM_CELLS; c++) begin
        `TN_QM_HOLDS(ok_shadow, 2, 1, free_hits[c] == 6'(owner_r[c] == OWN_FREE))
        `TN_QM_HOLDS(ok_shadow, 2, 1, owner_r[c] != 2'd3)
        lanes = '0;
        for (int k = 0; k < 4; k++) begin
          lanes = lanes + 3'(u_qm.append_valid_r[k] && u_qm.append_slot_r[k] == SLOT_W'(c));
        end
        `TN_QM_HOLDS(ok_shadow, 2, 1, lanes == 3'(owner_r[c] == OWN_TAKEN))
        for (int q = 0; q < NUM_QUEUES; q++) begin
          `TN_QM_HOLDS(ok_shadow, 2, 2,
                       (u_qm.tail_r[q] == SLOT_W'(c)) == (owner_r[c] == OWN_QUEUED
              && queue_r[c] == Q_W'(q) && place_r[c] == u_qm.len_r[q]))
          `TN_QM_HOLDS(ok_shadow, 2, 2,
                       (u_qm.head_r[q] == SLOT_W'(c)) == (owner_r[c] == OWN_QUEUED
              && queue_r[c] == Q_W'(q) && place_r[c] == '0))
        end
        if (owner_r[c] == OWN_QUEUED) begin
          `TN_QM_HOLDS(ok_shadow, 2, 3, place_r[c] <= u_qm.len_r[queue_r[c]])
          if (place_r[c] != u_qm.len_r[queue_r[c]]) begin
            next = link_r[c];
            `TN_QM_HOLDS(ok_shadow, 2, 5, owner_r[next] == OWN_QUEUED)
            `TN_QM_HOLDS(ok_shadow, 2, 5, queue_r[next] == queue_r[c])
            `TN_QM_HOLDS(ok_shadow, 2, 5, place_r[next] == place_r[c] + LEN_W'(1))
          end
        end
        for (int d = c + 1; d < NUM_CELLS; d++) begin
          `TN_QM_HOLDS(ok_shadow, 2, 3,
                       !(owner_r[c] == OWN_QUEUED && owner_r[d] == OWN_QUEUED
              && queue_r[c] == queue_r[d] && place_r[c] == place_r[d]))
        end
      end

      // The slot at every place from the head to the tail is named in member_r, and as no two
      // members share a place, each queue holds its length plus one slots. The slots of a queue
      // are not counted, because a count has to be added up again after every dequeue and
      // append, and that step stayed undecided.
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int p = 0; p < NUM_CELLS; p++) begin
          held = member_r[q][p];
          if (LEN_W'(p) <= u_qm.len_r[q]) begin
            `TN_QM_HOLDS(ok_shadow, 2, 4, owner_r[held] == OWN_QUEUED && queue_r[held] == Q_W'(q)
                && place_r[held] == LEN_W'(p))
          end
        end
      end
    end
  end

  // pool writes agree with the links
  // Bank write queue entries are addressed where they sit in the rings, with their age
  // worked out from the ring pointers, which keeps data multiplexers out of the proof.
  always_comb begin
    logic [2:0] copies;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row;
    logic [SEQ_W-1:0] age;
    logic [SEQ_W-1:0] own_age;
    logic [SLOT_W-1:0] slot;
    logic [WRITE_ITEM_W-1:0] item;
    logic [1:0] lane;
    logic [1:0] depth;
    ok_writes = 1'b1;
    if (check) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        bank = BANK_W'(c);
        row = ROW_W'(c >> BANK_W);
        copies = '0;
        for (int k = 0; k < 4; k++) begin
          if (u_qm.write_valid_r[k] && u_qm.write_addr_r[k] == SLOT_W'(c)) begin
            copies = copies + 3'd1;
            `TN_QM_HOLDS(ok_writes, 3, 1, u_qm.write_entry_r[k][SLOT_W-1:0] == link_r[c])
          end
        end
        `TN_QM_HOLDS(ok_writes, 3, 1, copies == 3'(write_r[c] == WRITE_STAGED))
        if (owner_r[c] == OWN_QUEUED) begin
          `TN_QM_HOLDS(ok_writes, 3, 1,
                       (write_r[c] == WRITE_NONE) == (place_r[c] == u_qm.len_r[queue_r[c]]))
        end
        if (write_r[c] == WRITE_PENDING) begin
          own_age = seq_r[c] - u_qm.bank_write_seq[bank] - SEQ_W'(1);
          `TN_QM_HOLDS(ok_writes, 3, 2, 32'(own_age) < 32'(u_qm.bank_count[bank]))
        end
        if (write_r[c] == WRITE_DONE && owner_r[c] == OWN_QUEUED
            && place_r[c] != u_qm.len_r[queue_r[c]])
          `TN_QM_HOLDS(ok_writes, 3, 3, pool_next[bank][row] == link_r[c])
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        `TN_QM_HOLDS(ok_writes, 3, 2,
                     SEQ_W'(push_seq[b] - u_qm.bank_write_seq[b]) == SEQ_W'(u_qm.bank_count[b]))
        for (int r = 0; r < 4; r++) begin
          for (int j = 0; j < WRITE_DEPTH / 4; j++) begin
            lane  = 2'(r) - bank_rd_lane[b];
            depth = 2'(j) - bank_ring_rd[b][r];
            age   = SEQ_W'({depth, lane});
            item  = bank_ring[b][r][j];
            slot  = {item[WRITE_ITEM_W-1-:ROW_W], BANK_W'(b)};
            if (32'(age) < 32'(u_qm.bank_count[b])) begin
              // no later write of a slot waits behind its own
              `TN_QM_HOLDS(ok_writes, 3, 4, write_r[slot] != WRITE_DONE)
              if (write_r[slot] == WRITE_PENDING) begin
                own_age = seq_r[slot] - u_qm.bank_write_seq[b] - SEQ_W'(1);
                `TN_QM_HOLDS(ok_writes, 3, 4, age <= own_age)
                if (age == own_age) `TN_QM_HOLDS(ok_writes, 3, 4, item[SLOT_W-1:0] == link_r[slot])
              end
            end
          end
        end
        for (int c = 0; c < NUM_CELLS; c++) begin
          if (BANK_W'(c) == BANK_W'(b) && write_r[c] == WRITE_PENDING) begin
            own_age = seq_r[c] - u_qm.bank_write_seq[b] - SEQ_W'(1);
            for (int r = 0; r < 4; r++) begin
              for (int j = 0; j < WRITE_DEPTH / 4; j++) begin
                lane  = 2'(r) - bank_rd_lane[b];
                depth = 2'(j) - bank_ring_rd[b][r];
                age   = SEQ_W'({depth, lane});
                item  = bank_ring[b][r][j];
                if (age == own_age)
                  `TN_QM_HOLDS(ok_writes, 3, 5, item[WRITE_ITEM_W-1-:ROW_W] == ROW_W'(c >> BANK_W))
              end
            end
          end
        end
      end
    end
  end

  // head caches and refetches
  always_comb begin
    logic [4:0] states;
    logic [SLOT_W-1:0] head;
    logic [BANK_W-1:0] bank;
    logic [SEQ_W-1:0] wait_gap;
    logic [SEQ_W-1:0] write_gap;
    ok_heads = 1'b1;
    if (check) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        head   = u_qm.head_r[q];
        bank   = head[BANK_W-1:0];
        states = 5'(u_qm.cached_r[q]) + 5'(u_qm.fetch_r[q]);
        for (int b = 0; b < NUM_BANKS; b++) begin
          states = states + 5'(u_qm.pick_valid_r[b] && u_qm.pick_queue_r[b] == Q_W'(q));
        end
        for (int l = 0; l < READ_LANES; l++) begin
          states = states + 5'(u_qm.read_valid_r[l] && u_qm.read_queue_r[l] == Q_W'(q));
          states = states + 5'(u_qm.ram_valid_r[l] && u_qm.ram_queue_r[l] == Q_W'(q));
          states = states + 5'(u_qm.return_valid_r[l] && u_qm.return_queue_r[l] == Q_W'(q));
        end
        `TN_QM_HOLDS(ok_heads, 4, 1, states == 5'(u_qm.len_r[q] != '0))
        if (u_qm.cached_r[q]) `TN_QM_HOLDS(ok_heads, 4, 1, u_qm.cache_next_r[q] == link_r[head])
        if (u_qm.fetch_r[q] && u_qm.written_r[q])
          `TN_QM_HOLDS(ok_heads, 4, 1, write_r[head] == WRITE_DONE)
        if (u_qm.fetch_r[q] && !u_qm.written_r[q]) begin
          wait_gap  = SEQ_W'(u_qm.wait_count_r[q]);
          write_gap = seq_r[head] - u_qm.bank_write_seq[bank];
          `TN_QM_HOLDS(ok_heads, 4, 1, 32'(wait_gap) <= 32'(u_qm.bank_count[bank]))
          `TN_QM_HOLDS(ok_heads, 4, 1,
              write_r[head] == WRITE_DONE || (write_r[head] == WRITE_PENDING && write_gap <= wait_gap))
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (u_qm.pick_valid_r[b]) begin
          head = u_qm.head_r[u_qm.pick_queue_r[b]];
          `TN_QM_HOLDS(ok_heads, 4, 1, head[BANK_W-1:0] == BANK_W'(b))
          `TN_QM_HOLDS(ok_heads, 4, 1, write_r[head] == WRITE_DONE)
        end
      end
      for (int l = 0; l < READ_LANES; l++) begin
        if (u_qm.read_valid_r[l]) begin
          head = u_qm.head_r[u_qm.read_queue_r[l]];
          `TN_QM_HOLDS(ok_heads, 4, 1, head[BANK_W-1:0] == u_qm.read_bank_r[l])
          `TN_QM_HOLDS(ok_heads, 4, 1, write_r[head] == WRITE_DONE)
          `TN_QM_HOLDS(ok_heads, 4, 1, bank_read[u_qm.read_bank_r[l]] == link_r[head])
        end
        if (u_qm.ram_valid_r[l]) begin
          head = u_qm.head_r[u_qm.ram_queue_r[l]];
          `TN_QM_HOLDS(ok_heads, 4, 1, head[BANK_W-1:0] == u_qm.ram_bank_r[l])
          `TN_QM_HOLDS(ok_heads, 4, 1, u_qm.bank_rdata[u_qm.ram_bank_r[l]][SLOT_W-1:0] == link_r[head])
        end
        if (u_qm.return_valid_r[l]) begin
          head = u_qm.head_r[u_qm.return_queue_r[l]];
          `TN_QM_HOLDS(ok_heads, 4, 1, u_qm.return_entry_r[l][SLOT_W-1:0] == link_r[head])
        end
      end
    end
  end

  // input queue entries per queue and ring lane
  // The entries are counted per lane, so a step of the proof adds or removes at most one entry
  // of each count. One count over the whole input queue stayed undecided.
  logic [NUM_QUEUES-1:0][3:0][3:0] lane_held_r;
  logic [NUM_QUEUES-1:0][3:0][3:0] lane_held_nxt;

  always_comb begin
    lane_held_nxt = lane_held_r;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int r = 0; r < 4; r++) begin
        if (u_qm.u_in.ring_push[r] && u_qm.u_in.ring_data[r][IN_ITEM_W-1-:Q_W] == Q_W'(q))
          lane_held_nxt[q][r] = lane_held_nxt[q][r] + 4'd1;
        if (u_qm.u_in.ring_pop[r] && u_qm.u_in.ring_head[r][IN_ITEM_W-1-:Q_W] == Q_W'(q))
          lane_held_nxt[q][r] = lane_held_nxt[q][r] - 4'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lane_held_r <= '0;
    else lane_held_r <= lane_held_nxt;
  end

  // input queue, occupancy and the skid rule
  always_comb begin
    logic [3:0] in_lane;
    logic [5:0] held;
    logic [1:0] lane;
    logic [6:0] fill;
    logic [2:0] depth;
    logic [SUM_W-1:0] queued;
    ok_counts = 1'b1;
    if (check) begin
      `TN_QM_HOLDS(ok_counts, 5, 1, u_qm.u_free.init_done_r || u_qm.in_count == '0)
      `TN_QM_HOLDS(ok_counts, 5, 1, !u_qm.enq_ready_r || u_qm.in_count <= 12)
      `TN_QM_HOLDS(ok_counts, 5, 1, 32'(u_qm.in_count) <= 16 + 32'(skid))
      `TN_QM_HOLDS(ok_counts, 5, 1, 32'(skid) <= PKT_SKID)
      queued = '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        held = '0;
        for (int r = 0; r < 4; r++) begin
          lane = 2'(r) - u_qm.u_in.rd_lane_r;
          fill = (7'(u_qm.in_count) + 7'd3 - 7'(lane)) >> 2;
          if (7'(lane) >= 7'(u_qm.in_count)) fill = '0;
          in_lane = '0;
          for (int j = 0; j < IN_DEPTH / 4; j++) begin
            depth = 3'(j) - u_qm.u_in.ring_rd_r[r];
            if (7'(depth) < fill && u_qm.u_in.ring_r[r][j][IN_ITEM_W-1-:Q_W] == Q_W'(q))
              in_lane = in_lane + 4'd1;
          end
          `TN_QM_HOLDS(ok_counts, 5, 1, lane_held_r[q][r] == in_lane)
          held = held + 6'(lane_held_r[q][r]);
        end
        for (int k = 0; k < 4; k++) begin
          if (u_qm.append_valid_r[k] && u_qm.append_qid_r[k] == Q_W'(q)) held = held + 6'd1;
        end
        `TN_QM_HOLDS(ok_counts, 5, 1, u_qm.held_r[q] == held)
        `TN_QM_HOLDS(ok_counts, 5, 1,
                     u_qm.backlog_r[q] == (u_qm.held_r[q] != '0 || u_qm.len_r[q] != '0))
        queued = queued + SUM_W'(u_qm.len_r[q]);
      end
      `TN_QM_HOLDS(ok_counts, 5, 1, SUM_W'(u_qm.desc_count_r) == queued)
      for (int k = 0; k < 2; k++) begin
        `TN_QM_HOLDS(ok_counts, 5, 1, u_qm.deq_desc_r[k].valid == last_deq[k].valid)
        if (last_deq[k].valid) `TN_QM_HOLDS(ok_counts, 5, 1, u_qm.deq_desc_r[k].qid == last_deq[k].qid)
      end
    end
  end

  // bank write queues keep room for the rows past the take stage
  always_comb begin
    logic [5:0] rows;
    ok_room = 1'b1;
    if (check) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        rows = 6'(u_qm.bank_count[b]) + (u_qm.bank_room_r ? 6'd4 : 6'd0);
        for (int k = 0; k < 4; k++) begin
          rows = rows + 6'(u_qm.append_valid_r[k])
              + 6'(u_qm.write_valid_r[k] && u_qm.write_addr_r[k][BANK_W-1:0] == BANK_W'(b));
        end
        `TN_QM_HOLDS(ok_room, 6, 1, rows <= 6'(WRITE_DEPTH))
        if (u_qm.bank_room_r) `TN_QM_HOLDS(ok_room, 6, 1, u_qm.bank_count[b] <= 4)
      end
      `TN_QM_HOLDS(ok_room, 6, 1, !o_error)
    end
  end
  `undef TN_QM_HOLDS
`endif

endmodule
