module tn_fl_formal
  import tn_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 64
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic     [   CELL_W-1:0]             i_watch,
    output logic                                 o_init_done,
    input  logic     [NUM_BANKS-1:0]             i_bank_free,
    input  logic     [NUM_BANKS-1:0]             i_bank_free_next,
    output logic     [          1:0]             o_alloc_sure,
    output logic     [          1:0]             o_alloc_ok,
    output logic     [          1:0][CELL_W-1:0] o_alloc_cell,
    input  logic     [          1:0]             i_alloc_take,
    input  tn_free_t [          1:0]             i_free,
    output logic     [  COUNT_W-1:0]             o_free_count
);

  localparam int unsigned NUM_ROWS = NUM_CELLS / NUM_BANKS;
  localparam int unsigned ROW_BITS = $clog2(NUM_ROWS);
  localparam int unsigned OUT_W = $clog2(NUM_ROWS + 1);

  logic fl_error;
  logic error_seen_r;

  tn_fl #(
      .NUM_CELLS(NUM_CELLS)
  ) u_fl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_init_done     (o_init_done),
      .i_bank_free     (i_bank_free),
      .i_bank_free_next(i_bank_free_next),
      .o_alloc_sure    (o_alloc_sure),
      .o_alloc_ok      (o_alloc_ok),
      .o_alloc_cell    (o_alloc_cell),
      .i_alloc_take    (i_alloc_take),
      .i_free          (i_free),
      .o_free_count    (o_free_count),
      .o_error         (fl_error)
  );

  // start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // write-free banks announced one cycle ahead
  logic [NUM_BANKS-1:0] bank_free_next_r;

  always_ff @(posedge i_clk) bank_free_next_r <= i_bank_free_next;

  // watched cell
  logic [CELL_W-1:0] watch_r;
  logic watch_out_r;
  logic [1:0] watch_taken;
  logic [1:0] watch_freed;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      watch_taken[lane] = i_alloc_take[lane] && o_alloc_cell[lane] == i_watch;
      watch_freed[lane] = i_free[lane].valid && i_free[lane].addr == i_watch;
    end
  end

  always_ff @(posedge i_clk) begin
    watch_r <= i_watch;
    if (!i_rst_n) watch_out_r <= 1'b0;
    else if (|watch_taken) watch_out_r <= 1'b1;
    else if (|watch_freed) watch_out_r <= 1'b0;
  end

  // cells outstanding per bank
  logic [NUM_BANKS-1:0][OUT_W-1:0] out_r;
  logic [NUM_BANKS-1:0][1:0] bank_taken;
  logic [NUM_BANKS-1:0][1:0] bank_freed;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_taken[b] = '0;
      bank_freed[b] = '0;
      for (int lane = 0; lane < 2; lane++) begin
        bank_taken[b] = bank_taken[b]
            + 2'(i_alloc_take[lane] && o_alloc_cell[lane][BANK_W-1:0] == BANK_W'(b));
        bank_freed[b] = bank_freed[b]
            + 2'(i_free[lane].valid && i_free[lane].addr[BANK_W-1:0] == BANK_W'(b));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n) out_r[b] <= '0;
      else out_r[b] <= out_r[b] + OUT_W'(bank_taken[b]) - OUT_W'(bank_freed[b]);
    end
  end

  // cells handed out, counted at the ports
  logic [COUNT_W-1:0] handed_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) handed_out_r <= '0;
    else
      handed_out_r <= handed_out_r + COUNT_W'(i_alloc_take[0]) + COUNT_W'(i_alloc_take[1])
        - COUNT_W'(i_free[0].valid) - COUNT_W'(i_free[1].valid);
  end

  // legal environment
`ifdef FORMAL
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) assume (i_watch == watch_r);
    if (started_r) assume (i_bank_free == bank_free_next_r);
    assume (i_watch[CELL_W-1:BANK_W+ROW_BITS] == '0);
    for (int lane = 0; lane < 2; lane++) begin
      assume (!i_alloc_take[lane] || o_alloc_ok[lane]);
      assume (!i_free[lane].valid || i_free[lane].addr[CELL_W-1:BANK_W+ROW_BITS] == '0);
    end
    if (i_rst_n) begin
      assume (!(watch_freed[0] && watch_freed[1]));
      assume (!(|watch_freed) || watch_out_r);
      for (int b = 0; b < NUM_BANKS; b++) assume (OUT_W'(bank_freed[b]) <= out_r[b]);
    end
  end
`endif

  // a cell is handed out again only after it was freed
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(watch_out_r && |watch_taken));

  // free count conservation, in simulation until a unit test injects a fault
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) error_seen_r <= 1'b0;
    else if (fl_error) error_seen_r <= 1'b1;
  end

`ifndef FORMAL
  assert property (@(posedge i_clk) disable iff (!i_rst_n || error_seen_r || fl_error)
      o_free_count + handed_out_r == COUNT_W'(NUM_CELLS));
`endif

`ifdef FORMAL
  // the bank order is a strict total order, so every pick is one-hot
  always_comb begin
    if (started_r && i_rst_n) begin
      for (int a = 0; a < NUM_BANKS; a++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (a != b) assert (u_fl.before_r[a][b] != u_fl.before_r[b][a]);
          for (int c = 0; c < NUM_BANKS; c++) begin
            if (a != b && b != c && a != c && u_fl.before_r[a][b] && u_fl.before_r[b][c])
              assert (u_fl.before_r[a][c]);
          end
        end
      end
    end
  end

  // cells handed out, summed over the banks
  logic [COUNT_W-1:0] out_total;

  always_comb begin
    out_total = '0;
    for (int b = 0; b < NUM_BANKS; b++) out_total = out_total + COUNT_W'(out_r[b]);
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (handed_out_r == out_total);
      assert (o_free_count + handed_out_r == COUNT_W'(NUM_CELLS));
    end
  end

  // copies of the watched cell held in its bank
  localparam int unsigned COUNT_BITS = $clog2(NUM_ROWS + 1);
  localparam int unsigned HITS_W = COUNT_BITS + 2;

  logic [BANK_W-1:0] watch_bank;
  logic [ROW_BITS-1:0] watch_row;
  logic [NUM_BANKS-1:0][HITS_W-1:0] hits;

  assign watch_bank = i_watch[BANK_W-1:0];
  assign watch_row  = i_watch[BANK_W+:ROW_BITS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank_hits
    logic [  ROW_BITS-1:0] offset;
    logic [2*ROW_BITS-1:0] word;

    always_comb begin
      hits[b] = '0;
      for (int e = 0; e < NUM_ROWS; e++) begin
        offset = ROW_BITS'(e) - u_fl.gen_bank[b].u_bank.head_r;
        word   = u_fl.gen_bank[b].u_bank.u_ram.mem[e/2];
        if (32'(offset) < 32'(u_fl.gen_bank[b].u_bank.stored_r)
            && word[(e%2)*ROW_BITS+:ROW_BITS] == watch_row)
          hits[b]++;
      end
      if (u_fl.gen_bank[b].u_bank.hold_valid_r && u_fl.gen_bank[b].u_bank.hold_row_r == watch_row) begin
        hits[b]++;
      end
      if (u_fl.gen_bank[b].u_bank.read_valid_r) begin
        word = u_fl.gen_bank[b].u_bank.u_ram.o_rdata;
        if (u_fl.gen_bank[b].u_bank.read_high_r) begin
          if (word[ROW_BITS+:ROW_BITS] == watch_row) hits[b]++;
        end else begin
          if (word[0+:ROW_BITS] == watch_row) hits[b]++;
          if (u_fl.gen_bank[b].u_bank.read_two_r && word[ROW_BITS+:ROW_BITS] == watch_row)
            hits[b]++;
        end
      end
      if (u_fl.gen_bank[b].u_bank.fetch_valid_r) begin
        word = u_fl.gen_bank[b].u_bank.fetch_word_r;
        if (u_fl.gen_bank[b].u_bank.fetch_high_r) begin
          if (word[ROW_BITS+:ROW_BITS] == watch_row) hits[b]++;
        end else begin
          if (word[0+:ROW_BITS] == watch_row) hits[b]++;
          if (u_fl.gen_bank[b].u_bank.fetch_two_r && word[ROW_BITS+:ROW_BITS] == watch_row)
            hits[b]++;
        end
      end
      for (int k = 0; k < u_fl.CACHE_DEPTH; k++) begin
        if (32'(k) < 32'(u_fl.gen_bank[b].u_bank.cache_count_r)
            && u_fl.gen_bank[b].u_bank.cache_row_r[k] == watch_row)
          hits[b]++;
      end
    end

    // induction strengthening
    always_comb begin
      if (started_r && i_rst_n) begin
        assert (!u_fl.offered[b] || bank_free_next_r[b]);
        assert (32'(out_r[b]) + 32'(u_fl.bank_count[b]) == NUM_ROWS);
        assert (u_fl.init_active_r || 32'(u_fl.gen_bank[b].u_bank.held_total) == 32'(u_fl.bank_count[b]));
        assert (u_fl.init_active_r == !u_fl.init_done_r);
        if (u_fl.init_active_r) begin
          assert (32'(u_fl.gen_bank[b].u_bank.stored_r) == 2 * 32'(u_fl.init_word_r));
          assert (u_fl.gen_bank[b].u_bank.head_r == '0);
          assert (u_fl.gen_bank[b].u_bank.occupancy == '0);
          assert (!u_fl.gen_bank[b].u_bank.hold_valid_r);
          for (int w = 0; w < NUM_ROWS / 2; w++) begin
            if (32'(w) < 32'(u_fl.init_word_r)) begin
              assert (u_fl.gen_bank[b].u_bank.u_ram.mem[w] == {ROW_BITS'(2 * w + 1), ROW_BITS'(2 * w)});
            end
          end
        end
        if (BANK_W'(b) == watch_bank) begin
          if (u_fl.init_active_r)
            assert (!watch_out_r);
            else assert (32'(hits[b]) + 32'(watch_out_r) == 1);
        end
      end
    end
  end
`endif

endmodule
