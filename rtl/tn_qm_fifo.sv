module tn_qm_fifo #(
    parameter  int unsigned WIDTH    = 64,
    parameter  int unsigned DEPTH    = 16,
    parameter  int unsigned PUSH_N   = 4,
    parameter  int unsigned POP_N    = 4,
    localparam int unsigned PTR_W    = $clog2(DEPTH),
    localparam int unsigned CNT_W    = $clog2(DEPTH + 1),
    localparam int unsigned POP_CNT_W = $clog2(POP_N + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic [   PUSH_N-1:0]            i_push,
    input  logic [   PUSH_N-1:0][WIDTH-1:0] i_push_data,
    input  logic [POP_CNT_W-1:0]            i_pop_cnt,
    output logic [    CNT_W-1:0]            o_count,
    output logic [    POP_N-1:0][WIDTH-1:0] o_head
);
  logic [DEPTH-1:0][WIDTH-1:0] slot_r;
  logic [DEPTH-1:0][WIDTH-1:0] slot_nxt;
  logic [PTR_W-1:0]            wr_ptr_r;
  logic [PTR_W-1:0]            wr_ptr_nxt;
  logic [PTR_W-1:0]            rd_ptr_r;
  logic [PTR_W-1:0]            rd_ptr_nxt;
  logic [CNT_W-1:0]            count_r;
  logic [CNT_W-1:0]            count_nxt;
  logic [CNT_W-1:0]            push_cnt;

  // compacting write
  always_comb begin
    logic [PTR_W-1:0] at;
    slot_nxt = slot_r;
    push_cnt = '0;
    at = wr_ptr_r;
    for (int k = 0; k < PUSH_N; k++) begin
      if (i_push[k]) begin
        slot_nxt[at] = i_push_data[k];
        at = at + PTR_W'(1);
        push_cnt = push_cnt + CNT_W'(1);
      end
    end
    wr_ptr_nxt = at;
    rd_ptr_nxt = rd_ptr_r + PTR_W'(i_pop_cnt);
    count_nxt  = count_r + push_cnt - CNT_W'(i_pop_cnt);
  end

  always_comb begin
    for (int k = 0; k < POP_N; k++) begin
      o_head[k] = slot_r[rd_ptr_r+PTR_W'(k)];
    end
  end

  assign o_count = count_r;

  always_ff @(posedge i_clk) begin
    slot_r <= slot_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) + 32'(push_cnt) - 32'(i_pop_cnt) <= DEPTH);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_pop_cnt) <= 32'(count_r));
endmodule
