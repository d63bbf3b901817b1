module tn_qm_bank #(
    parameter  int unsigned ROWS  = 4096,
    parameter  int unsigned WIDTH = 75,
    parameter  int unsigned DEPTH = 16,
    parameter  int unsigned SEQ_W = 6,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic [      3:0]            i_push,
    input  logic [      3:0][ROW_W-1:0] i_push_row,
    input  logic [      3:0][WIDTH-1:0] i_push_data,
    output logic [CNT_W-1:0]            o_count,
    output logic [SEQ_W-1:0]            o_push_seq,
    output logic [SEQ_W-1:0]            o_write_seq,
    input  logic                        i_re,
    input  logic [ROW_W-1:0]            i_raddr,
    output logic [WIDTH-1:0]            o_rdata
);
  localparam int unsigned ITEM_W = ROW_W + WIDTH;

  logic [      3:0][ITEM_W-1:0] push_item;
  logic [      0:0][ITEM_W-1:0] head;
  logic [CNT_W-1:0]             count;
  logic                         write;
  logic [SEQ_W-1:0]             push_seq_r;
  logic [SEQ_W-1:0]             push_seq_nxt;
  logic [SEQ_W-1:0]             write_seq_r;
  logic [SEQ_W-1:0]             write_seq_nxt;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      push_item[k] = {i_push_row[k], i_push_data[k]};
    end
  end

  tn_qm_fifo #(
      .WIDTH (ITEM_W),
      .DEPTH (DEPTH),
      .PUSH_N(4),
      .POP_N (1)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_push),
      .i_push_data(push_item),
      .i_pop_cnt  (write),
      .o_count    (count),
      .o_head     (head)
  );

  assign write = (count != '0);

  // a bank RAM is 64 macros at full size, so its read address is registered
  // in the wrapper first
  tn_ram_1r1w #(
      .WIDTH  (WIDTH),
      .DEPTH  (ROWS),
      .MASK_W (1),
      .LATENCY(2)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(o_rdata),
      .i_we   (write),
      .i_waddr(head[0][ITEM_W-1-:ROW_W]),
      .i_wmask(1'b1),
      .i_wdata(head[0][WIDTH-1:0])
  );

  // write ordering counters
  always_comb begin
    push_seq_nxt = push_seq_r;
    for (int k = 0; k < 4; k++) begin
      if (i_push[k]) push_seq_nxt = push_seq_nxt + SEQ_W'(1);
    end
    write_seq_nxt = write_seq_r + SEQ_W'(write);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_seq_r  <= '0;
      write_seq_r <= '0;
    end else begin
      push_seq_r  <= push_seq_nxt;
      write_seq_r <= write_seq_nxt;
    end
  end

  assign o_count     = count;
  assign o_push_seq  = push_seq_nxt;
  assign o_write_seq = write_seq_r;

  a_seq_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    SEQ_W'(push_seq_r - write_seq_r) <= SEQ_W'(DEPTH));
endmodule
