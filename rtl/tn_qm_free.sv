module tn_qm_free
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_CELLS  = 32768,
    parameter  int unsigned NUM_QUEUES = 128,
    localparam int unsigned SLOT_W     = $clog2(NUM_CELLS)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    output logic                   o_init_done,
    output logic [3:0]             o_slot_ok,
    output logic [3:0][SLOT_W-1:0] o_slot,
    input  logic [2:0]             i_take,
    input  logic [1:0]             i_free,
    input  logic [1:0][SLOT_W-1:0] i_free_slot,
    output logic                   o_fault
);
  localparam int unsigned STRIPES = 4;
  localparam int unsigned STRIPE_W = 2;
  localparam int unsigned LINES = NUM_CELLS / STRIPES;
  localparam int unsigned LINE_W = $clog2(LINES);
  localparam int unsigned FIRST_ROW = NUM_QUEUES / STRIPES;
  localparam int unsigned CACHE_N = 4;
  localparam int unsigned CACHE_PTR_W = 2;
  localparam int unsigned CACHE_CNT_W = 3;

  logic                                             init_done_r;
  logic [STRIPE_W-1:0]                              take_ptr_r;
  logic [STRIPE_W-1:0]                              take_ptr_nxt;
  logic [STRIPE_W-1:0]                              free_ptr_r;
  logic [STRIPE_W-1:0]                              free_ptr_nxt;

  // registered frees, one per stripe
  logic [ STRIPES-1:0]                              put_r;
  logic [ STRIPES-1:0]                              put_nxt;
  logic [ STRIPES-1:0][     SLOT_W-1:0]             put_slot_r;
  logic [ STRIPES-1:0][     SLOT_W-1:0]             put_slot_nxt;

  logic [ STRIPES-1:0][     LINE_W-1:0]             wr_ptr_r;
  logic [ STRIPES-1:0][     LINE_W-1:0]             wr_ptr_nxt;
  logic [ STRIPES-1:0][     LINE_W-1:0]             rd_ptr_r;
  logic [ STRIPES-1:0][     LINE_W-1:0]             rd_ptr_nxt;
  logic [ STRIPES-1:0][       LINE_W:0]             stored_r;
  logic [ STRIPES-1:0][       LINE_W:0]             stored_nxt;
  logic [ STRIPES-1:0]                              fetch_r;
  logic [ STRIPES-1:0]                              fetch_nxt;
  logic [ STRIPES-1:0]                              fresh_r;
  logic [ STRIPES-1:0]                              fresh_nxt;
  logic [ STRIPES-1:0]                              fetch_fresh_r;
  logic [ STRIPES-1:0]                              fetch_fresh_nxt;
  logic [ STRIPES-1:0][     LINE_W-1:0]             fetch_row_r;
  logic [ STRIPES-1:0][     LINE_W-1:0]             fetch_row_nxt;
  logic [ STRIPES-1:0][    CACHE_N-1:0][SLOT_W-1:0] cache_r;
  logic [ STRIPES-1:0][    CACHE_N-1:0][SLOT_W-1:0] cache_nxt;
  logic [ STRIPES-1:0][CACHE_PTR_W-1:0]             cache_wr_r;
  logic [ STRIPES-1:0][CACHE_PTR_W-1:0]             cache_wr_nxt;
  logic [ STRIPES-1:0][CACHE_PTR_W-1:0]             cache_rd_r;
  logic [ STRIPES-1:0][CACHE_PTR_W-1:0]             cache_rd_nxt;
  logic [ STRIPES-1:0][CACHE_CNT_W-1:0]             cache_cnt_r;
  logic [ STRIPES-1:0][CACHE_CNT_W-1:0]             cache_cnt_nxt;

  logic [ STRIPES-1:0]                              ram_we;
  logic [ STRIPES-1:0][     SLOT_W-1:0]             ram_wdata;
  logic [ STRIPES-1:0]                              ram_re;
  logic [ STRIPES-1:0]                              ram_rd;
  logic [ STRIPES-1:0][     SLOT_W-1:0]             ram_rdata;
  logic [ STRIPES-1:0][     SLOT_W-1:0]             fetch_slot;
  logic [ STRIPES-1:0]                              take;

  // stripe rotation
  always_comb begin
    logic [STRIPE_W-1:0] stripe;
    for (int k = 0; k < STRIPES; k++) begin
      stripe = take_ptr_r + STRIPE_W'(k);
      o_slot_ok[k] = (cache_cnt_r[stripe] != '0);
      o_slot[k] = cache_r[stripe][cache_rd_r[stripe]];
    end
  end

  always_comb begin
    logic [STRIPE_W-1:0] stripe;
    take = '0;
    for (int k = 0; k < STRIPES; k++) begin
      stripe = take_ptr_r + STRIPE_W'(k);
      if (3'(k) < i_take) take[stripe] = 1'b1;
    end
    take_ptr_nxt = take_ptr_r + STRIPE_W'(i_take);
  end

  always_comb begin
    logic [STRIPE_W-1:0] stripe;
    put_nxt = '0;
    put_slot_nxt = put_slot_r;
    stripe = free_ptr_r;
    for (int k = 0; k < 2; k++) begin
      if (i_free[k]) begin
        put_nxt[stripe] = 1'b1;
        put_slot_nxt[stripe] = i_free_slot[k];
        stripe = stripe + STRIPE_W'(1);
      end
    end
    free_ptr_nxt = stripe;
  end

  // every stripe starts full with the slots above the queues' tail slots in order, and the
  // first pass of its read pointer forms {row, stripe} instead of reading the ram. a sweep
  // writing them would overrun the initialization time
  always_comb begin
    for (int s = 0; s < STRIPES; s++) begin
      ram_we[s] = put_r[s];
      ram_wdata[s] = put_slot_r[s];
      ram_re[s] = (stored_r[s] != '0) && (32'(cache_cnt_r[s]) + 32'(fetch_r[s]) < CACHE_N);
      ram_rd[s] = ram_re[s] && !fresh_r[s];
      wr_ptr_nxt[s] = wr_ptr_r[s] + LINE_W'(ram_we[s]);
      rd_ptr_nxt[s] = rd_ptr_r[s] + LINE_W'(ram_re[s]);
      stored_nxt[s] = stored_r[s] + (LINE_W + 1)'(ram_we[s]) - (LINE_W + 1)'(ram_re[s]);
      fetch_nxt[s] = ram_re[s];
      fresh_nxt[s] = fresh_r[s] && !(ram_re[s] && (rd_ptr_r[s] == LINE_W'(LINES - 1)));
      fetch_fresh_nxt[s] = fresh_r[s];
      fetch_row_nxt[s] = rd_ptr_r[s];

      fetch_slot[s] = fetch_fresh_r[s] ? {fetch_row_r[s], STRIPE_W'(s)} : ram_rdata[s];
      cache_nxt[s] = cache_r[s];
      if (fetch_r[s]) cache_nxt[s][cache_wr_r[s]] = fetch_slot[s];
      cache_wr_nxt[s]  = cache_wr_r[s] + CACHE_PTR_W'(fetch_r[s]);
      cache_rd_nxt[s]  = cache_rd_r[s] + CACHE_PTR_W'(take[s]);
      cache_cnt_nxt[s] = cache_cnt_r[s] + CACHE_CNT_W'(fetch_r[s]) - CACHE_CNT_W'(take[s]);
    end
  end

  for (genvar s = 0; s < STRIPES; s++) begin : g_stripe
    tn_ram_1r1w #(
        .WIDTH (SLOT_W),
        .DEPTH (LINES),
        .MASK_W(1)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (ram_rd[s]),
        .i_raddr(rd_ptr_r[s]),
        .o_rdata(ram_rdata[s]),
        .i_we   (ram_we[s]),
        .i_waddr(wr_ptr_r[s]),
        .i_wmask(1'b1),
        .i_wdata(ram_wdata[s])
    );
  end

  always_ff @(posedge i_clk) begin
    cache_r     <= cache_nxt;
    put_slot_r  <= put_slot_nxt;
    fetch_row_r <= fetch_row_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r   <= 1'b0;
      take_ptr_r    <= '0;
      free_ptr_r    <= '0;
      put_r         <= '0;
      wr_ptr_r      <= '0;
      rd_ptr_r      <= {STRIPES{LINE_W'(FIRST_ROW)}};
      stored_r      <= {STRIPES{(LINE_W + 1)'(LINES - FIRST_ROW)}};
      fetch_r       <= '0;
      fresh_r       <= '1;
      fetch_fresh_r <= '0;
      cache_wr_r    <= '0;
      cache_rd_r    <= '0;
      cache_cnt_r   <= '0;
    end else begin
      init_done_r   <= 1'b1;
      take_ptr_r    <= take_ptr_nxt;
      free_ptr_r    <= free_ptr_nxt;
      put_r         <= put_nxt;
      wr_ptr_r      <= wr_ptr_nxt;
      rd_ptr_r      <= rd_ptr_nxt;
      stored_r      <= stored_nxt;
      fetch_r       <= fetch_nxt;
      fresh_r       <= fresh_nxt;
      fetch_fresh_r <= fetch_fresh_nxt;
      cache_wr_r    <= cache_wr_nxt;
      cache_rd_r    <= cache_rd_nxt;
      cache_cnt_r   <= cache_cnt_nxt;
    end
  end

  assign o_init_done = init_done_r;

  // overflow or underflow of a stripe
  logic [STRIPES-1:0] stripe_overflow;
  logic [STRIPES-1:0] stripe_underflow;

  always_comb begin
    for (int s = 0; s < STRIPES; s++) begin
      stripe_overflow[s]  = 32'(stored_r[s]) + 32'(cache_cnt_r[s]) + 32'(fetch_r[s]) > LINES;
      stripe_underflow[s] = take[s] && cache_cnt_r[s] == '0;
    end
  end

  assign o_fault = (stripe_overflow != '0) || (stripe_underflow != '0);

  for (genvar s = 0; s < STRIPES; s++) begin : g_check
    a_take_cached :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(3'(s) < i_take) || o_slot_ok[s]);

    a_stripe_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(stored_r[s]) + 32'(cache_cnt_r[s]) + 32'(fetch_r[s]) <= LINES);

    a_fresh_row_unwritten :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(fresh_r[s] && ram_we[s]) || (wr_ptr_r[s] < rd_ptr_r[s]));
  end
endmodule
