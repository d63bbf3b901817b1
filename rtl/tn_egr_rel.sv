module tn_egr_rel
  import tn_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 64,
    parameter int unsigned LANE_CHAINS = 8,
    parameter int unsigned FREE_DEPTH  = 16
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  tn_rel_t     [1:0] i_rel,
    output logic              o_rel_ready,
    input  tn_rel_t     [1:0] i_egr_rel,
    input  logic        [1:0] i_upd,
    input  tn_ref_ret_t [1:0] i_ref_ret,
    output logic              o_egr_room,
    output tn_lnk_req_t [1:0] o_lnk_req,
    input  logic        [1:0] i_lnk_gnt,
    input  tn_lnk_ret_t [1:0] i_lnk_ret,
    output tn_free_t    [1:0] o_free,
    input  logic        [1:0] i_free_pop,
    output logic              o_orphan
);

  localparam int unsigned QUEUE_IDX_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // two lanes may arrive in the cycle ready falls, then PKT_SKID more
  localparam int unsigned READY_LIMIT = QUEUE_DEPTH - PKT_SKID - 4;

  // egress chains and answers owed stop PKT_SKID entries short of the ready limit,
  // so a flush never holds o_rel_ready low by itself
  localparam int unsigned EGR_LIMIT = READY_LIMIT - PKT_SKID;

  // picks of the cycle the room is seen and of the one before it are not counted yet
  localparam int unsigned EGR_SLACK = 4;

  tn_rel_t [QUEUE_DEPTH-1:0] queue_r;
  tn_rel_t [QUEUE_DEPTH-1:0] queue_nxt;
  logic [QUEUE_IDX_W-1:0] queue_wr_r;
  logic [QUEUE_IDX_W-1:0] queue_wr_nxt;
  logic [QUEUE_IDX_W-1:0] queue_rd_r;
  logic [QUEUE_IDX_W-1:0] queue_rd_nxt;
  logic [QUEUE_COUNT_W-1:0] queue_count_r;
  logic [QUEUE_COUNT_W-1:0] queue_count_nxt;
  logic [QUEUE_COUNT_W-1:0] owed_r;
  logic [QUEUE_COUNT_W-1:0] owed_nxt;
  logic [QUEUE_COUNT_W:0] total_nxt;
  logic ready_r;
  logic ready_nxt;
  logic room_r;
  logic room_nxt;
  tn_rel_t [5:0] arrival;
  logic [1:0] answer_ok;
  logic [1:0] lane_orphan;

  logic [1:0] lane_load;
  tn_rel_t [1:0] lane_rel;
  logic [1:0] lane_ready;

  always_comb begin
    queue_nxt       = queue_r;
    queue_wr_nxt    = queue_wr_r;
    queue_rd_nxt    = queue_rd_r;
    queue_count_nxt = queue_count_r;
    owed_nxt        = owed_r;

    // dispatch up to two chains to lanes with a free walker
    lane_load[0]    = queue_count_r != '0 && lane_ready[0];
    lane_rel[0]     = queue_r[queue_rd_r];
    lane_load[1]    = lane_ready[1] && queue_count_r > QUEUE_COUNT_W'(lane_load[0]);
    lane_rel[1]     = queue_r[queue_rd_r+QUEUE_IDX_W'(lane_load[0])];
    for (int l = 0; l < 2; l++) begin
      if (lane_load[l]) begin
        queue_rd_nxt    = queue_rd_nxt + 1'b1;
        queue_count_nxt = queue_count_nxt - 1'b1;
      end
    end

    // answers beyond the updates in flight have no owner and are dropped
    answer_ok[0] = i_ref_ret[0].valid && owed_r != '0;
    answer_ok[1] = i_ref_ret[1].valid && owed_r > QUEUE_COUNT_W'(answer_ok[0]);

    // dropped packets, discarded copies and last copies of shared packets
    arrival[0]   = i_rel[0];
    arrival[1]   = i_rel[1];
    arrival[2]   = i_egr_rel[0];
    arrival[3]   = i_egr_rel[1];
    for (int l = 0; l < 2; l++) begin
      arrival[4+l]       = i_ref_ret[l].rel;
      arrival[4+l].valid = answer_ok[l] && i_ref_ret[l].last;
    end
    for (int k = 0; k < 6; k++) begin
      if (arrival[k].valid) begin
        queue_nxt[queue_wr_nxt] = arrival[k];
        queue_wr_nxt            = queue_wr_nxt + 1'b1;
        queue_count_nxt         = queue_count_nxt + 1'b1;
      end
    end

    // every update in flight keeps an entry for the chain its answer may bring
    for (int l = 0; l < 2; l++) begin
      if (i_upd[l]) owed_nxt = owed_nxt + 1'b1;
      if (answer_ok[l]) owed_nxt = owed_nxt - 1'b1;
    end

    total_nxt = (QUEUE_COUNT_W + 1)'(queue_count_nxt) + (QUEUE_COUNT_W + 1)'(owed_nxt);
    ready_nxt = total_nxt <= (QUEUE_COUNT_W + 1)'(READY_LIMIT);
    room_nxt  = total_nxt + (QUEUE_COUNT_W + 1)'(EGR_SLACK) <= (QUEUE_COUNT_W + 1)'(EGR_LIMIT);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r    <= '0;
      queue_rd_r    <= '0;
      queue_count_r <= '0;
      owed_r        <= '0;
      ready_r       <= 1'b0;
      room_r        <= 1'b0;
    end else begin
      queue_wr_r    <= queue_wr_nxt;
      queue_rd_r    <= queue_rd_nxt;
      queue_count_r <= queue_count_nxt;
      owed_r        <= owed_nxt;
      ready_r       <= ready_nxt;
      room_r        <= room_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  for (genvar l = 0; l < 2; l++) begin : g_lane
    tn_egr_rel_lane #(
        .CHAINS    (LANE_CHAINS),
        .FREE_DEPTH(FREE_DEPTH)
    ) u_lane (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_load      (lane_load[l]),
        .i_load_rel  (lane_rel[l]),
        .o_load_ready(lane_ready[l]),
        .o_lnk_req   (o_lnk_req[l]),
        .i_lnk_gnt   (i_lnk_gnt[l]),
        .i_lnk_ret   (i_lnk_ret[l]),
        .o_free      (o_free[l]),
        .i_free_pop  (i_free_pop[l]),
        .o_orphan    (lane_orphan[l])
    );
  end

  assign o_orphan    = |lane_orphan || (i_ref_ret[0].valid && !answer_ok[0])
      || (i_ref_ret[1].valid && !answer_ok[1]);

  assign o_rel_ready = ready_r;
  assign o_egr_room = room_r;

  // checks
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(queue_count_r) + 32'(owed_r) + 32'(i_rel[0].valid) + 32'(i_rel[1].valid)
    + 32'(i_egr_rel[0].valid) + 32'(i_egr_rel[1].valid) + 32'(i_upd[0]) + 32'(i_upd[1])
    <= QUEUE_DEPTH);

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count_r) <= QUEUE_DEPTH);

endmodule
