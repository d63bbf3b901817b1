module tn_buf
  import tn_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CELLS = 32768
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    output logic        [NUM_BANKS-1:0]                  o_wr_bank_free,
    output logic        [NUM_BANKS-1:0]                  o_wr_bank_free_next,
    input  tn_cell_wr_t [          1:0]                  i_wr,
    input  logic        [          1:0][CELL_DATA_W-1:0] i_wr_data,
    input  logic        [NUM_PORTS-1:0]                  i_rd_req,
    input  logic        [NUM_PORTS-1:0][     CELL_W-1:0] i_rd_cell,
    output logic        [NUM_PORTS-1:0]                  o_rd_gnt,
    output tn_rd_ret_t  [          1:0]                  o_rd_ret,
    output logic        [          1:0][     CELL_W-1:0] o_rd_skip,
    output logic        [          1:0][CELL_DATA_W-1:0] o_rd_data,
    input  tn_lnk_req_t [          1:0]                  i_lnk_req,
    output logic        [          1:0]                  o_lnk_gnt,
    output tn_lnk_ret_t [          1:0]                  o_lnk_ret,
    output logic                                         o_error
);

  localparam int unsigned ROWS = NUM_CELLS / NUM_BANKS;
  localparam int unsigned ROW_IDX_W = $clog2(ROWS);
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);

  // grant to ram cycle, and ram cycle to return
  localparam int unsigned RAM_STAGE = 3;
  localparam int unsigned RET_STAGE = 5;

  // a held read request is granted within this many cycles
  localparam int unsigned RD_GNT_BOUND = NUM_PORTS;

  typedef struct packed {
    logic                  valid;
    logic [PORT_IDX_W-1:0] port;
    logic [CELL_W-1:0]     addr;
  } read_stage_t;

  // only the bank bits of the address are used here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] bank_of(input logic [CELL_W-1:0] addr);
    return addr[BANK_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ROW_IDX_W-1:0] row_of(input logic [CELL_W-1:0] addr);
    return ROW_IDX_W'(addr >> BANK_W);
  endfunction

  // read scheduler
  logic        [PORT_IDX_W-1:0]                  rr_ptr_r;
  logic        [PORT_IDX_W-1:0]                  rr_ptr_nxt;
  logic        [ NUM_PORTS-1:0]                  rr_upper;
  logic        [ NUM_PORTS-1:0]                  first_gnt;
  logic        [ NUM_PORTS-1:0]                  second_gnt;
  logic        [ NUM_BANKS-1:0][  NUM_PORTS-1:0] other_req;
  logic        [ NUM_BANKS-1:0][  NUM_PORTS-1:0] other_gnt;
  logic        [ NUM_BANKS-1:0][  NUM_BANKS-1:0] other_busy;
  logic        [ NUM_BANKS-1:0]                  first_busy;
  logic        [ NUM_BANKS-1:0]                  second_busy;
  logic        [           1:0]                  gnt_valid;
  logic        [           1:0][ PORT_IDX_W-1:0] gnt_port;
  logic        [ NUM_BANKS-1:0]                  rd_bank_busy;
  logic        [ NUM_BANKS-1:0]                  wr_bank_free_r;

  // link-only grants
  logic        [           1:0][     BANK_W-1:0] lnk_bank;
  logic                                          lnk_tie;
  logic                                          lnk_prio_r;
  logic                                          lnk_prio_nxt;

  // read pipelines, stage 1 registers the grant
  read_stage_t [   RET_STAGE:1][            1:0] rd_pipe_r;
  read_stage_t [           1:0]                  rd_pipe_nxt;
  read_stage_t [   RET_STAGE:1][            1:0] lnk_pipe_r;
  read_stage_t [           1:0]                  lnk_pipe_nxt;

  // write lanes
  tn_cell_wr_t [           1:0]                  wr_r;
  logic        [           1:0][CELL_DATA_W-1:0] wr_data_r;

  // bank requests, chosen a cycle ahead of the ram cycle
  logic        [ NUM_BANKS-1:0]                  bank_rd_nxt;
  logic        [ NUM_BANKS-1:0][  ROW_IDX_W-1:0] bank_rd_row_nxt;
  logic        [ NUM_BANKS-1:0]                  bank_wr_nxt;
  logic        [ NUM_BANKS-1:0]                  bank_wr_lane_nxt;
  logic        [ NUM_BANKS-1:0][  ROW_IDX_W-1:0] bank_wr_row_nxt;

  // banks
  logic        [ NUM_BANKS-1:0]                  bank_rd_r;
  logic        [ NUM_BANKS-1:0]                  bank_rd_late_r;
  logic        [ NUM_BANKS-1:0][  ROW_IDX_W-1:0] bank_rd_row_r;
  logic        [ NUM_BANKS-1:0]                  bank_wr_r;
  logic        [ NUM_BANKS-1:0]                  bank_wr_lane_r;
  logic        [ NUM_BANKS-1:0][CELL_DATA_W-1:0] bank_rdata_r;
  logic        [ NUM_BANKS-1:0][            1:0] link_wr;
  logic        [           1:0][  ROW_IDX_W-1:0] link_wr_row;
  logic        [ NUM_BANKS-1:0][     CELL_W-1:0] link_next;
  logic        [ NUM_BANKS-1:0]                  copy_rd;
  logic        [ NUM_BANKS-1:0][  ROW_IDX_W-1:0] copy_rd_row;
  logic        [ NUM_BANKS-1:0][     CELL_W-1:0] copy_next;
  logic        [ NUM_BANKS-1:0][            1:0] skip_wr;
  logic        [           1:0][  ROW_IDX_W-1:0] skip_wr_row;
  logic        [ NUM_BANKS-1:0][     CELL_W-1:0] skip_next;
  logic        [ NUM_BANKS-1:0][            2:0] queue_overflow;

  // last two cells written by each ingress port, for the skip links
  logic        [ NUM_PORTS-1:0][     CELL_W-1:0] last_cell_r;
  logic        [ NUM_PORTS-1:0][     CELL_W-1:0] last_prev_r;
  logic        [ NUM_PORTS-1:0]                  last_prev_ok_r;
  logic        [           1:0]                  skip_valid;
  logic        [           1:0][     CELL_W-1:0] skip_cell;

  // first grant: first requester at or after the pointer
  always_comb begin
    rr_upper = '0;
    for (int p = 0; p < NUM_PORTS; p++) rr_upper[p] = PORT_IDX_W'(p) >= rr_ptr_r;
  end

  function automatic logic [NUM_PORTS-1:0] rotate_first(input logic [NUM_PORTS-1:0] req,
                                                        input logic [NUM_PORTS-1:0] upper);
    logic [NUM_PORTS-1:0] masked;
    logic [NUM_PORTS-1:0] pool;
    masked = req & upper;
    pool   = (masked != '0) ? masked : req;
    return pool & (~pool + NUM_PORTS'(1));
  endfunction

  function automatic logic [PORT_IDX_W-1:0] onehot_index(input logic [NUM_PORTS-1:0] onehot);
    logic [PORT_IDX_W-1:0] index;
    index = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (onehot[p]) index = index | PORT_IDX_W'(p);
    end
    return index;
  endfunction

  always_comb begin
    first_gnt = rotate_first(i_rd_req, rr_upper);
    gnt_valid[0] = first_gnt != '0;
    gnt_port[0] = onehot_index(first_gnt);

    first_busy = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (first_gnt[p]) first_busy[bank_of(i_rd_cell[p])] = 1'b1;
    end

    // second grant: same rotation, other banks only
    // It is found for every bank that the first grant can take, and the bank
    // of the first grant picks one, so the two rotations run side by side.
    for (int k = 0; k < NUM_BANKS; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        other_req[k][p] = i_rd_req[p] && bank_of(i_rd_cell[p]) != BANK_W'(k);
      end
      other_gnt[k]  = rotate_first(other_req[k], rr_upper);
      other_busy[k] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (other_gnt[k][p]) other_busy[k][bank_of(i_rd_cell[p])] = 1'b1;
      end
    end

    second_gnt  = '0;
    second_busy = '0;
    for (int k = 0; k < NUM_BANKS; k++) begin
      if (first_busy[k]) begin
        second_gnt  = second_gnt | other_gnt[k];
        second_busy = second_busy | other_busy[k];
      end
    end
    gnt_valid[1] = second_gnt != '0;
    gnt_port[1] = onehot_index(second_gnt);

    o_rd_gnt = first_gnt | second_gnt;

    // the pointer moves past the first grant only, which bounds the wait
    rr_ptr_nxt = rr_ptr_r;
    if (gnt_valid[0]) begin
      rr_ptr_nxt = (gnt_port[0] == PORT_IDX_W'(NUM_PORTS - 1)) ? '0 : gnt_port[0] + 1'b1;
    end

    for (int lane = 0; lane < 2; lane++) begin
      rd_pipe_nxt[lane].valid = gnt_valid[lane];
      rd_pipe_nxt[lane].port  = gnt_port[lane];
      rd_pipe_nxt[lane].addr  = i_rd_cell[gnt_port[lane]];
    end

    // busy banks straight from the one-hot grants, off the index path
    rd_bank_busy = first_busy | second_busy;
  end

  // link-only reads use their own copy of the links, so only a tie between the lanes delays one
  always_comb begin
    for (int lane = 0; lane < 2; lane++) lnk_bank[lane] = bank_of(i_lnk_req[lane].addr);
    lnk_tie = i_lnk_req[0].valid && i_lnk_req[1].valid && lnk_bank[0] == lnk_bank[1];
    o_lnk_gnt[0] = i_lnk_req[0].valid && !(lnk_tie && lnk_prio_r);
    o_lnk_gnt[1] = i_lnk_req[1].valid && !(lnk_tie && !lnk_prio_r);
    lnk_prio_nxt = lnk_tie ? !lnk_prio_r : lnk_prio_r;
    for (int lane = 0; lane < 2; lane++) begin
      lnk_pipe_nxt[lane].valid = o_lnk_gnt[lane];
      lnk_pipe_nxt[lane].port  = '0;
      lnk_pipe_nxt[lane].addr  = i_lnk_req[lane].addr;
    end
  end

  // skip writes
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [PORT_IDX_W-1:0] port;
      port = wr_r[lane].port[PORT_IDX_W-1:0];
      skip_valid[lane] = wr_r[lane].valid && wr_r[lane].link_valid && last_prev_ok_r[port]
          && last_cell_r[port] == wr_r[lane].link_prev;
      skip_cell[lane] = last_prev_r[port];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_prev_ok_r <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (wr_r[lane].valid) begin
          last_prev_ok_r[wr_r[lane].port[PORT_IDX_W-1:0]] <= wr_r[lane].link_valid;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (wr_r[lane].valid) begin
        last_cell_r[wr_r[lane].port[PORT_IDX_W-1:0]] <= wr_r[lane].addr;
        last_prev_r[wr_r[lane].port[PORT_IDX_W-1:0]] <= wr_r[lane].link_prev;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_ptr_r       <= '0;
      lnk_prio_r     <= 1'b0;
      wr_bank_free_r <= '1;
      rd_pipe_r      <= '0;
      lnk_pipe_r     <= '0;
      wr_r           <= '0;
      bank_rd_r      <= '0;
      bank_rd_late_r <= '0;
      bank_wr_r      <= '0;
    end else begin
      rr_ptr_r       <= rr_ptr_nxt;
      lnk_prio_r     <= lnk_prio_nxt;
      wr_bank_free_r <= ~rd_bank_busy;
      rd_pipe_r      <= {rd_pipe_r[RET_STAGE-1:1], rd_pipe_nxt};
      lnk_pipe_r     <= {lnk_pipe_r[RET_STAGE-1:1], lnk_pipe_nxt};
      wr_r           <= i_wr;
      bank_rd_r      <= bank_rd_nxt;
      bank_rd_late_r <= bank_rd_r;
      bank_wr_r      <= bank_wr_nxt;
    end
  end

  assign o_wr_bank_free      = wr_bank_free_r;
  assign o_wr_bank_free_next = ~rd_bank_busy;

  // Data bank requests are chosen in the cycle before the ram cycle and
  // registered per group of macros in tn_ram_sp, because one gate driving the
  // address of every macro of a bank took most of a cycle.
  always_comb begin
    bank_rd_nxt      = '0;
    bank_rd_row_nxt  = '0;
    bank_wr_nxt      = '0;
    bank_wr_lane_nxt = '0;
    bank_wr_row_nxt  = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (rd_pipe_r[RAM_STAGE-1][lane].valid) begin
        bank_rd_nxt[bank_of(rd_pipe_r[RAM_STAGE-1][lane].addr)] = 1'b1;
        bank_rd_row_nxt[bank_of(rd_pipe_r[RAM_STAGE-1][lane].addr)] =
            row_of(rd_pipe_r[RAM_STAGE-1][lane].addr);
      end
      if (i_wr[lane].valid) begin
        bank_wr_nxt[bank_of(i_wr[lane].addr)]      = 1'b1;
        bank_wr_lane_nxt[bank_of(i_wr[lane].addr)] = lane[0];
        bank_wr_row_nxt[bank_of(i_wr[lane].addr)]  = row_of(i_wr[lane].addr);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (i_wr[lane].valid) wr_data_r[lane] <= i_wr_data[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    bank_rd_row_r  <= bank_rd_row_nxt;
    bank_wr_lane_r <= bank_wr_lane_nxt;
  end

  // link controls in the ram cycle
  always_comb begin
    link_wr     = '0;
    copy_rd     = '0;
    copy_rd_row = '0;
    skip_wr     = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (lnk_pipe_r[RAM_STAGE][lane].valid) begin
        copy_rd[bank_of(lnk_pipe_r[RAM_STAGE][lane].addr)] = 1'b1;
        copy_rd_row[bank_of(lnk_pipe_r[RAM_STAGE][lane].addr)] =
            row_of(lnk_pipe_r[RAM_STAGE][lane].addr);
      end
      if (wr_r[lane].valid && wr_r[lane].link_valid) begin
        link_wr[bank_of(wr_r[lane].link_prev)][lane] = 1'b1;
      end
      link_wr_row[lane] = row_of(wr_r[lane].link_prev);
      if (skip_valid[lane]) begin
        skip_wr[bank_of(skip_cell[lane])][lane] = 1'b1;
      end
      skip_wr_row[lane] = row_of(skip_cell[lane]);
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    tn_buf_bank #(
        .NUM_CELLS(NUM_CELLS)
    ) u_bank (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_data_rd    (bank_rd_nxt[b]),
        .i_data_rd_row(bank_rd_row_nxt[b]),
        .i_data_wr    (bank_wr_nxt[b]),
        .i_data_wr_row(bank_wr_row_nxt[b]),
        .i_wr_data    (wr_data_r[bank_wr_lane_r[b]]),
        .i_rdata_en   (bank_rd_late_r[b]),
        .o_rdata      (bank_rdata_r[b]),
        .i_link_rd    (bank_rd_r[b]),
        .i_link_rd_row(bank_rd_row_r[b]),
        .i_link_wr    (link_wr[b]),
        .i_link_wr_row(link_wr_row),
        .i_skip_wr    (skip_wr[b]),
        .i_skip_wr_row(skip_wr_row),
        .i_wr_next    ({wr_r[1].addr, wr_r[0].addr}),
        .o_link_next  (link_next[b]),
        .o_skip_next  (skip_next[b]),
        .i_copy_rd    (copy_rd[b]),
        .i_copy_rd_row(copy_rd_row[b]),
        .o_copy_next  (copy_next[b]),
        .o_overflow   (queue_overflow[b])
    );
  end

  // returns
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      o_rd_ret[lane].valid  = rd_pipe_r[RET_STAGE][lane].valid;
      o_rd_ret[lane].port   = PORT_W'(rd_pipe_r[RET_STAGE][lane].port);
      o_rd_ret[lane].addr   = rd_pipe_r[RET_STAGE][lane].addr;
      o_rd_ret[lane].next   = link_next[bank_of(rd_pipe_r[RET_STAGE][lane].addr)];
      o_rd_skip[lane]       = skip_next[bank_of(rd_pipe_r[RET_STAGE][lane].addr)];
      o_rd_data[lane]       = bank_rdata_r[bank_of(rd_pipe_r[RET_STAGE][lane].addr)];
      o_lnk_ret[lane].valid = lnk_pipe_r[RET_STAGE][lane].valid;
      o_lnk_ret[lane].addr  = lnk_pipe_r[RET_STAGE][lane].addr;
      o_lnk_ret[lane].next  = copy_next[bank_of(lnk_pipe_r[RET_STAGE][lane].addr)];
    end
  end

  // detected errors
  // Every bank registers its own queue overflow, so the bits are only combined
  // here and the error keeps its latency of one cycle.
  assign o_error = |queue_overflow;

  // assertions
  logic [NUM_PORTS-1:0][PORT_IDX_W:0] rd_wait_r;
  logic [ PORT_IDX_W:0]               gnt_count;
  logic [     BANK_W:0]               busy_count;
  logic [     BANK_W:0]               data_rd_count;
  logic [     BANK_W:0]               copy_rd_count;
  logic [          1:0][         1:0] lnk_wait_r;
  logic [     BANK_W:0]               bank_wr_count;
  logic [     BANK_W:0]               ram_stage_reads;
  logic [     BANK_W:0]               ram_stage_links;
  logic [     BANK_W:0]               ram_stage_writes;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_wait_r  <= '0;
      lnk_wait_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rd_wait_r[p] <= (i_rd_req[p] && !o_rd_gnt[p]) ? rd_wait_r[p] + 1'b1 : '0;
      end
      for (int lane = 0; lane < 2; lane++) begin
        lnk_wait_r[lane] <= (i_lnk_req[lane].valid && !o_lnk_gnt[lane]) ? lnk_wait_r[lane] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    gnt_count = '0;
    for (int p = 0; p < NUM_PORTS; p++) gnt_count = gnt_count + (PORT_IDX_W + 1)'(o_rd_gnt[p]);
    busy_count    = '0;
    data_rd_count = '0;
    copy_rd_count = '0;
    bank_wr_count = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      busy_count    = busy_count + (BANK_W + 1)'(rd_bank_busy[b]);
      data_rd_count = data_rd_count + (BANK_W + 1)'(bank_rd_r[b]);
      copy_rd_count = copy_rd_count + (BANK_W + 1)'(copy_rd[b]);
      bank_wr_count = bank_wr_count + (BANK_W + 1)'(bank_wr_r[b]);
    end
    ram_stage_reads  = '0;
    ram_stage_links  = '0;
    ram_stage_writes = '0;
    for (int lane = 0; lane < 2; lane++) begin
      ram_stage_reads  = ram_stage_reads + (BANK_W + 1)'(rd_pipe_r[RAM_STAGE][lane].valid);
      ram_stage_links  = ram_stage_links + (BANK_W + 1)'(lnk_pipe_r[RAM_STAGE][lane].valid);
      ram_stage_writes = ram_stage_writes + (BANK_W + 1)'(wr_r[lane].valid);
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    read_grant_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_wait_r[p] < (PORT_IDX_W + 1)'(RD_GNT_BOUND));

    read_grant_needs_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rd_gnt[p] || i_rd_req[p]);
  end

  read_grants_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt_count <= (PORT_IDX_W + 1)'(2));

  read_grants_distinct_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(busy_count) == 32'(gnt_count));

  for (genvar lane = 0; lane < 2; lane++) begin : g_link_checks
    link_grant_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lnk_wait_r[lane] < 2'd2);
  end

  data_reads_distinct_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_stage_reads == data_rd_count);

  link_reads_distinct_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_stage_links == copy_rd_count);

  write_never_meets_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_rd_r & bank_wr_r) == '0);

  write_lanes_distinct_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_stage_writes == bank_wr_count);

endmodule
