module tn_fl_bank #(
    parameter  int unsigned NUM_ROWS    = 4096,
    parameter  int unsigned CACHE_DEPTH = 6,
    localparam int unsigned ROW_BITS    = $clog2(NUM_ROWS),
    localparam int unsigned NUM_WORDS   = NUM_ROWS / 2,
    localparam int unsigned WORD_ADDR_W = $clog2(NUM_WORDS),
    localparam int unsigned COUNT_BITS  = $clog2(NUM_ROWS + 1)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_init,
    input  logic [WORD_ADDR_W-1:0]               i_init_word,
    input  logic [            1:0]               i_push,
    input  logic [            1:0][ROW_BITS-1:0] i_push_row,
    input  logic                                 i_pop,
    output logic                                 o_head_valid,
    output logic [            1:0]               o_head_next,
    output logic                                 o_two_next,
    output logic                                 o_two_now,
    output logic [   ROW_BITS-1:0]               o_head_row,
    output logic [ COUNT_BITS-1:0]               o_count,
    output logic                                 o_full,
    output logic                                 o_one_left
);

  localparam int unsigned CACHE_W = $clog2(CACHE_DEPTH + 1);
  localparam int unsigned WORD_W = 2 * ROW_BITS;

  typedef enum logic [1:0] {
    HALF_NONE = 2'b00,
    HALF_LOW  = 2'b01,
    HALF_HIGH = 2'b10,
    HALF_BOTH = 2'b11
  } half_mask_e;

  // list state
  logic [ROW_BITS-1:0] tail_r;
  logic [ROW_BITS-1:0] tail_nxt;
  logic [ROW_BITS-1:0] head_r;
  logic [ROW_BITS-1:0] head_nxt;
  logic [COUNT_BITS-1:0] stored_r;
  logic [COUNT_BITS-1:0] stored_nxt;
  logic hold_valid_r;
  logic hold_valid_nxt;
  logic [ROW_BITS-1:0] hold_row_r;
  logic [ROW_BITS-1:0] hold_row_nxt;
  logic [COUNT_BITS-1:0] count_r;
  logic [COUNT_BITS-1:0] count_nxt;
  logic [COUNT_BITS-1:0] count_kept;
  logic full_r;
  logic one_left_r;
  logic [1:0] full_after;
  logic [1:0] one_left_after;

  // prefetch state
  logic read_valid_r;
  logic read_two_r;
  logic read_high_r;
  logic fetch_valid_r;
  logic fetch_two_r;
  logic fetch_high_r;
  logic [WORD_W-1:0] fetch_word_r;
  logic [CACHE_DEPTH-1:0][ROW_BITS-1:0] cache_row_r;
  logic [CACHE_DEPTH-1:0][ROW_BITS-1:0] cache_row_nxt;
  logic [CACHE_W-1:0] cache_count_r;
  logic [CACHE_W-1:0] cache_count_nxt;

  // ram ports
  logic ram_we;
  logic [WORD_ADDR_W-1:0] ram_waddr;
  half_mask_e ram_wmask;
  logic [WORD_W-1:0] ram_wdata;
  logic ram_re;
  logic [WORD_ADDR_W-1:0] ram_raddr;
  logic [WORD_W-1:0] ram_rdata;

  logic [1:0] push_count;
  logic [1:0] entry_count;
  logic [2:0][ROW_BITS-1:0] entry_row;
  logic [1:0] written;
  logic read_two;
  logic [1:0] read_amount;
  logic [CACHE_W:0] occupancy;
  logic [1:0][CACHE_W-1:0] cache_base;
  logic [1:0][CACHE_DEPTH-1:0][ROW_BITS-1:0] cache_row_after;
  logic [1:0][CACHE_W-1:0] cache_count_after;
  logic [ROW_BITS-1:0] fetch_first;
  logic [1:0][CACHE_W:0] rows_ahead;
  logic [ROW_BITS-1:0] fetch_second;

  // pushes behind the held entry
  always_comb begin
    push_count   = 2'(i_push[0]) + 2'(i_push[1]);
    entry_count  = push_count + 2'(hold_valid_r);
    entry_row[2] = i_push_row[1];
    if (hold_valid_r) begin
      entry_row[0] = hold_row_r;
      entry_row[1] = i_push[0] ? i_push_row[0] : i_push_row[1];
    end else begin
      entry_row[0] = i_push[0] ? i_push_row[0] : i_push_row[1];
      entry_row[1] = i_push_row[1];
    end
  end

  // ram write
  // An odd tail takes one entry into the high half and holds the next one,
  // because the second entry belongs to the following word. A held entry
  // leaves the tail even, so at most three entries are ever pending.
  always_comb begin
    ram_we = 1'b0;
    ram_waddr = tail_r[ROW_BITS-1:1];
    ram_wmask = HALF_NONE;
    ram_wdata = {entry_row[1], entry_row[0]};
    written = '0;
    hold_valid_nxt = 1'b0;
    hold_row_nxt = hold_row_r;
    if (i_init) begin
      ram_we = 1'b1;
      ram_waddr = i_init_word;
      ram_wmask = HALF_BOTH;
      ram_wdata = {i_init_word, 1'b1, i_init_word, 1'b0};
      written = 2'd2;
    end else if (!tail_r[0]) begin
      ram_we = (entry_count != '0);
      ram_wmask = half_mask_e'({entry_count >= 2'd2, entry_count >= 2'd1});
      written = (entry_count == 2'd3) ? 2'd2 : entry_count;
      hold_valid_nxt = (entry_count == 2'd3);
      hold_row_nxt = entry_row[2];
    end else begin
      ram_we = (entry_count != '0);
      ram_wmask = (entry_count != '0) ? HALF_HIGH : HALF_NONE;
      ram_wdata = {entry_row[0], entry_row[0]};
      written = {1'b0, entry_count != '0};
      hold_valid_nxt = (entry_count == 2'd2);
      hold_row_nxt = entry_row[1];
    end
  end

  // prefetch read
  // A read of the tail word while a row is written into it waits one cycle,
  // because the RAM does not define the word it returns then. This happens
  // only with one row stored and an odd tail.
  always_comb begin
    occupancy = (CACHE_W + 1)'(cache_count_r)
        + (CACHE_W + 1)'(read_valid_r) + (CACHE_W + 1)'(read_valid_r & read_two_r)
        + (CACHE_W + 1)'(fetch_valid_r) + (CACHE_W + 1)'(fetch_valid_r & fetch_two_r);
    ram_re = !i_init && (stored_r != '0) && (occupancy <= (CACHE_W + 1)'(CACHE_DEPTH - 2))
        && !(ram_we && ram_waddr == head_r[ROW_BITS-1:1]);
    ram_raddr = head_r[ROW_BITS-1:1];
    read_two = !head_r[0] && (stored_r >= COUNT_BITS'(2));
    read_amount = ram_re ? (read_two ? 2'd2 : 2'd1) : 2'd0;
  end

  always_comb begin
    tail_nxt   = tail_r + ROW_BITS'(written);
    head_nxt   = head_r + ROW_BITS'(read_amount);
    stored_nxt = stored_r + COUNT_BITS'(written) - COUNT_BITS'(read_amount);
    count_kept = count_r + COUNT_BITS'(push_count);
    count_nxt  = i_pop ? count_kept - COUNT_BITS'(1) : count_kept;
    for (int pop = 0; pop < 2; pop++) begin
      full_after[pop] = count_kept == COUNT_BITS'(NUM_ROWS + pop);
      one_left_after[pop] = count_kept + 1'b1 == COUNT_BITS'(NUM_ROWS + pop);
    end
  end

  // pointer cache
  // The next state is built for both values of the late pop, which then picks one.
  always_comb begin
    fetch_first  = fetch_high_r ? fetch_word_r[ROW_BITS+:ROW_BITS] : fetch_word_r[0+:ROW_BITS];
    fetch_second = fetch_word_r[ROW_BITS+:ROW_BITS];
    for (int pop = 0; pop < 2; pop++) begin
      cache_base[pop] = cache_count_r - CACHE_W'(pop);
      cache_row_after[pop] = cache_row_r;
      if (pop == 1) begin
        for (int k = 0; k < CACHE_DEPTH - 1; k++) cache_row_after[pop][k] = cache_row_r[k+1];
      end
      for (int k = 0; k < CACHE_DEPTH; k++) begin
        if (fetch_valid_r && cache_base[pop] == CACHE_W'(k)) begin
          cache_row_after[pop][k] = fetch_first;
          if (fetch_two_r && k + 1 < CACHE_DEPTH) cache_row_after[pop][k+1] = fetch_second;
        end
      end
      cache_count_after[pop] = cache_base[pop] + CACHE_W'(fetch_valid_r)
          + CACHE_W'(fetch_valid_r & fetch_two_r);
    end
    cache_row_nxt   = cache_row_after[i_pop];
    cache_count_nxt = cache_count_after[i_pop];
  end

  // rows the cache holds in the next cycle plus the rows fetched into it then
  always_comb begin
    for (int pop = 0; pop < 2; pop++) begin
      rows_ahead[pop] = (CACHE_W + 1)'(cache_count_after[pop]) + (CACHE_W + 1)'(read_valid_r)
          + (CACHE_W + 1)'(read_valid_r & read_two_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
      head_r <= '0;
      stored_r <= '0;
      hold_valid_r <= 1'b0;
      count_r <= COUNT_BITS'(NUM_ROWS);
      full_r <= 1'b1;
      one_left_r <= 1'b0;
      read_valid_r <= 1'b0;
      read_two_r <= 1'b0;
      read_high_r <= 1'b0;
      fetch_valid_r <= 1'b0;
      fetch_two_r <= 1'b0;
      fetch_high_r <= 1'b0;
      cache_count_r <= '0;
    end else begin
      tail_r <= tail_nxt;
      head_r <= head_nxt;
      stored_r <= stored_nxt;
      hold_valid_r <= hold_valid_nxt;
      count_r <= count_nxt;
      full_r <= full_after[i_pop];
      one_left_r <= one_left_after[i_pop];
      read_valid_r <= ram_re;
      read_two_r <= read_two;
      read_high_r <= head_r[0];
      fetch_valid_r <= read_valid_r;
      fetch_two_r <= read_two_r;
      fetch_high_r <= read_high_r;
      cache_count_r <= cache_count_nxt;
    end
  end

  // data registers
  always_ff @(posedge i_clk) begin
    hold_row_r  <= hold_row_nxt;
    cache_row_r <= cache_row_nxt;
    if (read_valid_r) fetch_word_r <= ram_rdata;
  end

  tn_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (NUM_WORDS),
      .MASK_W(2)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wmask(ram_wmask),
      .i_wdata(ram_wdata)
  );

  assign o_head_valid = (cache_count_r != '0);
  assign o_head_next[0] = (cache_count_after[0] != '0);
  assign o_head_next[1] = (cache_count_after[1] != '0);
  assign o_two_next = rows_ahead[i_pop] >= (CACHE_W + 1)'(2);
  assign o_two_now = (CACHE_W + 1)'(cache_count_r) + (CACHE_W + 1)'(fetch_valid_r)
      + (CACHE_W + 1)'(fetch_valid_r & fetch_two_r) >= (CACHE_W + 1)'(2);
  assign o_head_row = cache_row_r[0];
  assign o_count = count_r;

  // The full flags are registered beside the count rather than compared from
  // it, so a value written into them from a testbench lasts one cycle.
  assign o_full = full_r;
  assign o_one_left = one_left_r;

  // list invariants
  logic [COUNT_BITS-1:0] held_total;

  assign held_total = stored_r + COUNT_BITS'(hold_valid_r)
      + COUNT_BITS'(read_valid_r) + COUNT_BITS'(read_valid_r & read_two_r)
      + COUNT_BITS'(fetch_valid_r) + COUNT_BITS'(fetch_valid_r & fetch_two_r)
      + COUNT_BITS'(cache_count_r);

`ifdef FORMAL
  // left out of simulation, where a testbench may write the flags
  always_comb begin
    if (i_rst_n) begin
      assert (full_r == (count_r == COUNT_BITS'(NUM_ROWS)));
      assert (one_left_r == (count_r == COUNT_BITS'(NUM_ROWS - 1)));
    end
  end
`endif

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || o_head_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_total <= count_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init || i_push == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_BITS'(NUM_ROWS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_r <= COUNT_BITS'(NUM_ROWS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cache_count_r <= CACHE_W'(CACHE_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      occupancy <= (CACHE_W + 1)'(CACHE_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hold_valid_r || !tail_r[0]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_two_r || !read_high_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ram_re && ram_we && ram_raddr == ram_waddr));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ROW_BITS'(tail_r - head_r) == ROW_BITS'(stored_r));

endmodule
