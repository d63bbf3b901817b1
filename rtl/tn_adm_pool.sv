module tn_adm_pool
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CELLS   = 32768,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_LANES   = 2,
    localparam int unsigned FREE_W      = COUNT_W + 2,
    localparam int unsigned POOL_N      = 3 * NUM_PORTS + 1
) (
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    input  logic        [  COUNT_W-1:0]                               i_desc_used,
    input  logic signed [   FREE_W-1:0]                               i_pool_thr,
    // slack stage
    input  logic        [NUM_LANES-1:0][NUM_PORTS-1:0]                i_look_copies,
    input  logic        [NUM_LANES-1:0][NUM_PORTS-1:0]                i_look_lossless,
    // lookup and decision results and dequeues, registered in every slice
    input  logic        [NUM_LANES-1:0][NUM_PORTS-1:0]                i_lookup_copies,
    input  logic        [NUM_LANES-1:0]                               i_decision_admit,
    input  logic        [NUM_LANES-1:0][NUM_PORTS-1:0]                i_decision_copies,
    input  logic        [NUM_LANES-1:0]                               i_deq_valid,
    output logic        [NUM_LANES-1:0][   POOL_N-1:0]                o_short,
    output logic        [NUM_PORTS-1:0][NUM_LANES-1:0][NUM_PORTS-1:0] o_decided
);

  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned DESC_CAP = NUM_CELLS - NUM_QUEUES;
  localparam int unsigned ALPHA_VAL_W = COUNT_W + ALPHA_MAX - ALPHA_ONE;
  localparam int unsigned SLACK_W = ALPHA_VAL_W + 4;
  localparam int unsigned SHIFT_N = 3 * NUM_PORTS + NUM_LANES + 1;
  localparam int unsigned SHIFT_W = $clog2(SHIFT_N);
  localparam int unsigned POOL_EARLY_N = POOL_N + SHIFT_N - 1;
  localparam int unsigned SLICE_W = 8;
  localparam int unsigned NUM_SLICES = (POOL_N + SLICE_W - 1) / SLICE_W;

  typedef logic [NUM_PORTS-1:0] port_mask_t;

  logic signed [  SLACK_W-1:0]                   room_cap_r;
  logic signed [  SLACK_W-1:0]                   room_thr_r;
  logic        [NUM_LANES-1:0][POOL_EARLY_N-1:0] early;
  logic        [NUM_LANES-1:0][      POOL_N-1:0] short_nxt;
  logic        [NUM_LANES-1:0][      POOL_N-1:0] short_r;
  logic        [  SHIFT_W-1:0]                   last_updates;

  // pool room after this cycle's updates, offset by NUM_LANES so that the shift is never negative
  // The updates are taken from the last slice, whose shift drives the fewest results. They carry
  // an offset of NUM_LANES of their own.
  always_ff @(posedge i_clk) begin
    room_cap_r <= $signed(
        SLACK_W'(DESC_CAP + 2 * NUM_LANES)
    ) - $signed(
        SLACK_W'(i_desc_used)
    ) - $signed(
        SLACK_W'(last_updates)
    );
    room_thr_r <= SLACK_W'(i_pool_thr) + $signed(
        SLACK_W'(2 * NUM_LANES)
    ) - $signed(
        SLACK_W'(i_desc_used)
    ) - $signed(
        SLACK_W'(last_updates)
    );
  end

  // compares against every shift
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic signed [SLACK_W-1:0] room;

      // the reserve is open only when every copy goes to a lossless queue
      if ((i_look_copies[l] & ~i_look_lossless[l]) == '0) begin
        room = room_cap_r;
      end else begin
        room = room_thr_r;
      end
      for (int j = 0; j < POOL_EARLY_N; j++) begin
        early[l][j] = room < $signed(SLACK_W'(j));
      end
    end
  end

  // shift by the copies decided meanwhile
  // The shift would drive every compare and arrives late, so each slice of eight results
  // counts it from register copies of its own, shared by the two lanes. The copies are marked
  // keep because Yosys merges registers with the same input.
  for (genvar g = 0; g < NUM_SLICES; g++) begin : g_slice
    localparam int unsigned FIRST = g * SLICE_W;
    localparam int unsigned WIDTH = FIRST + SLICE_W > POOL_N ? POOL_N - FIRST : SLICE_W;
    localparam int unsigned WINDOW = WIDTH + SHIFT_N - 1;

    logic       [NUM_LANES-1:0] admit_copy;
    logic       [NUM_LANES-1:0] deq_copy;
    port_mask_t [NUM_LANES-1:0] decided_copy;
    logic       [  SHIFT_W-1:0] updates;

    for (genvar k = 0; k < NUM_LANES; k++) begin : g_update
      logic admit_r;
      logic deq_r;

      (* keep *)
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) admit_r <= 1'b0;
        else admit_r <= i_decision_admit[k];
      end

      (* keep *)
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) deq_r <= 1'b0;
        else deq_r <= i_deq_valid[k];
      end

      assign admit_copy[k] = admit_r;
      assign deq_copy[k]   = deq_r;

      for (genvar b = 0; b < NUM_PORTS; b++) begin : g_decided_bit
        logic decided_r;

        (* keep *)
        always_ff @(posedge i_clk) begin
          decided_r <= i_decision_copies[k][b];
        end

        assign decided_copy[k][b] = decided_r;
      end
    end

    always_comb begin
      updates = SHIFT_W'(NUM_LANES);
      for (int k = 0; k < NUM_LANES; k++) begin
        if (admit_copy[k])
          updates = updates + SHIFT_W'(tn_count_copies(MAX_PORTS'(decided_copy[k])));
        if (deq_copy[k]) updates = updates - 1'b1;
      end
    end

    if (g == NUM_SLICES - 1) begin : g_last
      assign last_updates = updates;
    end

    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      port_mask_t               own_copy;
      logic       [SHIFT_W-1:0] shift;

      for (genvar b = 0; b < NUM_PORTS; b++) begin : g_own_bit
        logic own_r;

        (* keep *)
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) own_r <= 1'b0;
          else own_r <= i_lookup_copies[l][b];
        end

        assign own_copy[b] = own_r;
      end

      assign shift = updates + SHIFT_W'(tn_count_copies(MAX_PORTS'(own_copy)));
      assign short_nxt[l][FIRST+:WIDTH] = WIDTH'(early[l][FIRST+:WINDOW] >> shift);
    end
  end

  always_ff @(posedge i_clk) begin
    short_r <= short_nxt;
  end

  // The slice copies of the decided masks also feed the Dpg counters of the queue blocks, two
  // or three blocks per slice, because one count for all sixteen blocks is too slow.
  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_block
    assign o_decided[e] = g_slice[e%NUM_SLICES].decided_copy;
  end

  assign o_short = short_r;

  // the shift stays inside the window of every slice
  for (genvar g = 0; g < NUM_SLICES; g++) begin : g_slice_check
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
      a_shift_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(g_slice[g].g_lane[l].shift) < SHIFT_N);
    end
  end

endmodule
