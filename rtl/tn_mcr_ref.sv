module tn_mcr_ref
  import tn_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 32768
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_init_done,
    input  tn_ref_upd_t [1:0] i_ref_upd,
    output tn_ref_ret_t [1:0] o_ref_ret
);

  localparam int unsigned NUM_ROWS = NUM_CELLS / NUM_BANKS;
  localparam int unsigned ROW_BITS = $clog2(NUM_ROWS);
  localparam int unsigned NUM_WORDS = NUM_ROWS / 2;
  localparam int unsigned WORD_ADDR_W = $clog2(NUM_WORDS);
  localparam int unsigned WORD_W = 2 * REF_W;

  // initialization sweep, two counts per word in every bank
  logic init_active_r;
  logic init_active_nxt;
  logic init_done_r;
  logic init_done_nxt;
  logic [WORD_ADDR_W-1:0] init_word_r;
  logic [WORD_ADDR_W-1:0] init_word_nxt;

  always_comb begin
    init_word_nxt   = init_word_r;
    init_active_nxt = init_active_r;
    init_done_nxt   = init_done_r;
    if (init_active_r) begin
      init_word_nxt = init_word_r + 1'b1;
      if (init_word_r == WORD_ADDR_W'(NUM_WORDS - 1)) begin
        init_active_nxt = 1'b0;
        init_done_nxt   = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_active_r <= 1'b1;
      init_done_r   <= 1'b0;
      init_word_r   <= '0;
    end else begin
      init_active_r <= init_active_nxt;
      init_done_r   <= init_done_nxt;
      init_word_r   <= init_word_nxt;
    end
  end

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
  logic [NUM_BANKS-1:0] bank_check;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    logic                   s1_valid_r;
    logic [   ROW_BITS-1:0] s1_row_r;
    logic [      REF_W-1:0] s1_copies_r;
    logic                   s2_valid_r;
    logic [   ROW_BITS-1:0] s2_row_r;
    logic [      REF_W-1:0] s2_copies_r;
    logic [     WORD_W-1:0] s2_word_r;
    logic                   s2_fwd_new_r;
    logic                   s2_fwd_old_r;
    logic                   new_valid_r;
    logic [   ROW_BITS-1:0] new_row_r;
    logic [      REF_W-1:0] new_count_r;
    logic [      REF_W-1:0] old_count_r;
    logic [     WORD_W-1:0] ram_rdata;
    logic [      REF_W-1:0] count;
    logic [      REF_W-1:0] finished;
    logic                   last;
    logic [      REF_W-1:0] count_wr;
    logic                   ram_we;
    logic [WORD_ADDR_W-1:0] ram_waddr;
    logic [            1:0] ram_wmask;

    tn_ram_1r1w #(
        .WIDTH (WORD_W),
        .DEPTH (NUM_WORDS),
        .MASK_W(2)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (req_valid[b]),
        .i_raddr(req_row[b][ROW_BITS-1:1]),
        .o_rdata(ram_rdata),
        .i_we   (ram_we),
        .i_waddr(ram_waddr),
        .i_wmask(ram_wmask),
        .i_wdata({count_wr, count_wr})
    );

    // The read of an update misses the write-backs of the two updates before
    // it in this bank, so those are compared one stage early and forwarded.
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
      s2_word_r    <= ram_rdata;
      s2_fwd_new_r <= s2_valid_r && s2_row_r == s1_row_r;
      s2_fwd_old_r <= new_valid_r && new_row_r == s1_row_r;
      new_row_r    <= s2_row_r;
      new_count_r  <= count_wr;
      old_count_r  <= new_count_r;
    end

    always_comb begin
      if (s2_fwd_new_r) count = new_count_r;
      else if (s2_fwd_old_r) count = old_count_r;
      else count = s2_row_r[0] ? s2_word_r[REF_W+:REF_W] : s2_word_r[0+:REF_W];
      finished = count + 1'b1;
      last     = finished == s2_copies_r;
      count_wr = (last || init_active_r) ? '0 : finished;
    end

    assign ram_we = init_active_r || s2_valid_r;
    assign ram_waddr = init_active_r ? init_word_r : s2_row_r[ROW_BITS-1:1];
    assign ram_wmask = init_active_r ? 2'b11 : (s2_row_r[0] ? 2'b10 : 2'b01);
    assign bank_last[b] = last;
    assign bank_check[b] = !s2_valid_r || count < s2_copies_r;
  end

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &bank_check);

endmodule
