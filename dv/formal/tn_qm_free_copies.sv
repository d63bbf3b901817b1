module tn_qm_free_copies #(
    parameter  int unsigned NUM_CELLS = 16,
    parameter  bit          CHECKED   = 1'b1,
    localparam int unsigned SLOT_W    = $clog2(NUM_CELLS),
    localparam int unsigned STRIPES   = 4,
    localparam int unsigned LINES     = NUM_CELLS / STRIPES,
    localparam int unsigned LINE_W    = $clog2(LINES)
) (
    input  logic                                         i_check,
    input  logic [  STRIPES-1:0][ LINES-1:0][SLOT_W-1:0] i_mem,
    input  logic [  STRIPES-1:0][LINE_W-1:0]             i_wr_ptr,
    input  logic [  STRIPES-1:0][LINE_W-1:0]             i_rd_ptr,
    input  logic [  STRIPES-1:0][  LINE_W:0]             i_stored,
    input  logic [  STRIPES-1:0]                         i_fresh,
    input  logic [  STRIPES-1:0]                         i_fetch,
    input  logic [  STRIPES-1:0]                         i_fetch_fresh,
    input  logic [  STRIPES-1:0][LINE_W-1:0]             i_fetch_row,
    input  logic [  STRIPES-1:0][SLOT_W-1:0]             i_ram_rdata,
    input  logic [  STRIPES-1:0][       3:0][SLOT_W-1:0] i_cache,
    input  logic [  STRIPES-1:0][       1:0]             i_cache_wr,
    input  logic [  STRIPES-1:0][       1:0]             i_cache_rd,
    input  logic [  STRIPES-1:0][       2:0]             i_cache_cnt,
    input  logic [  STRIPES-1:0]                         i_put,
    input  logic [  STRIPES-1:0][SLOT_W-1:0]             i_put_slot,
    input  logic [          1:0]                         i_take_ptr,
    input  logic [          1:0]                         i_free_ptr,
    output logic [NUM_CELLS-1:0][       5:0]             o_copies,
    output logic                                         o_ok
);

  // copies of every slot
  always_comb begin
    logic [LINE_W-1:0] offset;
    logic [1:0] at;
    logic listed;
    for (int c = 0; c < NUM_CELLS; c++) begin
      o_copies[c] = '0;
      for (int s = 0; s < STRIPES; s++) begin
        for (int r = 0; r < LINES; r++) begin
          offset = LINE_W'(r) - i_rd_ptr[s];
          if (i_fresh[s]) begin
            if (LINE_W'(r) >= i_rd_ptr[s] && r * STRIPES + s == c) o_copies[c]++;
            listed = LINE_W'(r) < i_wr_ptr[s];
          end else begin
            listed = (LINE_W + 1)'(offset) < i_stored[s];
          end
          if (listed && i_mem[s][r] == SLOT_W'(c)) o_copies[c]++;
        end
        if (i_fetch[s]) begin
          if (i_fetch_fresh[s]) begin
            if ({i_fetch_row[s], 2'(s)} == SLOT_W'(c)) o_copies[c]++;
          end else begin
            if (i_ram_rdata[s] == SLOT_W'(c)) o_copies[c]++;
          end
        end
        for (int i = 0; i < 4; i++) begin
          at = i_cache_rd[s] + 2'(i);
          if (3'(i) < i_cache_cnt[s] && i_cache[s][at] == SLOT_W'(c)) o_copies[c]++;
        end
        if (i_put[s] && i_put_slot[s] == SLOT_W'(c)) o_copies[c]++;
      end
    end
  end

  // stripe pointers and levels
  always_comb begin
    logic [LINE_W-1:0] span;
    logic [1:0] behind;
    logic [3:0] level;
    logic [3:0] base;
    o_ok = 1'b1;
    base = '0;
    for (int s = 0; s < STRIPES; s++) begin
      span = i_wr_ptr[s] - i_rd_ptr[s];
      if (i_fresh[s]) begin
        o_ok = o_ok && i_rd_ptr[s] != '0 && i_wr_ptr[s] <= i_rd_ptr[s];
        o_ok = o_ok && 32'(i_stored[s]) == LINES - 32'(i_rd_ptr[s]) + 32'(i_wr_ptr[s]);
      end else begin
        o_ok = o_ok && 32'(i_stored[s]) <= LINES && LINE_W'(i_stored[s]) == span;
      end
      o_ok = o_ok && 32'(i_cache_cnt[s]) + 32'(i_fetch[s]) <= 4;
      o_ok = o_ok && 2'(i_cache_wr[s] - i_cache_rd[s]) == 2'(i_cache_cnt[s]);

      // a stripe never holds more than its rows, so a free never lands on a listed row
      o_ok = o_ok && 32'(i_stored[s]) + 32'(i_cache_cnt[s]) + 32'(i_fetch[s])
          + 32'(i_put[s]) <= LINES;
      if (i_fresh[s] && i_put[s]) o_ok = o_ok && i_wr_ptr[s] < i_rd_ptr[s];

      // the last frees sit in the stripes just before the free pointer
      behind = i_free_ptr - 2'(s);
      if (i_put[s]) begin
        o_ok = o_ok && (behind == 2'd1 || behind == 2'd2);
        if (behind == 2'd2) o_ok = o_ok && i_put[i_free_ptr-2'd1];
      end

      // frees and allocations rotate over the stripes, so the stripes stay level
      level = 4'(i_stored[s]) + 4'(i_cache_cnt[s]) + 4'(i_fetch[s]) + 4'(i_put[s])
          + 4'(2'(s) < i_take_ptr) - 4'(2'(s) < i_free_ptr);
      if (s == 0) base = level;
      else o_ok = o_ok && level == base;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_check && CHECKED) assert (o_ok);
  end
`endif

endmodule
