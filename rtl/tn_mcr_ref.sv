module tn_mcr_ref
  import tn_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 32768
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_init_done,
    input  tn_ref_upd_t [1:0] i_ref_upd,
    output tn_ref_ret_t [1:0] o_ref_ret,
    output logic              o_underflow
);

  localparam int unsigned NUM_ROWS = NUM_CELLS / NUM_BANKS;
  localparam int unsigned ROW_BITS = $clog2(NUM_ROWS);
  localparam int unsigned NUM_WORDS = NUM_ROWS / 2;
  localparam int unsigned WORD_ADDR_W = $clog2(NUM_WORDS);

  // initialization sweep, both halves of every bank at once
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

  // updates sorted by bank
  logic [NUM_BANKS-1:0] req_valid;
  logic [NUM_BANKS-1:0][ROW_BITS-1:0] req_row;
  logic [NUM_BANKS-1:0][REF_W-1:0] req_copies;

  always_comb begin
    req_valid  = '0;
    req_row    = '0;
    req_copies = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (i_ref_upd[lane].valid && i_ref_upd[lane].tail[BANK_W-1:0] == BANK_W'(b)) begin
          req_valid[b]  = 1'b1;
          req_row[b]    = i_ref_upd[lane].tail[BANK_W+:ROW_BITS];
          req_copies[b] = i_ref_upd[lane].copies;
        end
      end
    end
  end

  // read-modify-write per bank
  logic [NUM_BANKS-1:0] bank_last;
  logic [NUM_BANKS-1:0] bank_under;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    logic                              s1_valid_r;
    logic [   ROW_BITS-1:0]            s1_row_r;
    logic [      REF_W-1:0]            s1_copies_r;
    logic                              s2_valid_r;
    logic [   ROW_BITS-1:0]            s2_row_r;
    logic [      REF_W-1:0]            s2_copies_r;
    logic [      REF_W-1:0]            s2_read_r;
    logic                              s2_fwd_new_r;
    logic                              s2_fwd_old_r;
    logic                              new_valid_r;
    logic [   ROW_BITS-1:0]            new_row_r;
    logic [      REF_W-1:0]            new_count_r;
    logic [      REF_W-1:0]            old_count_r;
    logic [            1:0][REF_W-1:0] ram_rdata;
    logic [      REF_W-1:0]            count;
    logic [      REF_W-1:0]            finished;
    logic                              under;
    logic                              last;
    logic [      REF_W-1:0]            count_wr;
    logic [            1:0]            ram_re;
    logic [            1:0]            ram_we;
    logic [WORD_ADDR_W-1:0]            ram_waddr;

    // Even and odd rows are kept in separate RAMs, so that a write-back never
    // shares a word with the read of the other count.
    for (genvar h = 0; h < 2; h++) begin : gen_half
      tn_ram_1r1w #(
          .WIDTH(REF_W),
          .DEPTH(NUM_WORDS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_re   (ram_re[h]),
          .i_raddr(req_row[b][ROW_BITS-1:1]),
          .o_rdata(ram_rdata[h]),
          .i_we   (ram_we[h]),
          .i_waddr(ram_waddr),
          .i_wmask(1'b1),
          .i_wdata(count_wr)
      );
    end

    // The read of an update misses the write-backs of the two updates before
    // it in this bank, so those are compared one stage early and forwarded.
    // The older one is written in the cycle of the read, and the RAM word
    // read then is never used.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s1_valid_r  <= 1'b0;
        s2_valid_r  <= 1'b0;
        new_valid_r <= 1'b0;
      end else begin
        s1_valid_r  <= req_valid[b];
        s2_valid_r  <= s1_valid_r;
        new_valid_r <= s2_valid_r;
      end
      s1_row_r     <= req_row[b];
      s1_copies_r  <= req_copies[b];
      s2_row_r     <= s1_row_r;
      s2_copies_r  <= s1_copies_r;
      s2_read_r    <= ram_rdata[s1_row_r[0]];
      s2_fwd_new_r <= s2_valid_r && s2_row_r == s1_row_r;
      s2_fwd_old_r <= new_valid_r && new_row_r == s1_row_r;
      new_row_r    <= s2_row_r;
      new_count_r  <= count_wr;
      old_count_r  <= new_count_r;
    end

    // an update that finds its count at or above its copies clears it and
    // releases nothing
    always_comb begin
      if (s2_fwd_new_r) count = new_count_r;
      else if (s2_fwd_old_r) count = old_count_r;
      else count = s2_read_r;
      finished = count + 1'b1;
      under    = s2_valid_r && count >= s2_copies_r;
      last     = !under && finished == s2_copies_r;
      count_wr = (last || under || init_active_r) ? '0 : finished;
    end

    always_comb begin
      for (int h = 0; h < 2; h++) begin
        ram_re[h] = req_valid[b] && req_row[b][0] == 1'(h);
        ram_we[h] = init_active_r || (s2_valid_r && s2_row_r[0] == 1'(h));
      end
      ram_waddr = init_active_r ? init_word_r : s2_row_r[ROW_BITS-1:1];
    end

    assign bank_last[b]  = last;
    assign bank_under[b] = under;
  end

  assign o_underflow = |bank_under;

  // lane pipeline and answers
  tn_ref_upd_t [1:0] s1_upd_r;
  tn_ref_upd_t [1:0] s2_upd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        s1_upd_r[lane].valid  <= 1'b0;
        s2_upd_r[lane].valid  <= 1'b0;
        o_ref_ret[lane].valid <= 1'b0;
      end
    end else begin
      s1_upd_r <= i_ref_upd;
      s2_upd_r <= s1_upd_r;
      for (int lane = 0; lane < 2; lane++) o_ref_ret[lane].valid <= s2_upd_r[lane].valid;
    end
    for (int lane = 0; lane < 2; lane++) begin
      o_ref_ret[lane].last <= s2_upd_r[lane].valid && bank_last[s2_upd_r[lane].tail[BANK_W-1:0]];
      o_ref_ret[lane].rel.valid <= s2_upd_r[lane].valid
          && bank_last[s2_upd_r[lane].tail[BANK_W-1:0]];
      o_ref_ret[lane].rel.head <= s2_upd_r[lane].head;
      o_ref_ret[lane].rel.cells <= s2_upd_r[lane].cells;
      o_ref_ret[lane].rel.port <= s2_upd_r[lane].port;
      o_ref_ret[lane].rel.pg <= s2_upd_r[lane].pg;
    end
  end

  // update checks
  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ref_upd[lane].valid || init_done_r);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_ref_upd[lane].valid || i_ref_upd[lane].copies >= REF_W'(2));
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_ref_upd[0].valid && i_ref_upd[1].valid)
      || i_ref_upd[0].tail[BANK_W-1:0] != i_ref_upd[1].tail[BANK_W-1:0]);

  // a count never reaches the packet's copies before its update
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_under == '0);

endmodule
