module tn_qm
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CELLS   = 32768,
    parameter  int unsigned NUM_CLASSES = 8,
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
  localparam int unsigned DESC_CAP = NUM_CELLS - NUM_QUEUES;
  localparam int unsigned DESC_W = $bits(tn_desc_t);
  localparam int unsigned ENTRY_W = DESC_W + SLOT_W;
  localparam int unsigned POOL_ROWS = NUM_CELLS / NUM_BANKS;
  localparam int unsigned POOL_ROW_W = $clog2(POOL_ROWS);
  localparam int unsigned IN_DEPTH = 32;
  localparam int unsigned IN_CNT_W = $clog2(IN_DEPTH + 1);
  localparam int unsigned IN_ITEM_W = Q_W + DESC_W;
  localparam int unsigned WRITE_DEPTH = 16;
  localparam int unsigned WRITE_CNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int unsigned SEQ_W = 6;
  localparam int unsigned WAIT_W = $clog2(WRITE_DEPTH + 4 + 1);
  localparam int unsigned HELD_W = $clog2(IN_DEPTH + 4 + 1);
  localparam int unsigned READ_LANES = 2;

  // bank write queues keep room for the rows already past the pop decision
  localparam int unsigned WRITE_ROOM = WRITE_DEPTH - 12;

  typedef struct packed {
    tn_desc_t          desc;
    logic [SLOT_W-1:0] next;
  } entry_t;

  // input queue
  logic     [           3:0]                  in_push;
  logic     [           3:0][  IN_ITEM_W-1:0] in_item;
  logic     [  IN_CNT_W-1:0]                  in_count;
  logic     [           3:0][  IN_ITEM_W-1:0] in_head;
  logic     [           2:0]                  take;
  logic     [    IN_CNT_W:0]                  in_count_nxt;
  logic                                       enq_ready_r;
  logic                                       enq_ready_nxt;

  // free slots
  logic                                       init_done;
  logic     [           3:0]                  slot_ok;
  logic     [           3:0][     SLOT_W-1:0] slot;
  logic     [           1:0]                  free;
  logic     [           1:0][     SLOT_W-1:0] free_slot;
  logic                                       free_fault;

  // append stage
  logic     [           3:0]                  append_valid_r;
  logic     [           3:0]                  append_valid_nxt;
  logic     [           3:0][        Q_W-1:0] append_qid_r;
  logic     [           3:0][        Q_W-1:0] append_qid_nxt;
  tn_desc_t [           3:0]                  append_desc_r;
  tn_desc_t [           3:0]                  append_desc_nxt;
  logic     [           3:0][     SLOT_W-1:0] append_slot_r;
  logic     [           3:0][     SLOT_W-1:0] append_slot_nxt;

  // write stage
  logic     [           3:0]                  write_valid_r;
  logic     [           3:0]                  write_valid_nxt;
  logic     [           3:0][     SLOT_W-1:0] write_addr_r;
  logic     [           3:0][     SLOT_W-1:0] write_addr_nxt;
  entry_t   [           3:0]                  write_entry_r;
  entry_t   [           3:0]                  write_entry_nxt;

  // pool banks
  logic     [ NUM_BANKS-1:0][            3:0] bank_push;
  logic     [ NUM_BANKS-1:0][WRITE_CNT_W-1:0] bank_count;
  logic     [ NUM_BANKS-1:0][      SEQ_W-1:0] bank_push_seq;
  logic     [ NUM_BANKS-1:0][      SEQ_W-1:0] bank_write_seq;
  logic     [ NUM_BANKS-1:0]                  bank_re;
  logic     [ NUM_BANKS-1:0][ POOL_ROW_W-1:0] bank_raddr;
  logic     [ NUM_BANKS-1:0][    ENTRY_W-1:0] bank_rdata;
  logic     [           3:0][ POOL_ROW_W-1:0] write_row;
  logic     [           3:0][    ENTRY_W-1:0] write_data;
  logic                                       bank_room_r;
  logic                                       bank_room_nxt;

  // head refetch
  logic     [NUM_QUEUES-1:0]                  picked;
  logic     [ NUM_BANKS-1:0]                  pick_valid_r;
  logic     [ NUM_BANKS-1:0]                  pick_valid_nxt;
  logic     [ NUM_BANKS-1:0][        Q_W-1:0] pick_queue_r;
  logic     [ NUM_BANKS-1:0][        Q_W-1:0] pick_queue_nxt;
  logic     [ NUM_BANKS-1:0][        Q_W-1:0] pick_ptr_r;
  logic     [ NUM_BANKS-1:0][        Q_W-1:0] pick_ptr_nxt;
  logic     [ NUM_BANKS-1:0]                  grant;
  logic     [    BANK_W-1:0]                  grant_ptr_r;
  logic     [    BANK_W-1:0]                  grant_ptr_nxt;
  logic     [READ_LANES-1:0]                  lane_valid;
  logic     [READ_LANES-1:0][     BANK_W-1:0] lane_bank;
  logic     [READ_LANES-1:0][        Q_W-1:0] lane_queue;
  logic     [READ_LANES-1:0][ POOL_ROW_W-1:0] lane_row;
  logic     [READ_LANES-1:0]                  read_valid_r;
  logic     [READ_LANES-1:0][        Q_W-1:0] read_queue_r;
  logic     [READ_LANES-1:0][     BANK_W-1:0] read_bank_r;
  logic     [READ_LANES-1:0]                  ram_valid_r;
  logic     [READ_LANES-1:0][        Q_W-1:0] ram_queue_r;
  logic     [READ_LANES-1:0][     BANK_W-1:0] ram_bank_r;
  logic     [READ_LANES-1:0]                  return_valid_r;
  logic     [READ_LANES-1:0][        Q_W-1:0] return_queue_r;
  entry_t   [READ_LANES-1:0]                  return_entry_r;
  entry_t   [READ_LANES-1:0]                  return_entry_nxt;

  // lane matches, decoded once per lane
  logic     [           3:0]                  append_first;
  logic     [           3:0]                  append_last;
  logic     [           3:0][            2:0] append_run;
  logic     [           3:0][ NUM_QUEUES-1:0] append_hit;
  logic     [           3:0][ NUM_QUEUES-1:0] arrive_hit;
  logic     [           1:0][ NUM_QUEUES-1:0] deq_hit;
  logic     [READ_LANES-1:0][ NUM_QUEUES-1:0] return_hit;
  logic     [ NUM_BANKS-1:0]                  bank_write;
  logic     [ NUM_BANKS-1:0][     WAIT_W-1:0] bank_pending;
  logic     [           1:0][     WAIT_W-1:0] deq_wait;
  logic     [NUM_QUEUES-1:0][            2:0] enq_count;
  logic     [NUM_QUEUES-1:0]                  len_zero;

  // queue state
  logic     [NUM_QUEUES-1:0][     SLOT_W-1:0] tail_r;
  logic     [NUM_QUEUES-1:0][     SLOT_W-1:0] tail_nxt;
  logic     [NUM_QUEUES-1:0][     SLOT_W-1:0] head_r;
  logic     [NUM_QUEUES-1:0][     SLOT_W-1:0] head_nxt;
  logic     [NUM_QUEUES-1:0][      LEN_W-1:0] len_r;
  logic     [NUM_QUEUES-1:0][      LEN_W-1:0] len_nxt;
  logic     [NUM_QUEUES-1:0]                  cached_r;
  logic     [NUM_QUEUES-1:0]                  cached_nxt;
  tn_desc_t [NUM_QUEUES-1:0]                  cache_desc_r;
  tn_desc_t [NUM_QUEUES-1:0]                  cache_desc_nxt;
  logic     [NUM_QUEUES-1:0][     SLOT_W-1:0] cache_next_r;
  logic     [NUM_QUEUES-1:0][     SLOT_W-1:0] cache_next_nxt;
  logic     [NUM_QUEUES-1:0]                  fetch_r;
  logic     [NUM_QUEUES-1:0]                  fetch_nxt;
  logic     [NUM_QUEUES-1:0]                  written_r;
  logic     [NUM_QUEUES-1:0]                  written_nxt;
  logic     [NUM_QUEUES-1:0][     WAIT_W-1:0] wait_count_r;
  logic     [NUM_QUEUES-1:0][     WAIT_W-1:0] wait_count_nxt;
  logic     [      SLOT_W:0]                  desc_count_r;
  logic     [      SLOT_W:0]                  desc_count_nxt;
  logic     [NUM_QUEUES-1:0][     HELD_W-1:0] held_r;
  logic     [NUM_QUEUES-1:0][     HELD_W-1:0] held_nxt;
  logic     [NUM_QUEUES-1:0]                  backlog_r;
  logic     [NUM_QUEUES-1:0]                  backlog_nxt;
  logic     [ NUM_PORTS-1:0]                  port_empty_r;
  logic     [ NUM_PORTS-1:0]                  port_empty_nxt;
  tn_enq_t  [           1:0]                  deq_desc_r;
  tn_enq_t  [           1:0]                  deq_desc_nxt;

  // bit masks of the prefix or, one row per level of the up and down sweeps
  localparam int unsigned SCAN_LEVELS = $clog2(NUM_QUEUES);

  typedef logic [SCAN_LEVELS-1:0][NUM_QUEUES-1:0] scan_mask_t;

  function automatic scan_mask_t scan_masks(input bit down);
    scan_mask_t masks;
    masks = '0;
    for (int l = 0; l < SCAN_LEVELS; l++) begin
      for (int i = 0; i < NUM_QUEUES; i++) begin
        if (down) masks[l][i] = ((i & ((2 << l) - 1)) == (1 << l) - 1) && (i >= (2 << l));
        else masks[l][i] = ((i & ((2 << l) - 1)) == (2 << l) - 1);
      end
    end
    return masks;
  endfunction

  localparam scan_mask_t UP_MASK = scan_masks(1'b0);
  localparam scan_mask_t DOWN_MASK = scan_masks(1'b1);

  // lowest set bit
  // The prefix or takes the Brent-Kung form to avoid the three times larger Kogge-Stone
  // network, because eight of them sit in the bank picks.
  function automatic logic [NUM_QUEUES-1:0] first_set(input logic [NUM_QUEUES-1:0] bits);
    logic [NUM_QUEUES-1:0] below;
    below = bits << 1;
    for (int l = 0; l < SCAN_LEVELS; l++) below = below | ((below << (1 << l)) & UP_MASK[l]);
    for (int l = SCAN_LEVELS - 1; l >= 0; l--) begin
      below = below | ((below << (1 << l)) & DOWN_MASK[l]);
    end
    return bits & ~below;
  endfunction

  // input queue absorbs the skid after o_enq_ready drops
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      in_push[k] = i_enq[k].valid;
      in_item[k] = {i_enq[k].qid[Q_W-1:0], i_enq[k].desc};
    end
  end

  tn_qm_fifo #(
      .WIDTH (IN_ITEM_W),
      .DEPTH (IN_DEPTH),
      .PUSH_N(4),
      .POP_N (4)
  ) u_in (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (in_push),
      .i_push_data(in_item),
      .i_pop_cnt  (take),
      .o_count    (in_count),
      .o_head     (in_head)
  );

  tn_qm_free #(
      .NUM_CELLS (NUM_CELLS),
      .NUM_QUEUES(NUM_QUEUES)
  ) u_free (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(init_done),
      .o_slot_ok  (slot_ok),
      .o_slot     (slot),
      .i_take     (take),
      .i_free     (free),
      .i_free_slot(free_slot),
      .o_fault    (free_fault)
  );

  // take entries that have a free slot each
  always_comb begin
    logic open;
    take = '0;
    open = init_done && bank_room_r;
    for (int k = 0; k < 4; k++) begin
      open = open && (IN_CNT_W'(k) < in_count) && slot_ok[k];
      if (open) take = 3'(k + 1);
    end

    for (int k = 0; k < 4; k++) begin
      append_valid_nxt[k] = (3'(k) < take);
      append_qid_nxt[k]   = in_head[k][IN_ITEM_W-1-:Q_W];
      append_desc_nxt[k]  = in_head[k][DESC_W-1:0];
      append_slot_nxt[k]  = slot[k];
    end

    in_count_nxt = (IN_CNT_W + 1)'(in_count) - (IN_CNT_W + 1)'(take);
    for (int k = 0; k < 4; k++) begin
      in_count_nxt = in_count_nxt + (IN_CNT_W + 1)'(in_push[k]);
    end
    enq_ready_nxt = init_done && (32'(in_count_nxt) + 4 + PKT_SKID <= IN_DEPTH);
  end

  // list append, merged in lane order
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      write_valid_nxt[k] = append_valid_r[k];
      write_addr_nxt[k]  = tail_r[append_qid_r[k]];
      for (int j = 0; j < k; j++) begin
        if (append_valid_r[j] && (append_qid_r[j] == append_qid_r[k]))
          write_addr_nxt[k] = append_slot_r[j];
      end
      write_entry_nxt[k].desc = append_desc_r[k];
      write_entry_nxt[k].next = append_slot_r[k];
    end
  end

  // bank write queues
  always_comb begin
    logic [WRITE_CNT_W:0] level;
    bank_room_nxt = 1'b1;
    for (int k = 0; k < 4; k++) begin
      write_row[k]  = write_addr_r[k][SLOT_W-1:BANK_W];
      write_data[k] = write_entry_r[k];
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      level = (WRITE_CNT_W + 1)'(bank_count[b]) - (WRITE_CNT_W + 1)'(bank_count[b] != '0);
      for (int k = 0; k < 4; k++) begin
        bank_push[b][k] = write_valid_r[k] && (write_addr_r[k][BANK_W-1:0] == BANK_W'(b));
        level = level + (WRITE_CNT_W + 1)'(bank_push[b][k]);
      end
      if (32'(level) > WRITE_ROOM) bank_room_nxt = 1'b0;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    tn_qm_bank #(
        .ROWS (POOL_ROWS),
        .WIDTH(ENTRY_W),
        .DEPTH(WRITE_DEPTH),
        .SEQ_W(SEQ_W)
    ) u_bank (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (bank_push[b]),
        .i_push_row (write_row),
        .i_push_data(write_data),
        .o_count    (bank_count[b]),
        .o_push_seq (bank_push_seq[b]),
        .o_write_seq(bank_write_seq[b]),
        .i_re       (bank_re[b]),
        .i_raddr    (bank_raddr[b]),
        .o_rdata    (bank_rdata[b])
    );
  end

  // lane matches
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      append_first[k] = append_valid_r[k];
      append_last[k]  = append_valid_r[k];
      append_run[k]   = 3'(append_valid_r[k]);
      for (int j = 0; j < 4; j++) begin
        if (append_valid_r[j] && (append_qid_r[j] == append_qid_r[k])) begin
          if (j < k) append_first[k] = 1'b0;
          if (j > k) begin
            append_last[k] = 1'b0;
            append_run[k]  = append_run[k] + 3'd1;
          end
        end
      end
    end

    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int k = 0; k < 4; k++) begin
        append_hit[k][q] = append_valid_r[k] && (append_qid_r[k] == Q_W'(q));
        arrive_hit[k][q] = i_enq[k].valid && (i_enq[k].qid[Q_W-1:0] == Q_W'(q));
      end
      for (int k = 0; k < 2; k++) begin
        deq_hit[k][q] = i_deq[k].valid && (i_deq[k].qid[Q_W-1:0] == Q_W'(q));
      end
      for (int l = 0; l < READ_LANES; l++) begin
        return_hit[l][q] = return_valid_r[l] && (return_queue_r[l] == Q_W'(q));
      end
    end

    // a refetch waits for the entries queued in the new head's bank, read once per dequeue lane
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_write[b]   = (bank_count[b] != '0);
      bank_pending[b] = WAIT_W'(bank_push_seq[b] - bank_write_seq[b] - SEQ_W'(bank_write[b]));
    end
    for (int k = 0; k < 2; k++) begin
      deq_wait[k] = bank_pending[cache_next_r[i_deq[k].qid[Q_W-1:0]][BANK_W-1:0]];
    end
  end

  // refetch picks, one per bank, rotating over the queues and held until a lane reads them
  always_comb begin
    logic [NUM_QUEUES-1:0] want;
    logic [NUM_QUEUES-1:0] ahead;
    logic [NUM_QUEUES-1:0] pick;
    logic [       Q_W-1:0] pick_queue;
    picked = '0;
    pick_valid_nxt = pick_valid_r;
    pick_queue_nxt = pick_queue_r;
    pick_ptr_nxt = pick_ptr_r;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        want[q] = fetch_r[q] && written_r[q] && (head_r[q][BANK_W-1:0] == BANK_W'(b));
      end
      ahead = want & ({NUM_QUEUES{1'b1}} << pick_ptr_r[b]);
      pick = first_set((ahead != '0) ? ahead : want);
      pick_queue = '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (pick[q]) pick_queue = pick_queue | Q_W'(q);
      end
      if (!pick_valid_r[b] || grant[b]) begin
        picked = picked | pick;
        pick_valid_nxt[b] = (want != '0);
        pick_queue_nxt[b] = pick_queue;
        if (want != '0) pick_ptr_nxt[b] = pick_queue + Q_W'(1);
      end
    end
  end

  // read lanes, taking the held picks of two banks a cycle in rotating order
  always_comb begin
    logic [NUM_BANKS-1:0] waiting;
    logic [NUM_BANKS-1:0] ahead;
    logic [NUM_BANKS-1:0] first;
    waiting = pick_valid_r;
    grant = '0;
    grant_ptr_nxt = grant_ptr_r;
    for (int l = 0; l < READ_LANES; l++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        ahead[b] = waiting[b] && (BANK_W'(b) >= grant_ptr_r);
      end
      first = (ahead != '0) ? (ahead & ~(ahead - 1'b1)) : (waiting & ~(waiting - 1'b1));
      lane_valid[l] = (waiting != '0);
      lane_bank[l] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (first[b]) lane_bank[l] = lane_bank[l] | BANK_W'(b);
      end
      grant   = grant | first;
      waiting = waiting & ~first;
      if (lane_valid[l]) grant_ptr_nxt = lane_bank[l] + BANK_W'(1);
    end

    for (int l = 0; l < READ_LANES; l++) begin
      lane_queue[l] = pick_queue_r[lane_bank[l]];
      lane_row[l]   = head_r[lane_queue[l]][SLOT_W-1:BANK_W];
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_re[b] = grant[b];
      bank_raddr[b] = lane_row[0];
      for (int l = 1; l < READ_LANES; l++) begin
        if (lane_valid[l] && (lane_bank[l] == BANK_W'(b))) bank_raddr[b] = lane_row[l];
      end
    end

    for (int l = 0; l < READ_LANES; l++) begin
      return_entry_nxt[l] = bank_rdata[ram_bank_r[l]];
    end
  end

  // queue state
  // Every update is an and-or over lanes that match the queue, because at most one lane of
  // each kind writes a queue in a cycle.
  always_comb begin
    logic       deq;
    logic       fill;
    logic       fill_append;
    logic [3:0] len_step;

    tail_nxt = tail_r;
    head_nxt = head_r;
    len_nxt = len_r;
    cached_nxt = cached_r;
    cache_desc_nxt = cache_desc_r;
    cache_next_nxt = cache_next_r;
    fetch_nxt = fetch_r;
    written_nxt = written_r;
    wait_count_nxt = wait_count_r;

    for (int q = 0; q < NUM_QUEUES; q++) begin
      len_zero[q]  = (len_r[q] == '0);
      enq_count[q] = '0;
      for (int k = 0; k < 4; k++) begin
        if (append_hit[k][q] && append_first[k]) enq_count[q] = enq_count[q] | append_run[k];
      end
      deq = deq_hit[0][q] || deq_hit[1][q];

      if (enq_count[q] != '0) begin
        tail_nxt[q] = '0;
        for (int k = 0; k < 4; k++) begin
          if (append_hit[k][q] && append_last[k]) tail_nxt[q] = tail_nxt[q] | append_slot_r[k];
        end
      end
      len_step   = 4'(enq_count[q]) - 4'(deq);
      len_nxt[q] = len_r[q] + {{(LEN_W - 4) {len_step[3]}}, len_step};

      // a refetch waits until the entries ahead of the head's pool write have left its bank
      // queue, counting down on every write of the bank
      if (fetch_r[q] && !written_r[q] && (wait_count_r[q] == '0)) written_nxt[q] = 1'b1;
      if ((wait_count_r[q] != '0) && bank_write[head_r[q][BANK_W-1:0]]) begin
        wait_count_nxt[q] = wait_count_r[q] - WAIT_W'(1);
      end

      if (deq) begin
        head_nxt[q]   = cache_next_r[q];
        cached_nxt[q] = 1'b0;
        if (len_r[q] > LEN_W'(1)) begin
          fetch_nxt[q] = 1'b1;
          written_nxt[q] = 1'b0;
          wait_count_nxt[q] = deq_hit[0][q] ? deq_wait[0] : deq_wait[1];
        end
      end

      // the new head is being appended in this cycle, so it is taken from the lane
      fill_append = (enq_count[q] != '0) && (len_zero[q] || (deq && (len_r[q] == LEN_W'(1))));
      fill = fill_append;
      for (int l = 0; l < READ_LANES; l++) fill = fill || return_hit[l][q];
      if (fill) begin
        cached_nxt[q] = 1'b1;
        cache_desc_nxt[q] = '0;
        cache_next_nxt[q] = '0;
        for (int k = 0; k < 4; k++) begin
          if (fill_append && append_hit[k][q] && append_first[k]) begin
            cache_desc_nxt[q] = cache_desc_nxt[q] | append_desc_r[k];
            cache_next_nxt[q] = cache_next_nxt[q] | append_slot_r[k];
          end
        end
        for (int l = 0; l < READ_LANES; l++) begin
          if (return_hit[l][q]) begin
            cache_desc_nxt[q] = cache_desc_nxt[q] | return_entry_r[l].desc;
            cache_next_nxt[q] = cache_next_nxt[q] | return_entry_r[l].next;
          end
        end
      end

      if (picked[q]) fetch_nxt[q] = 1'b0;
    end
  end

  // dequeue output and slot return
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      deq_desc_nxt[k].valid = i_deq[k].valid;
      deq_desc_nxt[k].qid = i_deq[k].qid;
      deq_desc_nxt[k].desc = cache_desc_r[i_deq[k].qid[Q_W-1:0]];
      free[k] = i_deq[k].valid;
      free_slot[k] = head_r[i_deq[k].qid[Q_W-1:0]];
    end
  end

  // occupancy, counted from the enqueue lanes so that nothing held inside is missed
  always_comb begin
    desc_count_nxt = desc_count_r;
    for (int k = 0; k < 4; k++) begin
      if (append_valid_r[k]) desc_count_nxt = desc_count_nxt + (SLOT_W + 1)'(1);
    end
    for (int k = 0; k < 2; k++) begin
      if (i_deq[k].valid) desc_count_nxt = desc_count_nxt - (SLOT_W + 1)'(1);
    end

    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [2:0] arrived;
      arrived = '0;
      for (int k = 0; k < 4; k++) arrived = arrived + 3'(arrive_hit[k][q]);
      held_nxt[q] = held_r[q] + HELD_W'(arrived) - HELD_W'(enq_count[q]);
    end

    for (int q = 0; q < NUM_QUEUES; q++) begin
      backlog_nxt[q] = (held_nxt[q] != '0) || (len_nxt[q] != '0);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_empty_nxt[p] = (backlog_nxt[p*NUM_CLASSES+:NUM_CLASSES] == '0);
    end
  end

  // data registers
  always_ff @(posedge i_clk) begin
    append_qid_r   <= append_qid_nxt;
    append_desc_r  <= append_desc_nxt;
    append_slot_r  <= append_slot_nxt;
    write_addr_r   <= write_addr_nxt;
    write_entry_r  <= write_entry_nxt;
    cache_desc_r   <= cache_desc_nxt;
    cache_next_r   <= cache_next_nxt;
    wait_count_r   <= wait_count_nxt;
    pick_queue_r   <= pick_queue_nxt;
    read_queue_r   <= lane_queue;
    read_bank_r    <= lane_bank;
    ram_queue_r    <= read_queue_r;
    ram_bank_r     <= read_bank_r;
    return_queue_r <= ram_queue_r;
    return_entry_r <= return_entry_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_ready_r    <= 1'b0;
      bank_room_r    <= 1'b0;
      append_valid_r <= '0;
      write_valid_r  <= '0;
      pick_ptr_r     <= '0;
      grant_ptr_r    <= '0;
      pick_valid_r   <= '0;
      read_valid_r   <= '0;
      ram_valid_r    <= '0;
      return_valid_r <= '0;
      cached_r       <= '0;
      fetch_r        <= '0;
      written_r      <= '0;
      desc_count_r   <= '0;
      held_r         <= '0;
      backlog_r      <= '0;
      port_empty_r   <= '1;
      deq_desc_r     <= '0;
      len_r          <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        tail_r[q] <= SLOT_W'(q);
        head_r[q] <= SLOT_W'(q);
      end
    end else begin
      enq_ready_r    <= enq_ready_nxt;
      bank_room_r    <= bank_room_nxt;
      append_valid_r <= append_valid_nxt;
      write_valid_r  <= write_valid_nxt;
      pick_ptr_r     <= pick_ptr_nxt;
      grant_ptr_r    <= grant_ptr_nxt;
      pick_valid_r   <= pick_valid_nxt;
      read_valid_r   <= lane_valid;
      ram_valid_r    <= read_valid_r;
      return_valid_r <= ram_valid_r;
      cached_r       <= cached_nxt;
      fetch_r        <= fetch_nxt;
      written_r      <= written_nxt;
      desc_count_r   <= desc_count_nxt;
      held_r         <= held_nxt;
      backlog_r      <= backlog_nxt;
      port_empty_r   <= port_empty_nxt;
      deq_desc_r     <= deq_desc_nxt;
      len_r          <= len_nxt;
      tail_r         <= tail_nxt;
      head_r         <= head_nxt;
    end
  end

  assign o_init_done  = init_done;
  assign o_enq_ready  = enq_ready_r;
  assign o_q_ready    = cached_r;
  assign o_q_backlog  = backlog_r;
  assign o_deq_desc   = deq_desc_r;
  assign o_port_empty = port_empty_r;

  // detected errors
  // The descriptor count wraps on underflow, so one bound covers both ends.
  logic [1:0] deq_empty;
  logic       count_error;
  logic       error_r;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      deq_empty[k] = (deq_hit[k] & len_zero) != '0;
    end
    count_error = (deq_empty != '0) || 32'(desc_count_nxt) > DESC_CAP;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) error_r <= 1'b0;
    else error_r <= count_error || free_fault;
  end

  assign o_error = error_r;

  for (genvar k = 0; k < 2; k++) begin : g_deq_check
    a_deq_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_deq[k].valid || cached_r[i_deq[k].qid[Q_W-1:0]]);

    a_deq_not_repeated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_deq[k].valid && deq_desc_r[0].valid) || (i_deq[k].qid != deq_desc_r[0].qid));

    a_deq_not_repeated_1 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_deq[k].valid && deq_desc_r[1].valid) || (i_deq[k].qid != deq_desc_r[1].qid));
  end

  a_read_lanes_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(lane_valid[0] && lane_valid[1]) || (lane_bank[0] != lane_bank[1]));

  // a returned head fills a queue that no append can fill in the same cycle
  for (genvar l = 0; l < READ_LANES; l++) begin : g_return_check
    a_return_uncached :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !return_valid_r[l] || (!cached_r[return_queue_r[l]] && !len_zero[return_queue_r[l]]));
  end

  a_deq_lanes_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_deq[0].valid && i_deq[1].valid) || (i_deq[0].qid != i_deq[1].qid));

  a_pool_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(desc_count_r) <= DESC_CAP);

  a_enq_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done || (in_push == '0));

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_check
    a_ready_is_backlog :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !cached_r[q] || backlog_r[q]);

    a_held_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(held_r[q]) <= IN_DEPTH + 4);

    a_cached_not_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !cached_r[q] || (len_r[q] != '0));

    a_empty_head_is_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(len_r[q] == '0) || (head_r[q] == tail_r[q] && !fetch_r[q]));

    a_refetch_only_uncached :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !fetch_r[q] || !cached_r[q]);

    a_length_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(len_r[q]) <= DESC_CAP);
  end

endmodule
