module tn_egr_rel
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned QUEUE_DEPTH = 64,
    parameter  int unsigned ADM_CHAINS  = 8,
    parameter  int unsigned EGR_CHAINS  = 4,
    parameter  int unsigned FREE_DEPTH  = 16,
    localparam int unsigned PORT_IDX_W  = $clog2(NUM_PORTS)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  tn_rel_t     [1:0]                 i_rel,
    output logic                              o_rel_ready,
    input  tn_rel_t     [1:0]                 i_egr_rel,
    input  logic        [1:0][PORT_IDX_W-1:0] i_egr_port,
    output logic        [1:0]                 o_egr_taken,
    output logic        [1:0][PORT_IDX_W-1:0] o_egr_port,
    input  logic        [1:0]                 i_upd,
    input  tn_ref_ret_t [1:0]                 i_ref_ret,
    output logic                              o_upd_room,
    output tn_lnk_req_t [1:0]                 o_lnk_req,
    input  logic        [1:0]                 i_lnk_gnt,
    input  tn_lnk_ret_t [1:0]                 i_lnk_ret,
    output tn_free_t    [1:0]                 o_free,
    input  logic        [1:0]                 i_free_pop,
    output logic                              o_orphan
);

  localparam int unsigned QUEUE_IDX_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // updates whose answer has not come, at most; tn_mcr answers in a fixed time well below
  // OWED_LIMIT / 2 - 2 cycles, so updates never wait for it
  localparam int unsigned OWED_LIMIT = 16;

  // picks of the cycle the room is seen and of the one before it are not counted yet
  localparam int unsigned UPD_SLACK = 4;

  // two lanes may arrive in the cycle ready falls, then PKT_SKID more, and the answers owed
  // can grow to their limit meanwhile
  localparam int unsigned READY_LIMIT = QUEUE_DEPTH - PKT_SKID - 4 - OWED_LIMIT;

  // chains that i_rel may bring while ready is low, counting the cycle it falls
  localparam int unsigned REL_SKID = PKT_SKID + 2;
  localparam int unsigned REL_SKID_W = $clog2(REL_SKID + 1);

  // each port holds EGR_CREDITS discarded chains at most, from its discard to its walker
  localparam int unsigned EGR_DEPTH = 2 ** $clog2(NUM_PORTS * EGR_CREDITS);
  localparam int unsigned EGR_IDX_W = $clog2(EGR_DEPTH);
  localparam int unsigned EGR_COUNT_W = $clog2(EGR_DEPTH + 1);

  // entry i of the admission queue is kept in row i / ADM_BANKS of bank i % ADM_BANKS, one
  // bank per arrival, so a row has one write source and a bank one read port
  localparam int unsigned ARRIVALS = 4;
  localparam int unsigned ADM_BANKS = ARRIVALS;
  localparam int unsigned ADM_BANK_W = $clog2(ADM_BANKS);
  localparam int unsigned ADM_ROWS = QUEUE_DEPTH / ADM_BANKS;
  localparam int unsigned ADM_ROW_W = $clog2(ADM_ROWS);

  if ((1 << QUEUE_IDX_W) != QUEUE_DEPTH || ADM_ROWS < 2) begin : g_bad_depth
    $error("QUEUE_DEPTH must be a power of two of at least two entries per bank");
  end

  tn_rel_t [ADM_BANKS-1:0][ADM_ROWS-1:0] bank_r;
  logic [ADM_BANKS-1:0][ADM_ROW_W-1:0] bank_wr_r;
  logic [ADM_BANKS-1:0][ADM_ROW_W-1:0] bank_rd_r;
  logic [ADM_BANKS-1:0] bank_push;
  tn_rel_t [ADM_BANKS-1:0] bank_data;
  logic [ADM_BANKS-1:0] bank_pop;
  tn_rel_t [ADM_BANKS-1:0] bank_head;
  logic [ADM_BANK_W-1:0] wr_bank_r;
  logic [ADM_BANK_W-1:0] wr_bank_nxt;
  logic [ADM_BANK_W-1:0] rd_bank_r;
  logic [ADM_BANK_W-1:0] rd_bank_nxt;
  logic [QUEUE_COUNT_W-1:0] queue_count_r;
  logic [QUEUE_COUNT_W-1:0] queue_count_nxt;
  logic [QUEUE_COUNT_W-1:0] owed_r;
  logic [QUEUE_COUNT_W-1:0] owed_nxt;
  logic [QUEUE_COUNT_W:0] total_nxt;
  logic ready_r;
  logic ready_nxt;
  logic [REL_SKID_W-1:0] rel_skid_r;
  logic [REL_SKID_W-1:0] rel_skid_nxt;
  logic room_r;
  logic room_nxt;
  tn_rel_t [ARRIVALS-1:0] arrival;
  logic [1:0] answer_ok;
  logic [1:0] lane_orphan;

  tn_rel_t [EGR_DEPTH-1:0] egr_queue_r;
  tn_rel_t [EGR_DEPTH-1:0] egr_queue_nxt;
  logic [EGR_DEPTH-1:0][PORT_IDX_W-1:0] egr_owner_r;
  logic [EGR_DEPTH-1:0][PORT_IDX_W-1:0] egr_owner_nxt;
  logic [EGR_IDX_W-1:0] egr_wr_r;
  logic [EGR_IDX_W-1:0] egr_wr_nxt;
  logic [EGR_IDX_W-1:0] egr_rd_r;
  logic [EGR_IDX_W-1:0] egr_rd_nxt;
  logic [EGR_COUNT_W-1:0] egr_count_r;
  logic [EGR_COUNT_W-1:0] egr_count_nxt;

  logic [1:0] adm_load;
  tn_rel_t [1:0] adm_rel;
  logic [1:0] adm_ready;
  logic [1:0] egr_load;
  tn_rel_t [1:0] egr_rel;
  logic [1:0] egr_ready;

  // oldest entry of each bank
  always_comb begin
    for (int b = 0; b < ADM_BANKS; b++) begin
      bank_head[b] = bank_r[b][bank_rd_r[b]];
    end
  end

  always_comb begin
    wr_bank_nxt     = wr_bank_r;
    rd_bank_nxt     = rd_bank_r;
    queue_count_nxt = queue_count_r;
    owed_nxt        = owed_r;

    egr_queue_nxt   = egr_queue_r;
    egr_owner_nxt   = egr_owner_r;
    egr_wr_nxt      = egr_wr_r;
    egr_rd_nxt      = egr_rd_r;
    egr_count_nxt   = egr_count_r;

    // dispatch up to two chains of each queue to lanes with a free walker of its kind
    adm_load[0]     = queue_count_r != '0 && adm_ready[0];
    adm_rel[0]      = bank_head[rd_bank_r];
    adm_load[1]     = adm_ready[1] && queue_count_r > QUEUE_COUNT_W'(adm_load[0]);
    adm_rel[1]      = bank_head[rd_bank_r+ADM_BANK_W'(adm_load[0])];
    egr_load[0]     = egr_count_r != '0 && egr_ready[0];
    egr_rel[0]      = egr_queue_r[egr_rd_r];
    o_egr_port[0]   = egr_owner_r[egr_rd_r];
    egr_load[1]     = egr_ready[1] && egr_count_r > EGR_COUNT_W'(egr_load[0]);
    egr_rel[1]      = egr_queue_r[egr_rd_r+EGR_IDX_W'(egr_load[0])];
    o_egr_port[1]   = egr_owner_r[egr_rd_r+EGR_IDX_W'(egr_load[0])];
    o_egr_taken     = egr_load;

    bank_pop        = '0;
    for (int l = 0; l < 2; l++) begin
      if (adm_load[l]) begin
        bank_pop[rd_bank_nxt] = 1'b1;
        rd_bank_nxt           = rd_bank_nxt + 1'b1;
        queue_count_nxt       = queue_count_nxt - 1'b1;
      end
      if (egr_load[l]) begin
        egr_rd_nxt    = egr_rd_nxt + 1'b1;
        egr_count_nxt = egr_count_nxt - 1'b1;
      end
    end

    // answers beyond the updates in flight have no owner and are dropped
    answer_ok[0] = i_ref_ret[0].valid && owed_r != '0;
    answer_ok[1] = i_ref_ret[1].valid && owed_r > QUEUE_COUNT_W'(answer_ok[0]);

    // dropped packets and last copies of shared packets
    arrival[0]   = i_rel[0];
    arrival[1]   = i_rel[1];
    for (int l = 0; l < 2; l++) begin
      arrival[2+l]       = i_ref_ret[l].rel;
      arrival[2+l].valid = answer_ok[l] && i_ref_ret[l].last;
    end

    // arrivals go in order to the banks from the write bank on, one each at most
    bank_push = '0;
    bank_data = '0;
    for (int k = 0; k < ARRIVALS; k++) begin
      if (arrival[k].valid) begin
        bank_push[wr_bank_nxt] = 1'b1;
        bank_data[wr_bank_nxt] = arrival[k];
        wr_bank_nxt            = wr_bank_nxt + 1'b1;
        queue_count_nxt        = queue_count_nxt + 1'b1;
      end
    end

    // discarded chains
    for (int l = 0; l < 2; l++) begin
      if (i_egr_rel[l].valid) begin
        egr_queue_nxt[egr_wr_nxt] = i_egr_rel[l];
        egr_owner_nxt[egr_wr_nxt] = i_egr_port[l];
        egr_wr_nxt                = egr_wr_nxt + 1'b1;
        egr_count_nxt             = egr_count_nxt + 1'b1;
      end
    end

    // every update in flight keeps an entry for the chain its answer may bring
    for (int l = 0; l < 2; l++) begin
      if (i_upd[l]) owed_nxt = owed_nxt + 1'b1;
      if (answer_ok[l]) owed_nxt = owed_nxt - 1'b1;
    end

    // chains taken since ready fell
    rel_skid_nxt = ready_r ? '0
        : rel_skid_r + REL_SKID_W'(i_rel[0].valid) + REL_SKID_W'(i_rel[1].valid);

    // updates are picked only while their chains, the picks not yet counted and what i_rel
    // may still bring fit in the queue, because answers with last would otherwise refill it
    // faster than the walkers load it
    total_nxt = (QUEUE_COUNT_W + 1)'(queue_count_nxt) + (QUEUE_COUNT_W + 1)'(owed_nxt);
    ready_nxt = total_nxt <= (QUEUE_COUNT_W + 1)'(READY_LIMIT);
    room_nxt  = 32'(owed_nxt) + UPD_SLACK <= OWED_LIMIT
        && 32'(total_nxt) + UPD_SLACK + REL_SKID <= QUEUE_DEPTH + 32'(rel_skid_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_wr_r     <= '0;
      bank_rd_r     <= '0;
      wr_bank_r     <= '0;
      rd_bank_r     <= '0;
      queue_count_r <= '0;
      owed_r        <= '0;
      ready_r       <= 1'b0;
      rel_skid_r    <= '0;
      room_r        <= 1'b1;
      egr_wr_r      <= '0;
      egr_rd_r      <= '0;
      egr_count_r   <= '0;
    end else begin
      for (int b = 0; b < ADM_BANKS; b++) begin
        bank_wr_r[b] <= bank_wr_r[b] + ADM_ROW_W'(bank_push[b]);
        bank_rd_r[b] <= bank_rd_r[b] + ADM_ROW_W'(bank_pop[b]);
      end
      wr_bank_r     <= wr_bank_nxt;
      rd_bank_r     <= rd_bank_nxt;
      queue_count_r <= queue_count_nxt;
      owed_r        <= owed_nxt;
      ready_r       <= ready_nxt;
      rel_skid_r    <= rel_skid_nxt;
      room_r        <= room_nxt;
      egr_wr_r      <= egr_wr_nxt;
      egr_rd_r      <= egr_rd_nxt;
      egr_count_r   <= egr_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < ADM_BANKS; b++) begin
      if (bank_push[b]) bank_r[b][bank_wr_r[b]] <= bank_data[b];
    end
    egr_queue_r <= egr_queue_nxt;
    egr_owner_r <= egr_owner_nxt;
  end

  for (genvar l = 0; l < 2; l++) begin : g_lane
    tn_egr_rel_lane #(
        .ADM_CHAINS(ADM_CHAINS),
        .EGR_CHAINS(EGR_CHAINS),
        .FREE_DEPTH(FREE_DEPTH)
    ) u_lane (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_adm_load (adm_load[l]),
        .i_adm_rel  (adm_rel[l]),
        .o_adm_ready(adm_ready[l]),
        .i_egr_load (egr_load[l]),
        .i_egr_rel  (egr_rel[l]),
        .o_egr_ready(egr_ready[l]),
        .o_lnk_req  (o_lnk_req[l]),
        .i_lnk_gnt  (i_lnk_gnt[l]),
        .i_lnk_ret  (i_lnk_ret[l]),
        .o_free     (o_free[l]),
        .i_free_pop (i_free_pop[l]),
        .o_orphan   (lane_orphan[l])
    );
  end

  assign o_orphan    = |lane_orphan || (i_ref_ret[0].valid && !answer_ok[0])
      || (i_ref_ret[1].valid && !answer_ok[1]);

  assign o_rel_ready = ready_r;
  assign o_upd_room = room_r;

  // checks
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(queue_count_r) + 32'(owed_r) + 32'(i_rel[0].valid) + 32'(i_rel[1].valid)
    + 32'(i_upd[0]) + 32'(i_upd[1]) <= QUEUE_DEPTH);

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count_r) <= QUEUE_DEPTH);

  // bank b holds every ADM_BANKS-th entry from offset b - rd_bank_r of the head on
  for (genvar b = 0; b < ADM_BANKS; b++) begin : g_bank_check
    a_bank_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ADM_ROW_W'(bank_wr_r[b] - bank_rd_r[b]) == ADM_ROW_W'((32'(queue_count_r) + ADM_BANKS - 1
      - 32'(ADM_BANK_W'(ADM_BANK_W'(b) - rd_bank_r))) >> ADM_BANK_W));
  end

  a_queue_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ADM_BANK_W'(wr_bank_r - rd_bank_r) == ADM_BANK_W'(queue_count_r));

  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(owed_r) <= OWED_LIMIT);

  a_rel_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rel_skid_r) <= REL_SKID);

  // room is withheld only by the owed limit or behind more than READY_LIMIT queued chains
  a_room_withheld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !room_nxt && 32'(owed_nxt) + UPD_SLACK <= OWED_LIMIT |-> 32'(queue_count_nxt) > READY_LIMIT);

  a_egr_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(egr_count_r) + 32'(i_egr_rel[0].valid) + 32'(i_egr_rel[1].valid) <= EGR_DEPTH);

  // longest run without room
  // Room comes back once the walkers finish UPD_SLACK chains. Until then they push at most
  // ADM_PUSHES cells of admission chains and every discarded chain, since no record is taken,
  // and tn_egr frees a cell in every REL_PERIOD cycles (LNK_LATENCY as in tn_buf).
  localparam int unsigned REL_PERIOD = 4;
  localparam int unsigned LNK_LATENCY = 5;
  localparam int unsigned ADM_PUSHES = 2 * ADM_CHAINS * (MAX_PKT_CELLS - 1)
      + (UPD_SLACK - 1) * MAX_PKT_CELLS;
  localparam int unsigned EGR_PUSHES = (EGR_CREDITS * NUM_PORTS + 2 * EGR_CHAINS) * MAX_PKT_CELLS;
  localparam int unsigned FREE_HELD = 2 * FREE_DEPTH + 4;
  localparam int unsigned WITHHELD_BOUND = REL_PERIOD * (ADM_PUSHES + EGR_PUSHES + FREE_HELD)
      + LNK_LATENCY + 6;
  localparam int unsigned WITHHELD_W = $clog2(WITHHELD_BOUND + 2);

  logic [WITHHELD_W-1:0] withheld_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      withheld_run_r <= '0;
    end else if (room_r) begin
      withheld_run_r <= '0;
    end else if (32'(withheld_run_r) <= WITHHELD_BOUND) begin
      withheld_run_r <= withheld_run_r + 1'b1;
    end
  end

  a_withheld_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(withheld_run_r) <= WITHHELD_BOUND);

endmodule
