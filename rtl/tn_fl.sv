module tn_fl
  import tn_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 32768
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    output logic                                 o_init_done,
    input  logic     [NUM_BANKS-1:0]             i_bank_free,
    input  logic     [NUM_BANKS-1:0]             i_bank_free_next,
    output logic     [          1:0]             o_alloc_sure,
    output logic     [          1:0]             o_alloc_ok,
    output logic     [          1:0][CELL_W-1:0] o_alloc_cell,
    input  logic     [          1:0]             i_alloc_take,
    input  tn_free_t [          1:0]             i_free,
    output logic     [  COUNT_W-1:0]             o_free_count,
    output logic                                 o_error
);

  localparam int unsigned NUM_ROWS = NUM_CELLS / NUM_BANKS;
  localparam int unsigned ROW_BITS = $clog2(NUM_ROWS);
  localparam int unsigned NUM_WORDS = NUM_ROWS / 2;
  localparam int unsigned WORD_ADDR_W = $clog2(NUM_WORDS);
  localparam int unsigned COUNT_BITS = $clog2(NUM_ROWS + 1);
  localparam int unsigned CACHE_DEPTH = 6;

  // initialization sweep
  logic init_active_r;
  logic init_done_r;
  logic [WORD_ADDR_W-1:0] init_word_r;

  tn_init_sweep #(
      .NUM_WORDS(NUM_WORDS)
  ) u_init (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_active(init_active_r),
      .o_word  (init_word_r),
      .o_done  (init_done_r)
  );

  assign o_init_done = init_done_r;

  // banks
  logic [NUM_BANKS-1:0][1:0] bank_push;
  logic [NUM_BANKS-1:0][1:0][ROW_BITS-1:0] bank_push_row;
  logic [NUM_BANKS-1:0] bank_pop;
  logic [NUM_BANKS-1:0] head_valid;
  logic [NUM_BANKS-1:0][1:0] head_next;
  logic [NUM_BANKS-1:0] two_next;
  logic [NUM_BANKS-1:0] two_now;
  logic [NUM_BANKS-1:0][ROW_BITS-1:0] head_row;
  logic [NUM_BANKS-1:0][COUNT_BITS-1:0] bank_count;

  // frees into a full bank
  // A free that would take a bank past NUM_ROWS cells can only be a double
  // free. It is dropped, so that the list and the counts stay consistent.
  logic [NUM_BANKS-1:0] bank_full;
  logic [NUM_BANKS-1:0] bank_one_left;
  logic [1:0][BANK_W-1:0] free_bank;
  logic [1:0] free_drop;
  logic [1:0] free_kept;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) free_bank[lane] = i_free[lane].addr[BANK_W-1:0];
    free_drop[0] = i_free[0].valid && bank_full[free_bank[0]];
    free_drop[1] = i_free[1].valid && (bank_full[free_bank[1]] || (bank_one_left[free_bank[1]]
        && i_free[0].valid && free_bank[0] == free_bank[1]));
    for (int lane = 0; lane < 2; lane++) free_kept[lane] = i_free[lane].valid && !free_drop[lane];
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int lane = 0; lane < 2; lane++) begin
        bank_push[b][lane] = free_kept[lane] && (free_bank[lane] == BANK_W'(b));
        bank_push_row[b][lane] = i_free[lane].addr[BANK_W+:ROW_BITS];
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    tn_fl_bank #(
        .NUM_ROWS   (NUM_ROWS),
        .CACHE_DEPTH(CACHE_DEPTH)
    ) u_bank (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_init      (init_active_r),
        .i_init_word (init_word_r),
        .i_push      (bank_push[b]),
        .i_push_row  (bank_push_row[b]),
        .i_pop       (bank_pop[b]),
        .o_head_valid(head_valid[b]),
        .o_head_next (head_next[b]),
        .o_two_next  (two_next[b]),
        .o_two_now   (two_now[b]),
        .o_head_row  (head_row[b]),
        .o_count     (bank_count[b]),
        .o_full      (bank_full[b]),
        .o_one_left  (bank_one_left[b])
    );
  end

  // bank order by free cells
  // The order is taken from last cycle's counts so that the choice below
  // depends only on flops and i_bank_free_next. Ties go to the lower bank.
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] before_r;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] before_nxt;

  always_comb begin
    before_nxt = '0;
    for (int a = 0; a < NUM_BANKS; a++) begin
      for (int b = a + 1; b < NUM_BANKS; b++) begin
        before_nxt[a][b] = (bank_count[a] >= bank_count[b]);
        before_nxt[b][a] = (bank_count[a] < bank_count[b]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int a = 0; a < NUM_BANKS; a++) begin
        for (int b = 0; b < NUM_BANKS; b++) before_r[a][b] <= (a < b);
      end
    end else begin
      before_r <= before_nxt;
    end
  end

  // two choices for the next cycle
  // The banks are picked a cycle ahead from the next cycle's write-free banks
  // and from heads that remain whether or not this cycle's offer is taken, so
  // the offer leaves flops and the pick is off the request and grant path.
  logic [NUM_BANKS-1:0] offered;
  logic [NUM_BANKS-1:0] eligible;
  logic [NUM_BANKS-1:0] first_pick;
  logic [NUM_BANKS-1:0] second_pick;
  logic [1:0][NUM_BANKS-1:0] offer_r;

  always_comb begin
    offered = offer_r[0] | offer_r[1];
    for (int b = 0; b < NUM_BANKS; b++) begin
      eligible[b] = init_done_r && i_bank_free_next[b] && head_next[b][offered[b]];
    end
    for (int a = 0; a < NUM_BANKS; a++) begin
      first_pick[a] = eligible[a];
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (b != a) first_pick[a] = first_pick[a] & (!eligible[b] | before_r[a][b]);
      end
    end
    for (int a = 0; a < NUM_BANKS; a++) begin
      second_pick[a] = eligible[a] & !first_pick[a];
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (b != a) begin
          second_pick[a] = second_pick[a] & (!eligible[b] | first_pick[b] | before_r[a][b]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) offer_r <= '0;
    else offer_r <= {second_pick, first_pick};
  end

  always_comb begin
    o_alloc_ok[0] = |offer_r[0];
    o_alloc_ok[1] = |offer_r[1];
    o_alloc_cell  = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (offer_r[0][b]) o_alloc_cell[0] = o_alloc_cell[0] | CELL_W'({head_row[b], BANK_W'(b)});
      if (offer_r[1][b]) o_alloc_cell[1] = o_alloc_cell[1] | CELL_W'({head_row[b], BANK_W'(b)});
    end
    bank_pop = ({NUM_BANKS{i_alloc_take[0]}} & offer_r[0])
        | ({NUM_BANKS{i_alloc_take[1]}} & offer_r[1]);
  end

  // offers promised a cycle ahead
  // A lane is promised for cycle t+2 in cycle t when enough banks will hold two
  // rows in t+1, so one can be popped in t+1 and still leave a head. Up to two
  // of those banks can be read in t+1, so three banks promise lane 0 and four
  // promise both. The promise goes to tn_arb, which grants in t+1 a take that
  // pops in t+2 whatever the read grants of t+1 turn out to be.
  localparam int unsigned BANK_CNT_W = $clog2(NUM_BANKS + 1);

  logic [BANK_CNT_W-1:0] two_next_count;
  logic [BANK_CNT_W-1:0] two_now_count;
  logic [1:0] sure_r;
  logic [1:0] sure_nxt;

  always_comb begin
    two_next_count = BANK_CNT_W'($countones(two_next));
    two_now_count  = BANK_CNT_W'($countones(two_now));
    sure_nxt[0]    = init_done_r && two_next_count >= BANK_CNT_W'(3);
    sure_nxt[1]    = init_done_r && two_next_count >= BANK_CNT_W'(4);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sure_r <= '0;
    else sure_r <= sure_nxt;
  end

  assign o_alloc_sure = sure_r;

  // a promise holds when at most two banks are read, as tn_buf guarantees
  logic busy_legal;
  logic [1:0] promised_r;

  assign busy_legal = $countones(~i_bank_free_next) <= 2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) promised_r <= '0;
    else promised_r <= sure_r & {2{busy_legal}};
  end

  // free count
  // The takes arrive at the end of the write cycle, so the counts for zero,
  // one and two takes are formed first and the takes only pick one.
  logic [COUNT_W-1:0] free_count_r;
  logic [COUNT_W-1:0] free_count_nxt;
  logic [COUNT_W-1:0] free_count_kept;
  logic [1:0] alloc_taken;

  always_comb begin
    alloc_taken = i_alloc_take & o_alloc_ok;
    free_count_kept = free_count_r + COUNT_W'(free_kept[0]) + COUNT_W'(free_kept[1]);
    case (alloc_taken)
      2'b00:   free_count_nxt = free_count_kept;
      2'b11:   free_count_nxt = free_count_kept - COUNT_W'(2);
      default: free_count_nxt = free_count_kept - COUNT_W'(1);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) free_count_r <= COUNT_W'(NUM_CELLS);
    else free_count_r <= free_count_nxt;
  end

  assign o_free_count = free_count_r;

  // count checks
  logic [COUNT_W:0] bank_total;

  always_comb begin
    bank_total = '0;
    for (int b = 0; b < NUM_BANKS; b++) bank_total = bank_total + (COUNT_W + 1)'(bank_count[b]);
  end

  // allocation checks
  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_alloc_take[lane] || o_alloc_ok[lane]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_alloc_ok[lane] || i_bank_free[o_alloc_cell[lane][BANK_W-1:0]]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_alloc_ok[lane] || init_done_r);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_free[lane].valid || init_done_r);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_ok[0] || !o_alloc_ok[1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !sure_r[0] || (init_done_r && two_now_count >= BANK_CNT_W'(3)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !sure_r[1] || two_now_count >= BANK_CNT_W'(4));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sure_r[0] || !sure_r[1]);
  for (genvar lane = 0; lane < 2; lane++) begin : gen_promise_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !promised_r[lane] || o_alloc_ok[lane]);
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (offer_r[0] & (offer_r[0] - 1'b1)) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (offer_r[1] & (offer_r[1] - 1'b1)) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (offer_r[0] & offer_r[1]) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (offered & ~head_valid) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_alloc_ok[1] || o_alloc_cell[0][BANK_W-1:0] != o_alloc_cell[1][BANK_W-1:0]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count_r <= COUNT_W'(NUM_CELLS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_done_r || free_count_r == COUNT_W'(NUM_CELLS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count_r == COUNT_W'(bank_total));

  // detected errors
  logic error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) error_r <= 1'b0;
    else error_r <= (|free_drop) || (|(i_alloc_take & ~o_alloc_ok));
  end

  assign o_error = error_r;

endmodule
