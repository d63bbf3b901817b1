module tn_egr_rel_lane
  import tn_pkg::*;
#(
    parameter int unsigned ADM_CHAINS = 8,
    parameter int unsigned EGR_CHAINS = 4,
    parameter int unsigned FREE_DEPTH = 16,
    parameter int unsigned EGR_PERIOD = 8
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_adm_load,
    input  tn_rel_t     i_adm_rel,
    output logic        o_adm_ready,
    input  logic        i_egr_load,
    input  tn_rel_t     i_egr_rel,
    output logic        o_egr_ready,
    output tn_lnk_req_t o_lnk_req,
    input  logic        i_lnk_gnt,
    input  tn_lnk_ret_t i_lnk_ret,
    output tn_free_t    o_free,
    input  logic        i_free_pop,
    output logic        o_orphan
);

  localparam int unsigned CHAINS = ADM_CHAINS + EGR_CHAINS;
  localparam int unsigned CHAIN_IDX_W = $clog2(CHAINS);
  localparam int unsigned EGR_WAIT_W = $clog2(EGR_PERIOD);
  localparam int unsigned FREE_IDX_W = $clog2(FREE_DEPTH);
  localparam int unsigned FREE_COUNT_W = $clog2(FREE_DEPTH + 1);
  localparam int unsigned FLIGHT_W = $clog2(CHAINS + 1);

  // walkers below ADM_CHAINS take admission chains, the rest discarded chains
  localparam logic [CHAINS-1:0] EGR_MASK = {{EGR_CHAINS{1'b1}}, {ADM_CHAINS{1'b0}}};

  typedef enum logic [1:0] {
    CHAIN_IDLE = 2'd0,
    CHAIN_LINK = 2'd1,
    CHAIN_WAIT = 2'd2,
    CHAIN_LAST = 2'd3
  } chain_state_e;

  chain_state_e [CHAINS-1:0] chain_state_r;
  chain_state_e [CHAINS-1:0] chain_state_nxt;
  logic [CHAINS-1:0][CELL_W-1:0] chain_addr_r;
  logic [CHAINS-1:0][CELL_W-1:0] chain_addr_nxt;
  logic [CHAINS-1:0][NCELL_W-1:0] chain_left_r;
  logic [CHAINS-1:0][NCELL_W-1:0] chain_left_nxt;
  logic [CHAINS-1:0][PORT_W-1:0] chain_port_r;
  logic [CHAINS-1:0][PORT_W-1:0] chain_port_nxt;
  logic [CHAINS-1:0][CLASS_W-1:0] chain_pg_r;
  logic [CHAINS-1:0][CLASS_W-1:0] chain_pg_nxt;
  logic [CHAIN_IDX_W-1:0] link_ptr_r;
  logic [CHAIN_IDX_W-1:0] link_ptr_nxt;
  logic [CHAIN_IDX_W-1:0] last_ptr_r;
  logic [CHAIN_IDX_W-1:0] last_ptr_nxt;

  tn_lnk_req_t req_r;
  tn_lnk_req_t req_nxt;
  logic [FLIGHT_W-1:0] flight_r;
  logic [FLIGHT_W-1:0] flight_nxt;

  tn_free_t [FREE_DEPTH-1:0] free_r;
  tn_free_t [FREE_DEPTH-1:0] free_nxt;
  logic [FREE_IDX_W-1:0] free_wr_r;
  logic [FREE_IDX_W-1:0] free_wr_nxt;
  logic [FREE_IDX_W-1:0] free_rd_r;
  logic [FREE_IDX_W-1:0] free_rd_nxt;
  logic [FREE_COUNT_W-1:0] free_count_r;
  logic [FREE_COUNT_W-1:0] free_count_nxt;

  logic [CHAINS-1:0] ret_match;
  logic [CHAINS-1:0] link_want;
  logic [CHAINS-1:0] last_want;
  logic [CHAINS-1:0] idle;
  logic [CHAINS-1:0] link_pool;
  logic [CHAINS-1:0] last_pool;
  logic [CHAIN_IDX_W-1:0] ret_idx;
  logic [CHAIN_IDX_W-1:0] link_idx;
  logic [CHAIN_IDX_W-1:0] last_idx;
  logic [CHAIN_IDX_W-1:0] adm_idx;
  logic [CHAIN_IDX_W-1:0] egr_idx;
  logic ret_ok;
  logic link_found;
  logic last_found;
  logic adm_found;
  logic egr_found;
  logic egr_wants;
  logic egr_served;
  logic [1:0] adm_steps;
  logic egr_due;
  logic [EGR_WAIT_W-1:0] egr_wait_r;
  logic [EGR_WAIT_W-1:0] egr_wait_nxt;
  logic [FREE_COUNT_W:0] room_used;
  logic push;
  tn_free_t push_free;
  logic req_load;
  logic issue;
  logic last_push;

  // first set bit at or after a rotating start
  function automatic logic [CHAIN_IDX_W:0] pick(input logic [CHAINS-1:0] want,
                                                input logic [CHAIN_IDX_W-1:0] start);
    logic [  CHAIN_IDX_W:0] found;
    logic [CHAIN_IDX_W-1:0] idx;
    found = '0;
    for (int k = CHAINS - 1; k >= 0; k--) begin
      idx = 32'(start) + k >= CHAINS ? CHAIN_IDX_W'(32'(start) + k - CHAINS)
          : CHAIN_IDX_W'(32'(start) + k);
      if (want[idx]) found = {1'b1, idx};
    end
    return found;
  endfunction

  function automatic logic [CHAIN_IDX_W-1:0] step(input logic [CHAIN_IDX_W-1:0] idx);
    return 32'(idx) == CHAINS - 1 ? '0 : idx + 1'b1;
  endfunction

  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      ret_match[c] = i_lnk_ret.valid && chain_state_r[c] == CHAIN_WAIT
          && chain_addr_r[c] == i_lnk_ret.addr;
      link_want[c] = chain_state_r[c] == CHAIN_LINK;
      last_want[c] = chain_state_r[c] == CHAIN_LAST;
      idle[c] = chain_state_r[c] == CHAIN_IDLE;
    end
    ret_ok  = |ret_match;
    ret_idx = '0;
    for (int c = CHAINS - 1; c >= 0; c--) begin
      if (ret_match[c]) ret_idx = CHAIN_IDX_W'(c);
    end

    // admission chains first, and discarded chains after EGR_PERIOD - 1 admission steps
    egr_due = egr_wait_r == EGR_WAIT_W'(EGR_PERIOD - 1);
    egr_wants = |((link_want | last_want) & EGR_MASK);
    link_pool = egr_due || (link_want & ~EGR_MASK) == '0 ? link_want & EGR_MASK
        : link_want & ~EGR_MASK;
    last_pool = egr_due || (last_want & ~EGR_MASK) == '0 ? last_want & EGR_MASK
        : last_want & ~EGR_MASK;
    {link_found, link_idx} = pick(link_pool, link_ptr_r);
    {last_found, last_idx} = pick(last_pool, last_ptr_r);
    {adm_found, adm_idx} = pick(idle & ~EGR_MASK, '0);
    {egr_found, egr_idx} = pick(idle & EGR_MASK, CHAIN_IDX_W'(ADM_CHAINS));
  end

  always_comb begin
    chain_state_nxt = chain_state_r;
    chain_addr_nxt  = chain_addr_r;
    chain_left_nxt  = chain_left_r;
    chain_port_nxt  = chain_port_r;
    chain_pg_nxt    = chain_pg_r;
    link_ptr_nxt    = link_ptr_r;
    last_ptr_nxt    = last_ptr_r;
    req_nxt         = req_r;
    flight_nxt      = flight_r;
    free_nxt        = free_r;
    free_wr_nxt     = free_wr_r;
    free_rd_nxt     = free_rd_r;
    free_count_nxt  = free_count_r;
    push            = 1'b0;
    push_free       = '0;

    // every link read in flight owns a free entry
    room_used       = (FREE_COUNT_W + 1)'(free_count_r) + (FREE_COUNT_W + 1)'(flight_r);

    // link returned, free the cell and step on
    // a return that no walker waits for is dropped
    if (ret_ok) begin
      push                     = 1'b1;
      push_free.valid          = 1'b1;
      push_free.addr           = chain_addr_r[ret_idx];
      push_free.port           = chain_port_r[ret_idx];
      push_free.pg             = chain_pg_r[ret_idx];
      chain_addr_nxt[ret_idx]  = i_lnk_ret.next;
      chain_left_nxt[ret_idx]  = chain_left_r[ret_idx] - 1'b1;
      chain_state_nxt[ret_idx] = chain_left_r[ret_idx] == NCELL_W'(2) ? CHAIN_LAST : CHAIN_LINK;
      flight_nxt               = flight_nxt - 1'b1;
    end

    // last cell needs no link read
    last_push = !ret_ok && last_found && room_used < (FREE_COUNT_W + 1)'(FREE_DEPTH);
    if (last_push) begin
      push                      = 1'b1;
      push_free.valid           = 1'b1;
      push_free.addr            = chain_addr_r[last_idx];
      push_free.port            = chain_port_r[last_idx];
      push_free.pg              = chain_pg_r[last_idx];
      chain_state_nxt[last_idx] = CHAIN_IDLE;
      last_ptr_nxt              = step(last_idx);
    end

    // link read
    req_load = !req_r.valid || i_lnk_gnt;
    issue = req_load && link_found && room_used + (FREE_COUNT_W + 1)'(2) <= (FREE_COUNT_W + 1)'(FREE_DEPTH);
    if (req_load) begin
      req_nxt.valid = issue;
    end
    if (issue) begin
      req_nxt.addr              = chain_addr_r[link_idx];
      chain_state_nxt[link_idx] = CHAIN_WAIT;
      link_ptr_nxt              = step(link_idx);
      flight_nxt                = flight_nxt + 1'b1;
    end

    // admission steps taken while discarded chains wait
    egr_served = (issue && EGR_MASK[link_idx]) || (last_push && EGR_MASK[last_idx]);
    adm_steps  = 2'(issue && !EGR_MASK[link_idx]) + 2'(last_push && !EGR_MASK[last_idx]);
    if (!egr_wants || egr_served) egr_wait_nxt = '0;
    else if (32'(egr_wait_r) + 32'(adm_steps) >= EGR_PERIOD - 1)
      egr_wait_nxt = EGR_WAIT_W'(EGR_PERIOD - 1);
    else egr_wait_nxt = egr_wait_r + EGR_WAIT_W'(adm_steps);

    // new chains
    if (i_adm_load) begin
      chain_state_nxt[adm_idx] = i_adm_rel.cells == NCELL_W'(1) ? CHAIN_LAST : CHAIN_LINK;
      chain_addr_nxt[adm_idx]  = i_adm_rel.head;
      chain_left_nxt[adm_idx]  = i_adm_rel.cells;
      chain_port_nxt[adm_idx]  = i_adm_rel.port;
      chain_pg_nxt[adm_idx]    = i_adm_rel.pg;
    end
    if (i_egr_load) begin
      chain_state_nxt[egr_idx] = i_egr_rel.cells == NCELL_W'(1) ? CHAIN_LAST : CHAIN_LINK;
      chain_addr_nxt[egr_idx]  = i_egr_rel.head;
      chain_left_nxt[egr_idx]  = i_egr_rel.cells;
      chain_port_nxt[egr_idx]  = i_egr_rel.port;
      chain_pg_nxt[egr_idx]    = i_egr_rel.pg;
    end

    // free fifo
    if (push) begin
      free_nxt[free_wr_r] = push_free;
      free_wr_nxt         = free_wr_r + 1'b1;
      free_count_nxt      = free_count_nxt + 1'b1;
    end
    if (i_free_pop) begin
      free_rd_nxt    = free_rd_r + 1'b1;
      free_count_nxt = free_count_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_state_r <= {CHAINS{CHAIN_IDLE}};
      link_ptr_r    <= '0;
      last_ptr_r    <= '0;
      egr_wait_r    <= '0;
      req_r         <= '0;
      flight_r      <= '0;
      free_wr_r     <= '0;
      free_rd_r     <= '0;
      free_count_r  <= '0;
    end else begin
      chain_state_r <= chain_state_nxt;
      link_ptr_r    <= link_ptr_nxt;
      last_ptr_r    <= last_ptr_nxt;
      egr_wait_r    <= egr_wait_nxt;
      req_r         <= req_nxt;
      flight_r      <= flight_nxt;
      free_wr_r     <= free_wr_nxt;
      free_rd_r     <= free_rd_nxt;
      free_count_r  <= free_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    chain_addr_r <= chain_addr_nxt;
    chain_left_r <= chain_left_nxt;
    chain_port_r <= chain_port_nxt;
    chain_pg_r   <= chain_pg_nxt;
    free_r       <= free_nxt;
  end

  assign o_adm_ready = |(idle & ~EGR_MASK);
  assign o_egr_ready = |(idle & EGR_MASK);
  assign o_orphan    = i_lnk_ret.valid && !ret_ok;
  assign o_lnk_req   = req_r;

  always_comb begin
    o_free       = free_r[free_rd_r];
    o_free.valid = free_count_r != '0;
  end

  // checks
  a_ret_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ret_match));

  a_load_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_adm_load || adm_found) && (!i_egr_load || egr_found));

  a_egr_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    egr_due |-> !(issue && !EGR_MASK[link_idx]) && !(last_push && !EGR_MASK[last_idx]));

  a_free_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(free_count_r) <= FREE_DEPTH && (!i_free_pop || free_count_r != '0));

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lnk_req.valid && !i_lnk_gnt |=> o_lnk_req.valid && $stable(
      o_lnk_req.addr
  ));

  a_chain_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_adm_load || (i_adm_rel.valid && i_adm_rel.cells != '0))
    && (!i_egr_load || (i_egr_rel.valid && i_egr_rel.cells != '0)));

endmodule
