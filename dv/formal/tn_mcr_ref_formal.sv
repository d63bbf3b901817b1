module tn_mcr_ref_formal
  import tn_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 64,
    parameter int unsigned NUM_PORTS = 4
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic        [1:0][CELL_W-1:0] i_watch,
    input  logic        [1:0][ REF_W-1:0] i_watch_copies,
    input  tn_ref_upd_t [1:0]             i_ref_upd,
    output tn_ref_ret_t [1:0]             o_ref_ret
);

  localparam int unsigned NUM_ROWS = NUM_CELLS / NUM_BANKS;
  localparam int unsigned ROW_BITS = $clog2(NUM_ROWS);
  localparam int unsigned LATENCY = 3;

  logic init_done;
  logic underflow;

  tn_mcr_ref #(
      .NUM_CELLS(NUM_CELLS)
  ) u_ref (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(init_done),
      .i_ref_upd  (i_ref_upd),
      .o_ref_ret  (o_ref_ret),
      .o_underflow(underflow)
  );

  // start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // two watched packets own every update
  logic [1:0][CELL_W-1:0] watch_r;
  logic [1:0][REF_W-1:0] watch_copies_r;
  logic [1:0][1:0] hit;
  logic [1:0][REF_W-1:0] issued_r;
  logic [1:0][REF_W-1:0] issued_nxt;
  logic [1:0][REF_W-1:0] answered_r;
  logic [1:0][REF_W-1:0] answered_nxt;
  logic [LATENCY-1:0][1:0] delay_valid_r;
  logic [LATENCY-1:0][1:0][CELL_W-1:0] delay_tail_r;
  logic [1:0][1:0] answer_hit;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      for (int lane = 0; lane < 2; lane++) begin
        hit[w][lane] = i_ref_upd[lane].valid && i_ref_upd[lane].tail == i_watch[w];
        answer_hit[w][lane] = delay_valid_r[LATENCY-1][lane]
            && delay_tail_r[LATENCY-1][lane] == watch_r[w];
      end
      issued_nxt[w] = issued_r[w] + REF_W'(hit[w][0]) + REF_W'(hit[w][1]);
      if (issued_nxt[w] == watch_copies_r[w]) issued_nxt[w] = '0;
      answered_nxt[w] = answered_r[w];
      for (int lane = 0; lane < 2; lane++) begin
        if (answer_hit[w][lane]) begin
          answered_nxt[w] = answered_nxt[w] + 1'b1;
          if (answered_nxt[w] == watch_copies_r[w]) answered_nxt[w] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    watch_r        <= i_watch;
    watch_copies_r <= i_watch_copies;
    if (!i_rst_n) begin
      issued_r      <= '0;
      answered_r    <= '0;
      delay_valid_r <= '0;
    end else begin
      issued_r      <= issued_nxt;
      answered_r    <= answered_nxt;
      delay_valid_r <= {delay_valid_r[LATENCY-2:0], i_ref_upd[1].valid, i_ref_upd[0].valid};
    end
    delay_tail_r <= {delay_tail_r[LATENCY-2:0], i_ref_upd[1].tail, i_ref_upd[0].tail};
  end

  // legal environment
`ifdef FORMAL
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) begin
      assume (i_watch == watch_r);
      assume (i_watch_copies == watch_copies_r);
    end
    for (int w = 0; w < 2; w++) begin
      assume (i_watch[w][CELL_W-1:BANK_W+ROW_BITS] == '0);
      assume (i_watch_copies[w] >= REF_W'(2) && i_watch_copies[w] <= REF_W'(NUM_PORTS));
    end
    assume (i_watch[0] != i_watch[1]);
    for (int lane = 0; lane < 2; lane++) begin
      if (i_ref_upd[lane].valid) begin
        assume (i_rst_n && init_done);
        assume (hit[0][lane] || hit[1][lane]);
        assume (!hit[0][lane] || i_ref_upd[lane].copies == i_watch_copies[0]);
        assume (!hit[1][lane] || i_ref_upd[lane].copies == i_watch_copies[1]);
      end
    end
    if (i_ref_upd[0].valid && i_ref_upd[1].valid) begin
      assume (i_ref_upd[0].tail[BANK_W-1:0] != i_ref_upd[1].tail[BANK_W-1:0]);
    end
  end
`endif

  // the answer that completes a watched packet is the one after its last copy
  for (genvar w = 0; w < 2; w++) begin : gen_watch
    for (genvar lane = 0; lane < 2; lane++) begin : gen_lane
      logic [REF_W-1:0] answered_before;

      assign answered_before = (lane == 1 && answer_hit[w][0]) ?
          ((answered_r[w] + 1'b1 == watch_copies_r[w]) ? '0 : answered_r[w] + 1'b1) : answered_r[w];

      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !answer_hit[w][lane] || o_ref_ret[lane].last == (answered_before + 1'b1 == watch_copies_r[w]));
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane_answer
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ref_ret[lane].valid == delay_valid_r[LATENCY-1][lane]);
  end


`ifdef FORMAL
  // answers one stage past the monitor pipeline, for the forwarded old count
  logic [1:0] old_valid_r;
  logic [1:0][CELL_W-1:0] old_tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) old_valid_r <= '0;
    else old_valid_r <= delay_valid_r[LATENCY-1];
    old_tail_r <= delay_tail_r[LATENCY-1];
  end

  // stages 0 to 2 are the monitor pipeline, stage 3 the old stage
  logic [3:0][1:0] stage_valid;
  logic [3:0][1:0][CELL_W-1:0] stage_tail;

  always_comb begin
    for (int k = 0; k < LATENCY; k++) begin
      stage_valid[k] = delay_valid_r[k];
      stage_tail[k]  = delay_tail_r[k];
    end
    stage_valid[3] = old_valid_r;
    stage_tail[3]  = old_tail_r;
  end

  // a count after every update the RAM has seen, kept modulo the copies
  logic [1:0][REF_W-1:0] stored;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      stored[w] = answered_r[w];
      for (int lane = 0; lane < 2; lane++) begin
        if (answer_hit[w][lane]) begin
          stored[w] = stored[w] + 1'b1;
          if (stored[w] == watch_copies_r[w]) stored[w] = '0;
        end
      end
    end
  end

  // induction strengthening
  always_comb begin
    if (started_r && i_rst_n) begin
      assert (u_ref.init_done_r == !u_ref.init_active_r);
      for (int w = 0; w < 2; w++) assert (answered_r[w] < watch_copies_r[w]);
      if (u_ref.init_active_r) begin
        assert (stage_valid == '0);
        assert (answered_r == '0);
      end
      for (int k = 0; k < 4; k++) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (stage_valid[k][lane])
            assert (stage_tail[k][lane] == watch_r[0] || stage_tail[k][lane] == watch_r[1]);
        end
        if (stage_valid[k][0] && stage_valid[k][1])
          assert (stage_tail[k][0][BANK_W-1:0] != stage_tail[k][1][BANK_W-1:0]);
      end
      for (int lane = 0; lane < 2; lane++) begin
        assert (o_ref_ret[lane].valid == stage_valid[2][lane]);
        for (int w = 0; w < 2; w++) begin
          if (answer_hit[w][lane]) assert (o_ref_ret[lane].last == (stored[w] == '0));
        end
        assert (u_ref.s1_upd_r[lane].valid == stage_valid[0][lane]);
        assert (u_ref.s2_upd_r[lane].valid == stage_valid[1][lane]);
        if (stage_valid[0][lane]) assert (u_ref.s1_upd_r[lane].tail == stage_tail[0][lane]);
        if (stage_valid[1][lane]) assert (u_ref.s2_upd_r[lane].tail == stage_tail[1][lane]);
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank_state
    logic [3:0] valid;
    logic [3:0][ROW_BITS-1:0] row;
    logic [3:0][REF_W-1:0] copies;
    logic [3:0][REF_W-1:0] held;
    logic [1:0][REF_W-1:0] watch_held;
    logic [REF_W-1:0] read_half;

    // the update of every stage in this bank and the count the RAM holds for its row
    always_comb begin
      for (int k = 0; k < 4; k++) begin
        valid[k]  = 1'b0;
        row[k]    = '0;
        copies[k] = '0;
        for (int lane = 0; lane < 2; lane++) begin
          if (stage_valid[k][lane] && stage_tail[k][lane][BANK_W-1:0] == BANK_W'(b)) begin
            valid[k]  = 1'b1;
            row[k]    = stage_tail[k][lane][BANK_W+:ROW_BITS];
            copies[k] = (stage_tail[k][lane] == watch_r[0]) ? watch_copies_r[0] : watch_copies_r[1];
          end
        end
        held[k] = row[k][0] ? u_ref.gen_bank[b].gen_half[1].u_ram.mem[row[k][ROW_BITS-1:1]]
            : u_ref.gen_bank[b].gen_half[0].u_ram.mem[row[k][ROW_BITS-1:1]];
      end
      for (int w = 0; w < 2; w++) begin
        watch_held[w] = watch_r[w][BANK_W]
            ? u_ref.gen_bank[b].gen_half[1].u_ram.mem[watch_r[w][BANK_W+1+:ROW_BITS-1]]
            : u_ref.gen_bank[b].gen_half[0].u_ram.mem[watch_r[w][BANK_W+1+:ROW_BITS-1]];
      end
      read_half = u_ref.gen_bank[b].ram_rdata[u_ref.gen_bank[b].s1_row_r[0]];
    end

    always_comb begin
      if (started_r && i_rst_n) begin
        // bank pipeline follows the lanes
        assert (u_ref.gen_bank[b].s1_valid_r == valid[0]);
        assert (u_ref.gen_bank[b].s2_valid_r == valid[1]);
        assert (u_ref.gen_bank[b].new_valid_r == valid[2]);
        if (valid[0]) begin
          assert (u_ref.gen_bank[b].s1_row_r == row[0]);
          assert (u_ref.gen_bank[b].s1_copies_r == copies[0]);
        end
        if (valid[1]) begin
          assert (u_ref.gen_bank[b].s2_row_r == row[1]);
          assert (u_ref.gen_bank[b].s2_copies_r == copies[1]);
          assert (u_ref.gen_bank[b].s2_fwd_new_r == (valid[2] && row[2] == row[1]));
          assert (u_ref.gen_bank[b].s2_fwd_old_r == (valid[3] && row[3] == row[1]));
        end
        if (valid[2]) assert (u_ref.gen_bank[b].new_row_r == row[2]);

        // every copy of a count agrees with the RAM unless a later write passed it
        if (valid[0] && !(valid[2] && row[2] == row[0])) assert (read_half == held[0]);
        if (valid[1] && !(valid[2] && row[2] == row[1]) && !(valid[3] && row[3] == row[1]))
          assert (u_ref.gen_bank[b].s2_read_r == held[1]);
        if (valid[2]) assert (u_ref.gen_bank[b].new_count_r == held[2]);
        if (valid[3] && !(valid[2] && row[2] == row[3]))
          assert (u_ref.gen_bank[b].old_count_r == held[3]);

        // the RAM holds every answered update of a watched count
        for (int w = 0; w < 2; w++) begin
          if (watch_r[w][BANK_W-1:0] == BANK_W'(b)) begin
            if (u_ref.init_active_r) begin
              if (watch_r[w][BANK_W+1+:ROW_BITS-1] < u_ref.init_word_r) assert (watch_held[w] == '0);
            end else begin
              assert (watch_held[w] == stored[w]);
            end
          end
        end
      end
    end
  end
`endif

endmodule
