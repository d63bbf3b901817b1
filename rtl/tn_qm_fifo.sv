module tn_qm_fifo #(
    parameter  int unsigned WIDTH     = 64,
    parameter  int unsigned DEPTH     = 16,
    parameter  int unsigned PUSH_N    = 4,
    parameter  int unsigned POP_N     = 4,
    localparam int unsigned CNT_W     = $clog2(DEPTH + 1),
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
  // Entries are dealt round robin over one single-push ring per lane, so that
  // no storage slot needs a multiplexer over the push lanes.
  localparam int unsigned LANES = (PUSH_N > POP_N) ? PUSH_N : POP_N;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned RING_DEPTH = DEPTH / LANES;
  localparam int unsigned RING_PTR_W = $clog2(RING_DEPTH);

  if ((1 << LANE_W) != LANES || RING_DEPTH < 2 || RING_DEPTH * LANES != DEPTH) begin : g_bad_depth
    $error("DEPTH must be a power of two of at least two entries per lane");
  end

  logic [ LANES-1:0][RING_DEPTH-1:0][WIDTH-1:0] ring_r;
  logic [ LANES-1:0][RING_PTR_W-1:0]            ring_wr_r;
  logic [ LANES-1:0][RING_PTR_W-1:0]            ring_rd_r;
  logic [ LANES-1:0]                            ring_push;
  logic [ LANES-1:0][     WIDTH-1:0]            ring_data;
  logic [ LANES-1:0]                            ring_pop;
  logic [ LANES-1:0][     WIDTH-1:0]            ring_head;
  logic [LANE_W-1:0]                            wr_lane_r;
  logic [LANE_W-1:0]                            wr_lane_nxt;
  logic [LANE_W-1:0]                            rd_lane_r;
  logic [LANE_W-1:0]                            rd_lane_nxt;
  logic [ CNT_W-1:0]                            count_r;
  logic [ CNT_W-1:0]                            count_nxt;
  logic [ CNT_W-1:0]                            push_cnt;
  logic [PUSH_N-1:0][    LANE_W-1:0]            push_lane;

  // lane of every push
  always_comb begin
    logic [LANE_W-1:0] at;
    at = wr_lane_r;
    push_cnt = '0;
    for (int k = 0; k < PUSH_N; k++) begin
      push_lane[k] = at;
      if (i_push[k]) begin
        at = at + LANE_W'(1);
        push_cnt = push_cnt + CNT_W'(1);
      end
    end
    wr_lane_nxt = at;
  end

  // push crossbar
  always_comb begin
    for (int r = 0; r < LANES; r++) begin
      ring_push[r] = 1'b0;
      ring_data[r] = i_push_data[PUSH_N-1];
      for (int k = PUSH_N - 1; k >= 0; k--) begin
        if (i_push[k] && push_lane[k] == LANE_W'(r)) begin
          ring_push[r] = 1'b1;
          ring_data[r] = i_push_data[k];
        end
      end
    end
  end

  // pops and heads
  always_comb begin
    for (int r = 0; r < LANES; r++) begin
      ring_pop[r]  = 32'(LANE_W'(LANE_W'(r) - rd_lane_r)) < 32'(i_pop_cnt);
      ring_head[r] = ring_r[r][ring_rd_r[r]];
    end
    for (int k = 0; k < POP_N; k++) begin
      o_head[k] = ring_head[rd_lane_r+LANE_W'(k)];
    end
    rd_lane_nxt = rd_lane_r + LANE_W'(i_pop_cnt);
    count_nxt   = count_r + push_cnt - CNT_W'(i_pop_cnt);
  end

  assign o_count = count_r;

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < LANES; r++) begin
      if (ring_push[r]) ring_r[r][ring_wr_r[r]] <= ring_data[r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_wr_r <= '0;
      ring_rd_r <= '0;
      wr_lane_r <= '0;
      rd_lane_r <= '0;
      count_r   <= '0;
    end else begin
      for (int r = 0; r < LANES; r++) begin
        ring_wr_r[r] <= ring_wr_r[r] + RING_PTR_W'(ring_push[r]);
        ring_rd_r[r] <= ring_rd_r[r] + RING_PTR_W'(ring_pop[r]);
      end
      wr_lane_r <= wr_lane_nxt;
      rd_lane_r <= rd_lane_nxt;
      count_r   <= count_nxt;
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) + 32'(push_cnt) - 32'(i_pop_cnt) <= DEPTH);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_pop_cnt) <= 32'(count_r));
endmodule
