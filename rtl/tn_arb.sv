module tn_arb #(
    parameter  int unsigned NUM_REQ = 16,
    parameter  int unsigned NUM_GNT = 2,
    parameter  bit          GNT_REG = 1'b0,
    localparam int unsigned IDX_W   = $clog2(NUM_REQ)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic [NUM_GNT-1:0][NUM_REQ-1:0] i_req,
    input  logic [NUM_REQ-1:0]              i_req_cell = '0,
    input  logic [NUM_REQ-1:0]              i_req_last = '0,
    input  logic [NUM_GNT-1:0]              i_cell_ok = '1,
    input  logic                            i_last_ok = 1'b1,
    output logic [NUM_GNT-1:0][NUM_REQ-1:0] o_gnt,
    output logic [NUM_GNT-1:0]              o_gnt_valid,
    output logic [NUM_GNT-1:0][  IDX_W-1:0] o_gnt_idx
);

  localparam int unsigned NUM_ROWS = 2 * NUM_REQ - 1;
  localparam int unsigned GRANT_BOUND = (NUM_REQ + NUM_GNT - 1) / NUM_GNT;
  localparam int unsigned WAIT_W = $clog2(GRANT_BOUND + 1);
  localparam int unsigned DIST_W = $clog2(NUM_REQ + 1);

  logic [IDX_W-1:0] first_r;
  logic [IDX_W-1:0] first_nxt;

  logic [NUM_GNT-1:0][NUM_REQ-1:0] col_req;
  logic [NUM_GNT-1:0][NUM_REQ-1:0] gnt;
  logic [NUM_GNT-1:0] gnt_valid;
  logic [NUM_GNT-1:0][IDX_W-1:0] gnt_idx;
  logic [NUM_GNT-1:0][NUM_REQ-1:0] gnt_r;
  logic [NUM_GNT-1:0] gnt_valid_r;
  logic [NUM_GNT-1:0][IDX_W-1:0] gnt_idx_r;
  logic [NUM_REQ-1:0] held;

  logic [NUM_ROWS-1:0] row_active;
  logic [NUM_GNT-1:0][NUM_ROWS-1:0] row_req;
  logic [NUM_GNT-1:0][NUM_ROWS-1:0] row_gnt;
  logic [NUM_GNT-1:0][NUM_ROWS:0] vfs;
  logic [NUM_REQ-1:0] hfs[NUM_GNT+1];
  logic [NUM_ROWS-1:0] row_any_gnt;

  // request qualification
  // With registered grants a requester granted in the last cycle is left out,
  // because its request register still shows the cell about to be popped.
  always_comb begin
    held = '0;
    for (int g = 0; g < NUM_GNT; g++) held = held | (gnt_r[g] & {NUM_REQ{GNT_REG}});
    for (int g = 0; g < NUM_GNT; g++) begin
      col_req[g] = i_req[g] & ~held & (~i_req_cell | {NUM_REQ{i_cell_ok[g]}})
          & (~i_req_last | {NUM_REQ{i_last_ok}});
    end
  end

  // unrolled ring
  // Row k stands for requester k mod NUM_REQ. Exactly one copy of each
  // requester is active, starting at the first-priority row, which replaces
  // the ring closure of the original board without a combinational loop.
  always_comb begin
    for (int k = 0; k < NUM_ROWS; k++) begin
      if (k < NUM_REQ) row_active[k] = (IDX_W'(k) >= first_r);
      else row_active[k] = (IDX_W'(k - NUM_REQ) < first_r);
    end
    for (int g = 0; g < NUM_GNT; g++) begin
      for (int k = 0; k < NUM_ROWS; k++) begin
        row_req[g][k] = col_req[g][k%NUM_REQ] & row_active[k];
      end
    end
  end

  // decision board
  assign hfs[0] = '1;

  for (genvar g = 0; g < NUM_GNT; g++) begin : gen_column
    always_comb begin
      vfs[g][0] = 1'b1;
      for (int k = 0; k < NUM_ROWS; k++) begin
        row_gnt[g][k] = vfs[g][k] & hfs[g][k%NUM_REQ] & row_req[g][k];
        vfs[g][k+1]   = vfs[g][k] & ~row_gnt[g][k];
      end
    end

    always_comb begin
      for (int r = 0; r < NUM_REQ; r++) begin
        gnt[g][r] = row_gnt[g][r];
        if (r + NUM_REQ < NUM_ROWS) gnt[g][r] = gnt[g][r] | row_gnt[g][r+NUM_REQ];
      end
    end

    assign hfs[g+1] = hfs[g] & ~gnt[g];
  end

  always_comb begin
    for (int g = 0; g < NUM_GNT; g++) begin
      gnt_valid[g] = |gnt[g];
      gnt_idx[g]   = '0;
      for (int r = 0; r < NUM_REQ; r++) begin
        if (gnt[g][r]) gnt_idx[g] = gnt_idx[g] | IDX_W'(r);
      end
    end
  end

  // grant registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gnt_r       <= '0;
      gnt_valid_r <= '0;
      gnt_idx_r   <= '0;
    end else begin
      gnt_r       <= gnt;
      gnt_valid_r <= gnt_valid;
      gnt_idx_r   <= gnt_idx;
    end
  end

  assign o_gnt       = GNT_REG ? gnt_r : gnt;
  assign o_gnt_valid = GNT_REG ? gnt_valid_r : gnt_valid;
  assign o_gnt_idx   = GNT_REG ? gnt_idx_r : gnt_idx;

  // first priority after the last grant
  always_comb begin
    row_any_gnt = '0;
    for (int g = 0; g < NUM_GNT; g++) row_any_gnt = row_any_gnt | row_gnt[g];
    first_nxt = first_r;
    for (int k = 0; k < NUM_ROWS; k++) begin
      if (row_any_gnt[k]) first_nxt = IDX_W'((k + 1) % NUM_REQ);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) first_r <= '0;
    else first_r <= first_nxt;
  end

  // grant bound check
  // A requester that asks for every column and loses sees every column won
  // by a row ahead of it, so its distance from the first row shrinks by at
  // least NUM_GNT per lost cycle.
  logic [NUM_REQ-1:0] asks_all;
  logic [NUM_REQ-1:0] granted;
  logic [NUM_REQ-1:0][WAIT_W-1:0] wait_r;
  logic [NUM_REQ-1:0][WAIT_W-1:0] wait_nxt;
  logic [NUM_REQ-1:0][DIST_W-1:0] distance;
  logic [NUM_GNT-1:0][NUM_REQ-1:0] granted_before;

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      asks_all[r] = 1'b1;
      granted[r]  = 1'b0;
      for (int g = 0; g < NUM_GNT; g++) begin
        granted_before[g][r] = granted[r];
        asks_all[r] = asks_all[r] & col_req[g][r];
        granted[r] = granted[r] | gnt[g][r];
      end
      wait_nxt[r] = (asks_all[r] && !granted[r]) ? wait_r[r] + WAIT_W'(1) : '0;
      distance[r] = (IDX_W'(r) >= first_r) ? DIST_W'(IDX_W'(r) - first_r)
          : DIST_W'(NUM_REQ + r) - DIST_W'(first_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wait_r <= '0;
    else wait_r <= wait_nxt;
  end

  for (genvar g = 0; g < NUM_GNT; g++) begin : gen_column_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (gnt[g] & (gnt[g] - 1'b1)) == '0);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (gnt[g] & ~col_req[g]) == '0);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (gnt[g] & i_req_cell) == '0 || i_cell_ok[g]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (gnt[g] & i_req_last) == '0 || i_last_ok);
    for (genvar r = 0; r < NUM_REQ; r++) begin : gen_cell_checks
      // work conservation
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !col_req[g][r] || gnt_valid[g] || granted_before[g][r]);
    end
  end

  for (genvar r = 0; r < NUM_REQ; r++) begin : gen_row_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(held[r] && granted[r]));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[r] < WAIT_W'(GRANT_BOUND));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wait_r[r] == '0 || 32'(distance[r]) + 32'(wait_r[r]) * NUM_GNT < NUM_REQ);
  end

  for (genvar g = 0; g < NUM_GNT; g++) begin : gen_pair_checks
    for (genvar h = g + 1; h < NUM_GNT; h++) begin : gen_pair
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (gnt[g] & gnt[h]) == '0);
    end
  end

endmodule
