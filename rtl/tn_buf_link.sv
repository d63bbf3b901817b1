module tn_buf_link
  import tn_pkg::*;
#(
    parameter  int unsigned ROWS        = 4096,
    parameter  int unsigned QUEUE_DEPTH = MAX_PORTS,
    localparam int unsigned ROW_IDX_W   = $clog2(ROWS),
    localparam int unsigned QUEUE_IDX_W = $clog2(QUEUE_DEPTH),
    localparam int unsigned COUNT_IDX_W = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic [          1:0]                i_wr_valid,
    input  logic [          1:0][ROW_IDX_W-1:0] i_wr_row,
    input  logic [          1:0][   CELL_W-1:0] i_wr_next,
    input  logic                                i_rd_en,
    input  logic [ROW_IDX_W-1:0]                i_rd_row,
    output logic [   CELL_W-1:0]                o_rd_next,
    output logic                                o_overflow
);

  // write queue
  logic [QUEUE_DEPTH-1:0]                  valid_r;
  logic [QUEUE_DEPTH-1:0]                  valid_nxt;
  logic [QUEUE_DEPTH-1:0]                  live_r;
  logic [QUEUE_DEPTH-1:0]                  live_nxt;
  logic [QUEUE_DEPTH-1:0][  ROW_IDX_W-1:0] row_r;
  logic [QUEUE_DEPTH-1:0][     CELL_W-1:0] next_r;
  logic [QUEUE_IDX_W-1:0]                  head_r;
  logic [QUEUE_IDX_W-1:0]                  head_nxt;
  logic [QUEUE_IDX_W-1:0]                  tail_r;
  logic [QUEUE_IDX_W-1:0]                  tail_nxt;
  logic [COUNT_IDX_W-1:0]                  count_r;
  logic [COUNT_IDX_W-1:0]                  count_nxt;
  logic [            1:0][QUEUE_IDX_W-1:0] slot;
  logic                                    drain;

  // read bypass
  logic [QUEUE_DEPTH-1:0]                  bypass_match;
  logic                                    bypass_hit;
  logic [     CELL_W-1:0]                  bypass_next;
  logic                                    bypass_hit_r;
  logic [     CELL_W-1:0]                  bypass_next_r;
  logic                                    out_hit_r;
  logic [     CELL_W-1:0]                  out_bypass_r;
  logic                                    rd_en_r;
  logic [     CELL_W-1:0]                  ram_rdata;
  logic [     CELL_W-1:0]                  ram_rdata_r;

  assign drain   = valid_r[head_r];
  assign slot[0] = tail_r;
  assign slot[1] = tail_r + QUEUE_IDX_W'(i_wr_valid[0]);

  always_comb begin
    valid_nxt = valid_r;
    live_nxt  = live_r;
    if (drain) valid_nxt[head_r] = 1'b0;

    // a newer write to the same row hides the older one from the bypass
    for (int lane = 0; lane < 2; lane++) begin
      if (i_wr_valid[lane]) begin
        for (int e = 0; e < QUEUE_DEPTH; e++) begin
          if (valid_r[e] && row_r[e] == i_wr_row[lane]) live_nxt[e] = 1'b0;
        end
      end
    end

    if (i_wr_valid[0]) begin
      valid_nxt[slot[0]] = 1'b1;
      live_nxt[slot[0]]  = !(i_wr_valid[1] && i_wr_row[1] == i_wr_row[0]);
    end
    if (i_wr_valid[1]) begin
      valid_nxt[slot[1]] = 1'b1;
      live_nxt[slot[1]]  = 1'b1;
    end

    head_nxt = head_r + QUEUE_IDX_W'(drain);
    tail_nxt = tail_r + QUEUE_IDX_W'(i_wr_valid[0]) + QUEUE_IDX_W'(i_wr_valid[1]);
    count_nxt = count_r + COUNT_IDX_W'(i_wr_valid[0]) + COUNT_IDX_W'(i_wr_valid[1])
              - COUNT_IDX_W'(drain);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      live_r  <= '0;
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      live_r  <= live_nxt;
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  // A write that finds the queue full overwrites a waiting entry, whose link is lost.
  assign o_overflow = count_nxt > COUNT_IDX_W'(QUEUE_DEPTH);

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (i_wr_valid[lane]) begin
        row_r[slot[lane]]  <= i_wr_row[lane];
        next_r[slot[lane]] <= i_wr_next[lane];
      end
    end
  end

  // the entry drained in the read cycle still counts, because the ram returns the old word
  always_comb begin
    bypass_next = '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      bypass_match[e] = valid_r[e] && live_r[e] && row_r[e] == i_rd_row;
      if (bypass_match[e]) bypass_next = bypass_next | next_r[e];
    end
  end

  assign bypass_hit = |bypass_match;

  tn_ram_1r1w #(
      .WIDTH (CELL_W),
      .DEPTH (ROWS),
      .MASK_W(1)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_rd_en),
      .i_raddr(i_rd_row),
      .o_rdata(ram_rdata),
      .i_we   (drain),
      .i_waddr(row_r[head_r]),
      .i_wmask(1'b1),
      .i_wdata(next_r[head_r])
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r <= 1'b0;
    end else begin
      rd_en_r <= i_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      bypass_hit_r  <= bypass_hit;
      bypass_next_r <= bypass_next;
    end
    if (rd_en_r) begin
      ram_rdata_r  <= ram_rdata;
      out_hit_r    <= bypass_hit_r;
      out_bypass_r <= bypass_next_r;
    end
  end

  assign o_rd_next = out_hit_r ? out_bypass_r : ram_rdata_r;

  // assertions
  logic [COUNT_IDX_W-1:0] valid_count;

  always_comb begin
    valid_count = '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) valid_count = valid_count + COUNT_IDX_W'(valid_r[e]);
  end

  queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_nxt <= COUNT_IDX_W'(QUEUE_DEPTH));

  queue_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_count == count_r);

  queue_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r != '0) == valid_r[head_r]);

  bypass_one_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bypass_match & (bypass_match - 1'b1)) == '0);

endmodule
