module tn_egr_port
  import tn_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic         [            1:0] i_desc_valid,
    input  tn_enq_t      [            1:0] i_desc,
    output logic                           o_desc_taken,
    input  logic                           i_flush,
    output logic                           o_idle,
    output logic                           o_rd_req,
    output logic         [     CELL_W-1:0] o_rd_cell,
    input  logic                           i_rd_gnt,
    input  logic                           i_ret_valid,
    input  logic         [     CELL_W-1:0] i_ret_next,
    input  logic         [CELL_DATA_W-1:0] i_ret_data,
    output logic         [     PORT_W-1:0] o_ret_port,
    output logic         [    CLASS_W-1:0] o_ret_pg,
    output tn_drop_evt_t                   o_disc,
    input  logic                           i_disc_ack,
    output logic                           o_tx_tvalid,
    input  logic                           i_tx_tready,
    output logic         [     DATA_W-1:0] o_tx_tdata,
    output logic         [     KEEP_W-1:0] o_tx_tkeep,
    output logic                           o_tx_tlast,
    output logic                           o_tx_tuser
);

  localparam int unsigned NUM_CTX = SEL_DEPTH + 1;
  localparam int unsigned CTX_W = $clog2(NUM_CTX);
  localparam int unsigned NUM_SLOTS = 5;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  localparam int unsigned CTX_CELLS = 3;
  localparam int unsigned HELD_W = $clog2(CTX_CELLS + 1);
  localparam int unsigned FREE_W = $clog2(NUM_CTX * CTX_CELLS + 1);
  localparam int unsigned BEAT_W = BYTES_W - $clog2(KEEP_W);
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS_PER_CELL);
  localparam int unsigned TAG_COUNT_W = 2;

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
  logic [NUM_CTX-1:0] ctx_rd_busy_r;
  logic [NUM_CTX-1:0] ctx_rd_busy_nxt;
  logic [NUM_CTX-1:0][HELD_W-1:0] ctx_held_r;
  logic [NUM_CTX-1:0][HELD_W-1:0] ctx_held_nxt;
  logic [NUM_CTX-1:0][CTX_CELLS-1:0][SLOT_W-1:0] ctx_slot_r;
  logic [NUM_CTX-1:0][CTX_CELLS-1:0][SLOT_W-1:0] ctx_slot_nxt;
  logic [NUM_CTX-1:0][NCELL_W-1:0] ctx_cons_left_r;
  logic [NUM_CTX-1:0][NCELL_W-1:0] ctx_cons_left_nxt;
  logic [NUM_CTX-1:0][BEAT_W-1:0] ctx_last_beat_r;
  logic [NUM_CTX-1:0][BEAT_W-1:0] ctx_last_beat_nxt;

  // cell storage shared by the contexts
  logic [NUM_SLOTS-1:0] slot_busy_r;
  logic [NUM_SLOTS-1:0] slot_busy_nxt;
  logic [NUM_SLOTS-1:0][CELL_DATA_W-1:0] cell_r;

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

  logic desc_taken_r;
  logic desc_taken_nxt;
  logic idle_r;
  logic idle_nxt;
  tn_drop_evt_t disc_r;
  tn_drop_evt_t disc_nxt;

  logic [CTX_W-1:0] ret_ctx;
  logic [SLOT_W-1:0] ret_slot;
  logic [CTX_W-1:0] send_ctx;
  logic [SLOT_W-1:0] send_slot;
  logic [CELL_DATA_W-1:0] send_cell;
  logic [$clog2(KEEP_W)-1:0] send_tail;
  logic start_ready;
  logic beat_out;
  logic beat_last;
  logic cell_end;
  logic discard_step;
  logic consume;
  logic finish;
  logic rd_load;
  logic issue;
  logic [CTX_W-1:0] issue_ctx;
  logic [SLOT_W-1:0] issue_slot;
  logic slot_found;
  logic [FREE_W-1:0] slots_free;
  logic [FREE_W-1:0] slots_owed;

  function automatic logic [CTX_W-1:0] ctx_step(input logic [CTX_W-1:0] ctx);
    return ctx == CTX_W'(NUM_CTX - 1) ? '0 : ctx + 1'b1;
  endfunction

  assign ret_ctx   = tag_r[0].ctx;
  assign ret_slot  = tag_r[0].slot;
  assign send_ctx  = send_ptr_r;
  assign send_slot = ctx_slot_r[send_ctx][0];
  assign send_cell = cell_r[send_slot];
  assign send_tail = ctx_enq_r[send_ctx].desc.bytes[$clog2(KEEP_W)-1:0];

  always_comb begin
    ctx_state_nxt = ctx_state_r;
    ctx_enq_nxt = ctx_enq_r;
    ctx_rd_left_nxt = ctx_rd_left_r;
    ctx_rd_addr_nxt = ctx_rd_addr_r;
    ctx_rd_busy_nxt = ctx_rd_busy_r;
    ctx_held_nxt = ctx_held_r;
    ctx_slot_nxt = ctx_slot_r;
    ctx_cons_left_nxt = ctx_cons_left_r;
    ctx_last_beat_nxt = ctx_last_beat_r;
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

    // packet start and beats
    start_ready = ctx_state_r[send_ctx] == CTX_LOADED && !i_flush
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
      tx_data_nxt = send_cell[DATA_W*beat_r[BEAT_IDX_W-1:0]+:DATA_W];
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

    // discard under flush, one cell per cycle
    discard_step = ctx_state_r[send_ctx] == CTX_DISCARD && ctx_held_r[send_ctx] != '0
        && (ctx_cons_left_r[send_ctx] != NCELL_W'(1) || !disc_r.valid || i_disc_ack);
    if (ctx_state_r[send_ctx] == CTX_LOADED && i_flush) begin
      ctx_state_nxt[send_ctx] = CTX_DISCARD;
      desc_taken_nxt = 1'b1;
    end
    if (i_disc_ack) begin
      disc_nxt.valid = 1'b0;
    end

    // cell consumed
    consume = (beat_out && cell_end) || discard_step;
    finish  = (beat_out && beat_last) || (discard_step && ctx_cons_left_r[send_ctx] == NCELL_W'(1));
    if (consume) begin
      slot_busy_nxt[send_slot] = 1'b0;
      for (int k = 0; k < CTX_CELLS - 1; k++) begin
        ctx_slot_nxt[send_ctx][k] = ctx_slot_r[send_ctx][k+1];
      end
      ctx_held_nxt[send_ctx]      = ctx_held_r[send_ctx] - 1'b1;
      ctx_cons_left_nxt[send_ctx] = ctx_cons_left_r[send_ctx] - 1'b1;
    end
    if (finish) begin
      ctx_state_nxt[send_ctx] = CTX_FREE;
      send_ptr_nxt = ctx_step(send_ptr_r);
      beat_nxt = '0;
    end
    if (discard_step && ctx_cons_left_r[send_ctx] == NCELL_W'(1)) begin
      disc_nxt.valid       = 1'b1;
      disc_nxt.reason      = DROP_FLUSH;
      disc_nxt.queue_valid = 1'b1;
      disc_nxt.qid         = ctx_enq_r[send_ctx].qid;
      disc_nxt.port        = ctx_enq_r[send_ctx].desc.port;
      disc_nxt.pg          = ctx_enq_r[send_ctx].desc.pg;
    end

    // read return, appended after any cell consumed above
    if (i_ret_valid) begin
      ctx_rd_busy_nxt[ret_ctx]                     = 1'b0;
      ctx_rd_addr_nxt[ret_ctx]                     = i_ret_next;
      ctx_slot_nxt[ret_ctx][ctx_held_nxt[ret_ctx]] = ret_slot;
      ctx_held_nxt[ret_ctx]                        = ctx_held_nxt[ret_ctx] + 1'b1;
      tag_nxt[0]                                   = tag_r[1];
      tag_count_nxt                                = tag_count_nxt - 1'b1;
    end

    // read issue, oldest context first
    // a younger context takes a slot only when the older ones can still fill up without it
    slot_found = 1'b0;
    issue_slot = '0;
    slots_free = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_r[s]) begin
        slot_found = 1'b1;
        issue_slot = SLOT_W'(s);
        slots_free = slots_free + 1'b1;
      end
    end
    rd_load    = !rd_req_r || i_rd_gnt;
    issue      = 1'b0;
    issue_ctx  = '0;
    slots_owed = '0;
    for (int k = 0; k < NUM_CTX; k++) begin
      logic [CTX_W-1:0] c;
      c = send_ptr_r;
      for (int j = 0; j < k; j++) begin
        c = ctx_step(c);
      end
      if (!issue && ctx_state_r[c] != CTX_FREE && ctx_rd_left_r[c] != '0 && !ctx_rd_busy_r[c]
          && ctx_held_r[c] < HELD_W'(CTX_CELLS) && slots_free > slots_owed) begin
        issue     = 1'b1;
        issue_ctx = c;
      end
      if (ctx_state_r[c] != CTX_FREE) begin
        if (32'(ctx_rd_left_r[c]) + 32'(ctx_held_r[c]) + 32'(ctx_rd_busy_r[c]) >= CTX_CELLS) begin
          slots_owed = slots_owed + FREE_W'(CTX_CELLS) - FREE_W'(ctx_held_r[c]) - FREE_W'(ctx_rd_busy_r[c]);
        end else begin
          slots_owed = slots_owed + FREE_W'(ctx_rd_left_r[c]);
        end
      end
    end
    issue = issue && rd_load && slot_found && (tag_count_r < TAG_COUNT_W'(2) || i_ret_valid);
    if (rd_load) begin
      rd_req_nxt = issue;
    end
    if (issue) begin
      rd_cell_nxt                = ctx_rd_addr_r[issue_ctx];
      ctx_rd_busy_nxt[issue_ctx] = 1'b1;
      ctx_rd_left_nxt[issue_ctx] = ctx_rd_left_r[issue_ctx] - 1'b1;
      slot_busy_nxt[issue_slot]  = 1'b1;
      tag_nxt[tag_count_nxt[0]]  = '{ctx: issue_ctx, slot: issue_slot};
      tag_count_nxt              = tag_count_nxt + 1'b1;
    end

    // selected descriptors, lane order
    for (int l = 0; l < 2; l++) begin
      if (i_desc_valid[l]) begin
        ctx_state_nxt[alloc_ptr_nxt] = CTX_LOADED;
        ctx_enq_nxt[alloc_ptr_nxt] = i_desc[l];
        ctx_rd_left_nxt[alloc_ptr_nxt] = i_desc[l].desc.cells;
        ctx_rd_addr_nxt[alloc_ptr_nxt] = i_desc[l].desc.head;
        ctx_rd_busy_nxt[alloc_ptr_nxt] = 1'b0;
        ctx_held_nxt[alloc_ptr_nxt] = '0;
        ctx_cons_left_nxt[alloc_ptr_nxt] = i_desc[l].desc.cells;
        ctx_last_beat_nxt[alloc_ptr_nxt] = BEAT_W'((i_desc[l].desc.bytes - 1'b1) >> $clog2(KEEP_W));
        alloc_ptr_nxt = ctx_step(alloc_ptr_nxt);
      end
    end

    idle_nxt = !tx_valid_nxt && !disc_nxt.valid;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_state_nxt[c] != CTX_FREE) idle_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_state_r   <= {NUM_CTX{CTX_FREE}};
      ctx_rd_busy_r <= '0;
      ctx_held_r    <= '0;
      slot_busy_r   <= '0;
      alloc_ptr_r   <= '0;
      send_ptr_r    <= '0;
      beat_r        <= '0;
      tag_count_r   <= '0;
      rd_req_r      <= 1'b0;
      tx_valid_r    <= 1'b0;
      desc_taken_r  <= 1'b0;
      idle_r        <= 1'b1;
      disc_r        <= '0;
    end else begin
      ctx_state_r   <= ctx_state_nxt;
      ctx_rd_busy_r <= ctx_rd_busy_nxt;
      ctx_held_r    <= ctx_held_nxt;
      slot_busy_r   <= slot_busy_nxt;
      alloc_ptr_r   <= alloc_ptr_nxt;
      send_ptr_r    <= send_ptr_nxt;
      beat_r        <= beat_nxt;
      tag_count_r   <= tag_count_nxt;
      rd_req_r      <= rd_req_nxt;
      tx_valid_r    <= tx_valid_nxt;
      desc_taken_r  <= desc_taken_nxt;
      idle_r        <= idle_nxt;
      disc_r        <= disc_nxt;
    end
  end

  // datapath, qualified by the control state above
  always_ff @(posedge i_clk) begin
    ctx_enq_r       <= ctx_enq_nxt;
    ctx_rd_left_r   <= ctx_rd_left_nxt;
    ctx_rd_addr_r   <= ctx_rd_addr_nxt;
    ctx_slot_r      <= ctx_slot_nxt;
    ctx_cons_left_r <= ctx_cons_left_nxt;
    ctx_last_beat_r <= ctx_last_beat_nxt;
    tag_r           <= tag_nxt;
    rd_cell_r       <= rd_cell_nxt;
    tx_data_r       <= tx_data_nxt;
    tx_keep_r       <= tx_keep_nxt;
    tx_last_r       <= tx_last_nxt;
    tx_user_r       <= tx_user_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (i_ret_valid) begin
      cell_r[ret_slot] <= i_ret_data;
    end
  end

  assign o_desc_taken = desc_taken_r;
  assign o_idle       = idle_r;
  assign o_rd_req     = rd_req_r;
  assign o_rd_cell    = rd_cell_r;
  assign o_ret_port   = ctx_enq_r[ret_ctx].desc.port;
  assign o_ret_pg     = ctx_enq_r[ret_ctx].desc.pg;
  assign o_disc       = disc_r;
  assign o_tx_tvalid  = tx_valid_r;
  assign o_tx_tdata   = tx_data_r;
  assign o_tx_tkeep   = tx_keep_r;
  assign o_tx_tlast   = tx_last_r;
  assign o_tx_tuser   = tx_user_r;

  // checks
  int unsigned held_total;
  always_comb begin
    held_total = 0;
    for (int c = 0; c < NUM_CTX; c++) held_total += 32'(ctx_held_r[c]);
  end

  a_reads_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_count_r <= TAG_COUNT_W'(2));

  a_ret_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ret_valid |-> tag_count_r != '0);

  a_rd_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req && !i_rd_gnt |=> o_rd_req && $stable(
      o_rd_cell
  ));

  a_ctx_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid[0] |-> ctx_state_r[alloc_ptr_r] == CTX_FREE);

  a_ctx_room_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid[1] |-> ctx_state_r[i_desc_valid[0] ? ctx_step(
      alloc_ptr_r
  ) : alloc_ptr_r] == CTX_FREE);

  a_slots_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'($countones(
      slot_busy_r
  )) == 32'(ctx_held_r[0]) + 32'(ctx_held_r[1]) + 32'(ctx_held_r[2]) + 32'($countones(
      ctx_rd_busy_r
  )));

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

  a_tkeep_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_tvalid && o_tx_tlast |-> o_tx_tkeep[0] && (o_tx_tkeep & (o_tx_tkeep + 1'b1)) == '0);

  a_disc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_disc.valid && !i_disc_ack |=> o_disc.valid && $stable(
      o_disc
  ));

endmodule
