module tn_egr_port
  import tn_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 8
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic         [             1:0] i_desc_valid,
    input  tn_enq_t      [             1:0] i_desc,
    output logic                            o_desc_taken,
    input  logic                            i_flush,
    input  logic         [ NUM_CLASSES-1:0] i_wd_drop,
    output logic                            o_idle,
    output logic                            o_rd_req,
    output logic         [      CELL_W-1:0] o_rd_cell,
    input  logic                            i_rd_gnt,
    input  logic                            i_hold_start,
    input  logic                            i_hold_ahead,
    input  logic                            i_ret_valid,
    input  logic         [      CELL_W-1:0] i_ret_next,
    input  logic         [      CELL_W-1:0] i_ret_skip,
    input  logic         [ CELL_DATA_W-1:0] i_ret_data,
    output logic         [      PORT_W-1:0] o_ret_port,
    output logic         [     CLASS_W-1:0] o_ret_pg,
    output logic                            o_ret_shared,
    output logic                            o_ret_owned,
    output tn_drop_evt_t                    o_disc,
    output tn_rel_t                         o_rel,
    output tn_ref_upd_t                     o_upd,
    input  logic                            i_fin_ack,
    input  logic         [             1:0] i_credit_ret,
    output logic         [EGR_CREDIT_W-1:0] o_credit,
    output logic                            o_tx_tvalid,
    input  logic                            i_tx_tready,
    output logic         [      DATA_W-1:0] o_tx_tdata,
    output logic         [      KEEP_W-1:0] o_tx_tkeep,
    output logic                            o_tx_tlast,
    output logic                            o_tx_tuser
);

  localparam int unsigned CLASS_BITS = $clog2(NUM_CLASSES);
  // one sending, the unstarted ones and one discarded ahead
  localparam int unsigned NUM_CTX = SEL_DEPTH + 2;
  localparam int unsigned CTX_W = $clog2(NUM_CTX);
  localparam int unsigned NUM_SLOTS = 5;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  localparam int unsigned CTX_CELLS = 3;
  localparam int unsigned HELD_W = $clog2(CTX_CELLS + 1);
  localparam int unsigned BEAT_W = BYTES_W - $clog2(KEEP_W);
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS_PER_CELL);
  localparam int unsigned TAG_COUNT_W = 2;
  localparam int unsigned BUSY_W = 2;

  // read pace, rising by 2 a cycle and falling by PACE_COST a read, ahead below PACE_AHEAD
  localparam int unsigned PACE_COST = 19;
  localparam int unsigned PACE_W = 6;
  localparam int unsigned PACE_TOP = 2 ** PACE_W - 1;
  localparam int unsigned PACE_AHEAD = 56;

  typedef enum logic [1:0] {
    CTX_FREE    = 2'd0,
    CTX_LOADED  = 2'd1,
    CTX_SEND    = 2'd2,
    CTX_DISCARD = 2'd3
  } ctx_state_e;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [SLOT_W-1:0] slot;
  } tag_t;

  // one context per selected packet, in selection order
  ctx_state_e [NUM_CTX-1:0] ctx_state_r;
  ctx_state_e [NUM_CTX-1:0] ctx_state_nxt;
  tn_enq_t [NUM_CTX-1:0] ctx_enq_r;
  tn_enq_t [NUM_CTX-1:0] ctx_enq_nxt;
  logic [NUM_CTX-1:0][NCELL_W-1:0] ctx_rd_left_r;
  logic [NUM_CTX-1:0][NCELL_W-1:0] ctx_rd_left_nxt;
  logic [NUM_CTX-1:0][CELL_W-1:0] ctx_rd_addr_r;
  logic [NUM_CTX-1:0][CELL_W-1:0] ctx_rd_addr_nxt;
  logic [NUM_CTX-1:0] ctx_addr_ok_r;
  logic [NUM_CTX-1:0] ctx_addr_ok_nxt;
  logic [NUM_CTX-1:0][CELL_W-1:0] ctx_rd_after_r;
  logic [NUM_CTX-1:0][CELL_W-1:0] ctx_rd_after_nxt;
  logic [NUM_CTX-1:0] ctx_after_ok_r;
  logic [NUM_CTX-1:0] ctx_after_ok_nxt;
  logic [NUM_CTX-1:0][BUSY_W-1:0] ctx_busy_r;
  logic [NUM_CTX-1:0][BUSY_W-1:0] ctx_busy_nxt;
  logic [NUM_CTX-1:0][HELD_W-1:0] ctx_held_r;
  logic [NUM_CTX-1:0][HELD_W-1:0] ctx_held_nxt;
  logic [NUM_CTX-1:0][CTX_CELLS-1:0][SLOT_W-1:0] ctx_slot_r;
  logic [NUM_CTX-1:0][CTX_CELLS-1:0][SLOT_W-1:0] ctx_slot_nxt;
  logic [NUM_CTX-1:0][BEAT_W-1:0] ctx_last_beat_r;
  logic [NUM_CTX-1:0][BEAT_W-1:0] ctx_last_beat_nxt;

  // unstarted packets whose queue was drained while they waited
  logic [NUM_CTX-1:0] ctx_doom_r;
  logic [NUM_CTX-1:0] ctx_doom_nxt;

  // discarded ahead of the send pointer, which steps over them
  logic [NUM_CTX-1:0] ctx_gone_r;
  logic [NUM_CTX-1:0] ctx_gone_nxt;

  // finished copies waiting for the port's one record register
  logic [NUM_CTX-1:0] ctx_owe_r;
  logic [NUM_CTX-1:0] ctx_owe_nxt;
  logic [NUM_CTX-1:0] ctx_upd_r;
  logic [NUM_CTX-1:0] ctx_upd_nxt;
  tn_drop_e [NUM_CTX-1:0] ctx_reason_r;
  tn_drop_e [NUM_CTX-1:0] ctx_reason_nxt;

  // cell storage shared by the contexts
  logic [NUM_SLOTS-1:0] slot_busy_r;
  logic [NUM_SLOTS-1:0] slot_busy_nxt;
  logic [NUM_SLOTS-1:0][BEATS_PER_CELL-1:0][DATA_W-1:0] cell_r;

  logic [CTX_W-1:0] alloc_ptr_r;
  logic [CTX_W-1:0] alloc_ptr_nxt;
  logic [CTX_W-1:0] send_ptr_r;
  logic [CTX_W-1:0] send_ptr_nxt;
  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] beat_nxt;

  // reads in flight, oldest first
  tag_t [1:0] tag_r;
  tag_t [1:0] tag_nxt;
  logic [TAG_COUNT_W-1:0] tag_count_r;
  logic [TAG_COUNT_W-1:0] tag_count_nxt;

  logic rd_req_r;
  logic rd_req_nxt;
  logic [CELL_W-1:0] rd_cell_r;
  logic [CELL_W-1:0] rd_cell_nxt;

  // reads against the port's pace
  logic [PACE_W-1:0] pace_r;
  logic [PACE_W-1:0] pace_nxt;
  logic ahead;

  logic tx_valid_r;
  logic tx_valid_nxt;
  logic [DATA_W-1:0] tx_data_r;
  logic [DATA_W-1:0] tx_data_nxt;
  logic [KEEP_W-1:0] tx_keep_r;
  logic [KEEP_W-1:0] tx_keep_nxt;
  logic tx_last_r;
  logic tx_last_nxt;
  logic tx_user_r;
  logic tx_user_nxt;

  // discarded chains of this port not yet in a release walker
  logic [EGR_CREDIT_W-1:0] credit_r;
  logic [EGR_CREDIT_W-1:0] credit_nxt;
  logic discard_begin;
  logic needs_credit;
  logic next_credit;
  logic quick_discard;
  logic ahead_discard;
  logic direct;
  logic record_free;
  logic [CTX_W-1:0] next_ctx;
  logic [CTX_W-1:0] after_ctx;
  logic [CTX_W-1:0] direct_ctx;
  tn_drop_e disc_reason;
  tn_drop_e fin_reason;

  logic desc_taken_r;
  logic desc_taken_nxt;
  logic idle_r;
  logic idle_nxt;
  tn_drop_evt_t disc_r;
  tn_drop_evt_t disc_nxt;
  tn_rel_t rel_r;
  tn_rel_t rel_nxt;
  tn_ref_upd_t upd_r;
  tn_ref_upd_t upd_nxt;

  logic ret_ok;
  logic [CTX_W-1:0] ret_ctx;
  logic [SLOT_W-1:0] ret_slot;
  logic [CTX_W-1:0] send_ctx;
  logic [SLOT_W-1:0] send_slot;
  logic [DATA_W-1:0] send_beat;
  logic [$clog2(KEEP_W)-1:0] send_tail;
  logic [NUM_CTX-1:0] shared;
  logic [NUM_CTX-1:0] doomed;
  logic [NUM_CTX-1:0] clean;
  logic other_owe;
  logic drop_now;
  logic start_ready;
  logic beat_out;
  logic beat_last;
  logic cell_end;
  logic discard_step;
  logic discard_end;
  logic consume;
  logic fin_valid;
  logic fin_load;
  logic fin_found;
  logic [CTX_W-1:0] fin_ctx;
  logic rd_load;
  logic issue;
  logic blocked;
  logic [CTX_W-1:0] issue_ctx;
  logic [SLOT_W-1:0] issue_slot;
  logic slot_found;
  logic [BUSY_W-1:0] ret_order;

  function automatic logic [CTX_W-1:0] ctx_step(input logic [CTX_W-1:0] ctx);
    return ctx == CTX_W'(NUM_CTX - 1) ? '0 : ctx + 1'b1;
  endfunction

  assign ret_ok    = i_ret_valid && tag_count_r != '0;
  assign ret_ctx   = tag_r[0].ctx;
  assign ret_slot  = tag_r[0].slot;
  assign send_ctx  = send_ptr_r;
  assign next_ctx  = ctx_step(send_ptr_r);
  assign after_ctx = ctx_step(next_ctx);
  assign send_slot = ctx_slot_r[send_ctx][0];
  assign send_beat = cell_r[send_slot][0];
  assign send_tail = ctx_enq_r[send_ctx].desc.bytes[$clog2(KEEP_W)-1:0];
  assign fin_valid = disc_r.valid || rel_r.valid || upd_r.valid;
  assign ahead     = pace_r < PACE_W'(PACE_AHEAD);

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      shared[c] = ctx_enq_r[c].desc.copies > REF_W'(1);
      doomed[c] = ctx_state_r[c] == CTX_LOADED
          && (ctx_doom_r[c] || i_wd_drop[ctx_enq_r[c].qid[CLASS_BITS-1:0]]);
      clean[c] = ctx_held_r[c] == '0 && ctx_busy_r[c] == '0;
    end
    other_owe = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_owe_r[c] && CTX_W'(c) != send_ctx) other_owe = 1'b1;
    end
    drop_now = i_flush || doomed[send_ctx];
    record_free = !fin_valid && ctx_owe_r == '0;
  end

  always_comb begin
    ctx_state_nxt = ctx_state_r;
    ctx_enq_nxt = ctx_enq_r;
    ctx_rd_left_nxt = ctx_rd_left_r;
    ctx_rd_addr_nxt = ctx_rd_addr_r;
    ctx_addr_ok_nxt = ctx_addr_ok_r;
    ctx_rd_after_nxt = ctx_rd_after_r;
    ctx_after_ok_nxt = ctx_after_ok_r;
    ctx_busy_nxt = ctx_busy_r;
    ctx_held_nxt = ctx_held_r;
    ctx_slot_nxt = ctx_slot_r;
    ctx_last_beat_nxt = ctx_last_beat_r;
    ctx_doom_nxt = doomed;
    ctx_gone_nxt = ctx_gone_r;
    ctx_owe_nxt = ctx_owe_r;
    ctx_upd_nxt = ctx_upd_r;
    ctx_reason_nxt = ctx_reason_r;
    slot_busy_nxt = slot_busy_r;
    alloc_ptr_nxt = alloc_ptr_r;
    send_ptr_nxt = send_ptr_r;
    beat_nxt = beat_r;
    tag_nxt = tag_r;
    tag_count_nxt = tag_count_r;
    rd_req_nxt = rd_req_r;
    rd_cell_nxt = rd_cell_r;
    tx_valid_nxt = tx_valid_r;
    tx_data_nxt = tx_data_r;
    tx_keep_nxt = tx_keep_r;
    tx_last_nxt = tx_last_r;
    tx_user_nxt = tx_user_r;
    desc_taken_nxt = 1'b0;
    disc_nxt = disc_r;
    rel_nxt = rel_r;
    upd_nxt = upd_r;

    // packet start and beats
    // a packet begins only after every other finished copy has left its record
    start_ready = ctx_state_r[send_ctx] == CTX_LOADED && !drop_now && !other_owe
        && (ctx_held_r[send_ctx] >= HELD_W'(2)
            || (ctx_held_r[send_ctx] != '0 && ctx_enq_r[send_ctx].desc.cells == NCELL_W'(1)));
    beat_out = (!tx_valid_r || i_tx_tready)
        && ((ctx_state_r[send_ctx] == CTX_SEND && ctx_held_r[send_ctx] != '0) || start_ready);
    beat_last = beat_r == ctx_last_beat_r[send_ctx];
    cell_end = beat_last || beat_r[BEAT_IDX_W-1:0] == '1;
    if (!tx_valid_r || i_tx_tready) begin
      tx_valid_nxt = beat_out;
    end
    if (beat_out) begin
      tx_data_nxt = send_beat;
      tx_last_nxt = beat_last;
      tx_user_nxt = ctx_enq_r[send_ctx].desc.mark;
      tx_keep_nxt = '1;
      if (beat_last && send_tail != '0) begin
        tx_keep_nxt = KEEP_W'((1 << send_tail) - 1);
      end
      beat_nxt = beat_r + 1'b1;
      if (ctx_state_r[send_ctx] == CTX_LOADED) begin
        ctx_state_nxt[send_ctx] = CTX_SEND;
        desc_taken_nxt = 1'b1;
      end
    end

    // discard under flush or watchdog drop
    // A unicast copy with cells left to read leaves a chain, so it takes a release credit.
    // The context issues no read from here on, so the chain is known now.
    needs_credit = !shared[send_ctx] && ctx_rd_left_r[send_ctx] != '0;
    next_credit = !shared[next_ctx] && ctx_rd_left_r[next_ctx] != '0;
    disc_reason = i_flush ? DROP_FLUSH : DROP_WATCHDOG;
    discard_begin = ctx_state_r[send_ctx] == CTX_LOADED && drop_now && !other_owe
        && (!needs_credit || credit_r != '0);

    // discard without a stop
    // A discard that holds no cell and finds the record register empty writes its record at
    // once. The packet right behind the one being sent goes at that packet's last beat, or
    // earlier while another packet waits behind it, which gives its scheduler credit back in
    // time for the next selection. Without that waiting packet the scheduler would take the
    // early credit for a port with nothing to send and select the drained queue again.
    quick_discard = discard_begin && clean[send_ctx] && record_free;
    ahead_discard = ctx_state_r[send_ctx] == CTX_SEND && doomed[next_ctx] && clean[next_ctx]
        && record_free && (!next_credit || credit_r != '0)
        && ((beat_out && beat_last)
            || (ctx_state_r[after_ctx] == CTX_LOADED && !doomed[after_ctx]));
    direct = quick_discard || ahead_discard;
    direct_ctx = ctx_state_r[send_ctx] == CTX_SEND ? next_ctx : send_ctx;
    credit_nxt = credit_r + EGR_CREDIT_W'(i_credit_ret)
        - EGR_CREDIT_W'((discard_begin && needs_credit) || (ahead_discard && next_credit));
    if (discard_begin) begin
      ctx_state_nxt[send_ctx]  = quick_discard ? CTX_FREE : CTX_DISCARD;
      ctx_reason_nxt[send_ctx] = disc_reason;
      desc_taken_nxt           = 1'b1;
    end
    discard_step = ctx_state_r[send_ctx] == CTX_DISCARD && ctx_held_r[send_ctx] != '0;
    discard_end = ctx_state_r[send_ctx] == CTX_DISCARD && ctx_held_r[send_ctx] == '0
        && ctx_busy_r[send_ctx] == '0 && !ctx_owe_r[send_ctx];

    // cell consumed
    consume = (beat_out && cell_end) || discard_step;
    if (consume) begin
      slot_busy_nxt[send_slot] = 1'b0;
      for (int k = 0; k < CTX_CELLS - 1; k++) begin
        ctx_slot_nxt[send_ctx][k] = ctx_slot_r[send_ctx][k+1];
      end
      ctx_held_nxt[send_ctx] = ctx_held_r[send_ctx] - 1'b1;
    end
    if ((beat_out && beat_last) || discard_end || quick_discard) begin
      ctx_state_nxt[send_ctx] = CTX_FREE;
      send_ptr_nxt = next_ctx;
      beat_nxt = '0;
    end
    if (discard_end) begin
      ctx_owe_nxt[send_ctx] = 1'b1;
    end
    if (ahead_discard) begin
      ctx_state_nxt[next_ctx] = CTX_FREE;
      ctx_gone_nxt[next_ctx]  = 1'b1;
      desc_taken_nxt          = 1'b1;
    end
    if (beat_out && beat_last && (ctx_gone_r[next_ctx] || ahead_discard)) begin
      ctx_gone_nxt[next_ctx] = 1'b0;
      send_ptr_nxt = after_ctx;
    end

    // read issue
    // a younger context reads only once every older one has issued its last read
    // Under the pace hold a port that has read ahead of its pace starts no new packet read.
    // A doomed context never reads and does not hold back the contexts behind it. Its doom is
    // kept even if the drain ends, because they may have taken the slots it would need.
    slot_found = 1'b0;
    issue_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_r[s]) begin
        slot_found = 1'b1;
        issue_slot = SLOT_W'(s);
      end
    end
    rd_load   = !rd_req_r || i_rd_gnt;
    issue     = 1'b0;
    blocked   = 1'b0;
    issue_ctx = '0;
    for (int k = 0; k < NUM_CTX; k++) begin
      logic [CTX_W-1:0] c;
      c = send_ptr_r;
      for (int j = 0; j < k; j++) begin
        c = ctx_step(c);
      end
      if ((ctx_state_r[c] == CTX_LOADED || ctx_state_r[c] == CTX_SEND)
          && ctx_rd_left_r[c] != '0 && !doomed[c] && !blocked) begin
        blocked = 1'b1;
        issue_ctx = c;
        issue = ctx_addr_ok_r[c] && ctx_busy_r[c] < BUSY_W'(2)
            && 32'(ctx_held_r[c]) + 32'(ctx_busy_r[c]) < CTX_CELLS
            && !(i_hold_start && ctx_state_r[c] == CTX_LOADED)
            && !(i_hold_ahead && ahead && ctx_state_r[c] == CTX_LOADED && clean[c])
            && !(drop_now && c == send_ctx && ctx_state_r[c] == CTX_LOADED);
      end
    end
    issue = issue && rd_load && slot_found && (tag_count_r < TAG_COUNT_W'(2) || ret_ok);
    if (rd_load) begin
      rd_req_nxt = issue;
    end
    if (issue) begin
      pace_nxt = pace_r >= PACE_W'(PACE_COST - 2) ? pace_r - PACE_W'(PACE_COST - 2) : '0;
    end else begin
      pace_nxt = pace_r >= PACE_W'(PACE_TOP - 1) ? PACE_W'(PACE_TOP) : pace_r + PACE_W'(2);
    end
    if (issue) begin
      rd_cell_nxt                 = ctx_rd_addr_r[issue_ctx];
      ctx_rd_addr_nxt[issue_ctx]  = ctx_rd_after_r[issue_ctx];
      ctx_addr_ok_nxt[issue_ctx]  = ctx_after_ok_r[issue_ctx];
      ctx_after_ok_nxt[issue_ctx] = 1'b0;
      ctx_busy_nxt[issue_ctx]     = ctx_busy_r[issue_ctx] + 1'b1;
      ctx_rd_left_nxt[issue_ctx]  = ctx_rd_left_r[issue_ctx] - 1'b1;
      slot_busy_nxt[issue_slot]   = 1'b1;
    end

    // read return, appended after any cell consumed above
    // with another read of the context still out, the skip is the next address
    // a return with no read in flight is dropped here and reported by tn_egr
    ret_order = ctx_busy_r[ret_ctx] + BUSY_W'(issue && issue_ctx == ret_ctx);
    if (ret_ok) begin
      ctx_busy_nxt[ret_ctx]                        = ctx_busy_nxt[ret_ctx] - 1'b1;
      ctx_slot_nxt[ret_ctx][ctx_held_nxt[ret_ctx]] = ret_slot;
      ctx_held_nxt[ret_ctx]                        = ctx_held_nxt[ret_ctx] + 1'b1;
      if (ret_order == BUSY_W'(1)) begin
        ctx_rd_addr_nxt[ret_ctx]  = i_ret_next;
        ctx_rd_after_nxt[ret_ctx] = i_ret_skip;
        ctx_addr_ok_nxt[ret_ctx]  = 1'b1;
        ctx_after_ok_nxt[ret_ctx] = 1'b1;
      end else begin
        ctx_rd_addr_nxt[ret_ctx]  = i_ret_skip;
        ctx_addr_ok_nxt[ret_ctx]  = 1'b1;
        ctx_after_ok_nxt[ret_ctx] = 1'b0;
      end
      if (shared[ret_ctx] && ctx_rd_left_r[ret_ctx] == '0 && ctx_busy_r[ret_ctx] == BUSY_W'(1)
          && ctx_state_r[ret_ctx] != CTX_DISCARD) begin
        ctx_owe_nxt[ret_ctx] = 1'b1;
      end
      tag_nxt[0]    = tag_r[1];
      tag_count_nxt = tag_count_nxt - 1'b1;
    end
    if (issue) begin
      tag_nxt[tag_count_nxt[0]] = '{ctx: issue_ctx, slot: issue_slot};
      tag_count_nxt             = tag_count_nxt + 1'b1;
    end

    // finished copy record, oldest context first
    // a shared copy read in full before its discard ends sends its update first and its event later
    fin_found = 1'b0;
    fin_ctx   = '0;
    for (int k = NUM_CTX - 1; k >= 0; k--) begin
      logic [CTX_W-1:0] c;
      c = send_ptr_r;
      for (int j = 0; j < k; j++) begin
        c = ctx_step(c);
      end
      if (ctx_owe_r[c]) begin
        fin_found = 1'b1;
        fin_ctx   = c;
      end
    end
    // a direct record comes only when nothing is owed, which keeps tready off the select
    if (!fin_found) fin_ctx = direct_ctx;
    fin_reason = fin_found ? ctx_reason_r[fin_ctx] : disc_reason;
    fin_found  = fin_found || direct;
    fin_load   = !fin_valid || i_fin_ack;
    if (fin_load) begin
      disc_nxt = '0;
      rel_nxt = '0;
      upd_nxt = '0;
      disc_nxt.valid = fin_found && fin_reason != DROP_NONE && ctx_state_r[fin_ctx] != CTX_DISCARD;
      disc_nxt.reason = fin_reason;
      disc_nxt.queue_valid = 1'b1;
      disc_nxt.qid = ctx_enq_r[fin_ctx].qid;
      disc_nxt.port = ctx_enq_r[fin_ctx].desc.port;
      disc_nxt.pg = ctx_enq_r[fin_ctx].desc.pg;
      rel_nxt.valid = fin_found && !shared[fin_ctx] && ctx_rd_left_r[fin_ctx] != '0;
      rel_nxt.head = ctx_rd_addr_r[fin_ctx];
      rel_nxt.cells = ctx_rd_left_r[fin_ctx];
      rel_nxt.port = ctx_enq_r[fin_ctx].desc.port;
      rel_nxt.pg = ctx_enq_r[fin_ctx].desc.pg;
      upd_nxt.valid = fin_found && shared[fin_ctx] && ctx_upd_r[fin_ctx];
      upd_nxt.tail = ctx_enq_r[fin_ctx].desc.tail;
      upd_nxt.copies = ctx_enq_r[fin_ctx].desc.copies;
      upd_nxt.head = ctx_enq_r[fin_ctx].desc.head;
      upd_nxt.cells = ctx_enq_r[fin_ctx].desc.cells;
      upd_nxt.port = ctx_enq_r[fin_ctx].desc.port;
      upd_nxt.pg = ctx_enq_r[fin_ctx].desc.pg;
      if (fin_found) begin
        ctx_owe_nxt[fin_ctx] = 1'b0;
        ctx_upd_nxt[fin_ctx] = 1'b0;
      end
    end

    // selected descriptors, lane order
    for (int l = 0; l < 2; l++) begin
      if (i_desc_valid[l]) begin
        ctx_state_nxt[alloc_ptr_nxt] = CTX_LOADED;
        ctx_enq_nxt[alloc_ptr_nxt] = i_desc[l];
        ctx_rd_left_nxt[alloc_ptr_nxt] = i_desc[l].desc.cells;
        ctx_rd_addr_nxt[alloc_ptr_nxt] = i_desc[l].desc.head;
        ctx_addr_ok_nxt[alloc_ptr_nxt] = 1'b1;
        ctx_rd_after_nxt[alloc_ptr_nxt] = i_desc[l].desc.tail;
        ctx_after_ok_nxt[alloc_ptr_nxt] = i_desc[l].desc.cells == NCELL_W'(2);
        ctx_busy_nxt[alloc_ptr_nxt] = '0;
        ctx_held_nxt[alloc_ptr_nxt] = '0;
        ctx_upd_nxt[alloc_ptr_nxt] = 1'b1;
        ctx_doom_nxt[alloc_ptr_nxt] = 1'b0;
        ctx_reason_nxt[alloc_ptr_nxt] = DROP_NONE;
        ctx_last_beat_nxt[alloc_ptr_nxt] = BEAT_W'((i_desc[l].desc.bytes - 1'b1) >> $clog2(KEEP_W));
        alloc_ptr_nxt = ctx_step(alloc_ptr_nxt);
      end
    end

    idle_nxt = !tx_valid_nxt && !(disc_nxt.valid || rel_nxt.valid || upd_nxt.valid);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_state_nxt[c] != CTX_FREE || ctx_owe_nxt[c]) idle_nxt = 1'b0;
    end
  end


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_state_r  <= {NUM_CTX{CTX_FREE}};
      ctx_busy_r   <= '0;
      ctx_held_r   <= '0;
      ctx_owe_r    <= '0;
      ctx_doom_r   <= '0;
      ctx_gone_r   <= '0;
      slot_busy_r  <= '0;
      alloc_ptr_r  <= '0;
      send_ptr_r   <= '0;
      beat_r       <= '0;
      tag_count_r  <= '0;
      rd_req_r     <= 1'b0;
      pace_r       <= PACE_W'(PACE_TOP);
      tx_valid_r   <= 1'b0;
      desc_taken_r <= 1'b0;
      credit_r     <= EGR_CREDIT_W'(EGR_CREDITS);
      idle_r       <= 1'b1;
      disc_r       <= '0;
      rel_r        <= '0;
      upd_r        <= '0;
    end else begin
      ctx_state_r  <= ctx_state_nxt;
      ctx_busy_r   <= ctx_busy_nxt;
      ctx_held_r   <= ctx_held_nxt;
      ctx_owe_r    <= ctx_owe_nxt;
      ctx_doom_r   <= ctx_doom_nxt;
      ctx_gone_r   <= ctx_gone_nxt;
      slot_busy_r  <= slot_busy_nxt;
      alloc_ptr_r  <= alloc_ptr_nxt;
      send_ptr_r   <= send_ptr_nxt;
      beat_r       <= beat_nxt;
      tag_count_r  <= tag_count_nxt;
      rd_req_r     <= rd_req_nxt;
      pace_r       <= pace_nxt;
      tx_valid_r   <= tx_valid_nxt;
      desc_taken_r <= desc_taken_nxt;
      credit_r     <= credit_nxt;
      idle_r       <= idle_nxt;
      disc_r       <= disc_nxt;
      rel_r        <= rel_nxt;
      upd_r        <= upd_nxt;
    end
  end

  // datapath, qualified by the control state above
  always_ff @(posedge i_clk) begin
    ctx_enq_r       <= ctx_enq_nxt;
    ctx_rd_left_r   <= ctx_rd_left_nxt;
    ctx_rd_addr_r   <= ctx_rd_addr_nxt;
    ctx_addr_ok_r   <= ctx_addr_ok_nxt;
    ctx_rd_after_r  <= ctx_rd_after_nxt;
    ctx_after_ok_r  <= ctx_after_ok_nxt;
    ctx_slot_r      <= ctx_slot_nxt;
    ctx_last_beat_r <= ctx_last_beat_nxt;
    ctx_upd_r       <= ctx_upd_nxt;
    ctx_reason_r    <= ctx_reason_nxt;
    tag_r           <= tag_nxt;
    rd_cell_r       <= rd_cell_nxt;
    tx_data_r       <= tx_data_nxt;
    tx_keep_r       <= tx_keep_nxt;
    tx_last_r       <= tx_last_nxt;
    tx_user_r       <= tx_user_nxt;
  end

  // A slot moves down one beat each time its beat is loaded, so the send mux reads beat 0 of
  // the five slots and every other cell flop is wired only within its own slot.
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (ret_ok && ret_slot == SLOT_W'(s)) begin
        cell_r[s] <= i_ret_data;
      end else if (beat_out && send_slot == SLOT_W'(s)) begin
        for (int k = 0; k < BEATS_PER_CELL - 1; k++) begin
          cell_r[s][k] <= cell_r[s][k+1];
        end
      end
    end
  end

  assign o_desc_taken = desc_taken_r;
  assign o_idle       = idle_r;
  assign o_rd_req     = rd_req_r;
  assign o_rd_cell    = rd_cell_r;
  assign o_ret_port   = ctx_enq_r[ret_ctx].desc.port;
  assign o_ret_pg     = ctx_enq_r[ret_ctx].desc.pg;
  assign o_ret_shared = shared[ret_ctx];
  assign o_ret_owned  = tag_count_r != '0;
  assign o_disc       = disc_r;
  assign o_rel        = rel_r;
  assign o_upd        = upd_r;
  assign o_credit     = credit_r;
  assign o_tx_tvalid  = tx_valid_r;
  assign o_tx_tdata   = tx_data_r;
  assign o_tx_tkeep   = tx_keep_r;
  assign o_tx_tlast   = tx_last_r;
  assign o_tx_tuser   = tx_user_r;

  // checks
  int unsigned held_total;
  int unsigned busy_total;
  logic [CTX_W-1:0] pair_ctx;

  assign pair_ctx = i_desc_valid[0] ? ctx_step(alloc_ptr_r) : alloc_ptr_r;
  always_comb begin
    held_total = 0;
    busy_total = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      held_total += 32'(ctx_held_r[c]);
      busy_total += 32'(ctx_busy_r[c]);
    end
  end

  a_reads_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_count_r <= TAG_COUNT_W'(2) && busy_total == 32'(tag_count_r));

  a_rd_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req && !i_rd_gnt |=> o_rd_req && $stable(
      o_rd_cell
  ));

  a_ctx_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid[0] |-> ctx_state_r[alloc_ptr_r] == CTX_FREE && !ctx_owe_r[alloc_ptr_r]
        && !ctx_gone_r[alloc_ptr_r]);

  a_ctx_room_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid[1] |-> ctx_state_r[pair_ctx] == CTX_FREE && !ctx_gone_r[pair_ctx]);

  a_slots_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'($countones(
      slot_busy_r
  )) == held_total + busy_total);

  a_fin_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fin_valid && !i_fin_ack |=> $stable(
      o_disc
  ) && $stable(
      o_rel
  ) && $stable(
      o_upd
  ));

  a_tx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_tvalid && !i_tx_tready |=> o_tx_tvalid && $stable(
      o_tx_tdata
  ) && $stable(
      o_tx_tkeep
  ) && $stable(
      o_tx_tlast
  ) && $stable(
      o_tx_tuser
  ));

  a_tx_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_tvalid && i_tx_tready && !o_tx_tlast |=> o_tx_tvalid);

  a_tkeep_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_tvalid && !o_tx_tlast |-> o_tx_tkeep == '1);

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(credit_r) <= EGR_CREDITS);

  a_discard_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rel.valid |-> o_rel.cells != '0);

  a_ret_not_sending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ret_ok && beat_out |-> ret_slot != send_slot);

  a_doomed_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !doomed[issue_ctx]);

  a_direct_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    direct |-> !fin_valid && ctx_owe_r == '0 && clean[direct_ctx]);

  a_pace_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && i_hold_ahead && ctx_state_r[issue_ctx] == CTX_LOADED && clean[issue_ctx] |-> !ahead);

  a_tkeep_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_tvalid && o_tx_tlast |-> o_tx_tkeep[0] && (o_tx_tkeep & (o_tx_tkeep + 1'b1)) == '0);

endmodule
