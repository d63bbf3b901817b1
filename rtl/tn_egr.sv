module tn_egr
  import tn_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 16,
    parameter int unsigned NUM_CELLS   = 32768,
    parameter int unsigned NUM_CLASSES = 8
) (
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  tn_enq_t      [                      1:0]                   i_deq_desc,
    output logic         [            NUM_PORTS-1:0]                   o_desc_taken,
    output logic         [            NUM_PORTS-1:0][EGR_CREDIT_W-1:0] o_rel_credit,
    input  logic         [            NUM_PORTS-1:0]                   i_flush,
    input  logic         [NUM_PORTS*NUM_CLASSES-1:0]                   i_wd_drop,
    output logic         [            NUM_PORTS-1:0]                   o_port_idle,
    output logic         [            NUM_PORTS-1:0]                   o_rd_req,
    output logic         [            NUM_PORTS-1:0][      CELL_W-1:0] o_rd_cell,
    input  logic         [            NUM_PORTS-1:0]                   i_rd_gnt,
    input  tn_rd_ret_t   [                      1:0]                   i_rd_ret,
    input  logic         [                      1:0][      CELL_W-1:0] i_rd_skip,
    input  logic         [                      1:0][ CELL_DATA_W-1:0] i_rd_data,
    input  tn_rel_t      [                      1:0]                   i_rel,
    output logic                                                       o_rel_ready,
    output tn_lnk_req_t  [                      1:0]                   o_lnk_req,
    input  logic         [                      1:0]                   i_lnk_gnt,
    input  tn_lnk_ret_t  [                      1:0]                   i_lnk_ret,
    output tn_free_t     [                      1:0]                   o_free,
    output tn_drop_evt_t [                      1:0]                   o_disc_evt,
    output tn_ref_upd_t  [                      1:0]                   o_ref_upd,
    input  tn_ref_ret_t  [                      1:0]                   i_ref_ret,
    output logic         [            NUM_PORTS-1:0]                   o_tx_tvalid,
    input  logic         [            NUM_PORTS-1:0]                   i_tx_tready,
    output logic         [            NUM_PORTS-1:0][      DATA_W-1:0] o_tx_tdata,
    output logic         [            NUM_PORTS-1:0][      KEEP_W-1:0] o_tx_tkeep,
    output logic         [            NUM_PORTS-1:0]                   o_tx_tlast,
    output logic         [            NUM_PORTS-1:0]                   o_tx_tuser,
    output logic                                                       o_error
);

  localparam int unsigned CLASS_BITS = $clog2(NUM_CLASSES);
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);

  // a release cell that is ready gets a free slot within REL_PERIOD cycles
  localparam int unsigned REL_PERIOD = 4;
  localparam int unsigned REL_WAIT_W = $clog2(REL_PERIOD);

  // inline frees that lose their slot to release wait in the skid
  // From SKID_HOLD entries until it empties, ports ahead of their read pace start no new
  // packet read. From SKID_FULL entries until it is below SKID_HOLD, no port reads for a packet
  // that has not started.
  localparam int unsigned SKID_DEPTH = 16;
  localparam int unsigned SKID_HOLD = 4;
  localparam int unsigned SKID_FULL = 10;
  localparam int unsigned SKID_IDX_W = $clog2(SKID_DEPTH);
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  // cycles with room that a finished-copy record may wait
  localparam int unsigned FIN_BOUND = NUM_PORTS - 1;
  localparam int unsigned FIN_WAIT_W = $clog2(NUM_PORTS + 1);

  logic [NUM_PORTS-1:0][1:0] desc_valid;
  logic [NUM_PORTS-1:0] ret_valid;
  logic [NUM_PORTS-1:0][CELL_W-1:0] ret_next;
  logic [NUM_PORTS-1:0][CELL_W-1:0] ret_skip;
  logic [NUM_PORTS-1:0] ret_shared;
  logic [NUM_PORTS-1:0] ret_owned;
  logic [1:0] ret_ok;
  logic [NUM_PORTS-1:0][CELL_DATA_W-1:0] ret_data;
  logic [NUM_PORTS-1:0][PORT_W-1:0] ret_port;
  logic [NUM_PORTS-1:0][CLASS_W-1:0] ret_pg;
  tn_drop_evt_t [NUM_PORTS-1:0] port_disc;
  tn_rel_t [NUM_PORTS-1:0] port_rel;
  tn_ref_upd_t [NUM_PORTS-1:0] port_upd;
  logic [NUM_PORTS-1:0] fin_ready;
  logic [NUM_PORTS-1:0] fin_ack;
  logic [PORT_IDX_W-1:0] fin_first_r;
  logic [PORT_IDX_W-1:0] fin_first_nxt;
  logic egr_room;
  logic rel_orphan;
  logic [1:0] egr_taken;
  logic [1:0][PORT_IDX_W-1:0] egr_taken_port;
  logic [NUM_PORTS-1:0][1:0] credit_ret;
  logic error_r;
  logic error_nxt;

  tn_free_t [1:0] rel_free;
  logic [1:0] rel_pop;
  tn_free_t [1:0] inline_free;
  logic [REL_WAIT_W-1:0] rel_wait_r;
  logic [REL_WAIT_W-1:0] rel_wait_nxt;
  logic rel_has_cell;
  logic rel_due;

  tn_free_t [SKID_DEPTH-1:0] skid_r;
  tn_free_t [SKID_DEPTH-1:0] skid_nxt;
  logic [SKID_IDX_W-1:0] skid_wr_r;
  logic [SKID_IDX_W-1:0] skid_wr_nxt;
  logic [SKID_IDX_W-1:0] skid_rd_r;
  logic [SKID_IDX_W-1:0] skid_rd_nxt;
  logic [SKID_COUNT_W-1:0] skid_count_r;
  logic [SKID_COUNT_W-1:0] skid_count_nxt;
  logic hold_start_r;
  logic hold_start_nxt;
  logic hold_ahead_r;
  logic hold_ahead_nxt;

  tn_free_t [1:0] free_r;
  tn_free_t [1:0] free_nxt;
  logic rel_first_r;
  logic rel_first_nxt;
  tn_drop_evt_t [1:0] disc_r;
  tn_drop_evt_t [1:0] disc_nxt;
  tn_rel_t [1:0] egr_rel_r;
  tn_rel_t [1:0] egr_rel_nxt;
  logic [1:0][PORT_IDX_W-1:0] egr_port_r;
  logic [1:0][PORT_IDX_W-1:0] egr_port_nxt;
  tn_ref_upd_t [1:0] upd_r;
  tn_ref_upd_t [1:0] upd_nxt;

  // descriptor and return steering
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < 2; l++) begin
        desc_valid[p][l] = i_deq_desc[l].valid && 32'(i_deq_desc[l].qid >> CLASS_BITS) == p;
      end
      ret_valid[p] = 1'b0;
      ret_next[p]  = i_rd_ret[0].next;
      ret_skip[p]  = i_rd_skip[0];
      ret_data[p]  = i_rd_data[0];
      for (int l = 0; l < 2; l++) begin
        if (i_rd_ret[l].valid && 32'(i_rd_ret[l].port) == p) begin
          ret_valid[p] = 1'b1;
          ret_next[p]  = i_rd_ret[l].next;
          ret_skip[p]  = i_rd_skip[l];
          ret_data[p]  = i_rd_data[l];
        end
      end
    end
  end

  // release credits back to the ports whose chains entered a walker
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      credit_ret[p] = 2'(egr_taken[0] && 32'(egr_taken_port[0]) == p)
          + 2'(egr_taken[1] && 32'(egr_taken_port[1]) == p);
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    tn_egr_port #(
        .NUM_CLASSES(NUM_CLASSES)
    ) u_port (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_desc_valid(desc_valid[p]),
        .i_desc      (i_deq_desc),
        .o_desc_taken(o_desc_taken[p]),
        .i_flush     (i_flush[p]),
        .i_wd_drop   (i_wd_drop[p*NUM_CLASSES+:NUM_CLASSES]),
        .o_idle      (o_port_idle[p]),
        .o_rd_req    (o_rd_req[p]),
        .o_rd_cell   (o_rd_cell[p]),
        .i_rd_gnt    (i_rd_gnt[p]),
        .i_hold_start(hold_start_r),
        .i_hold_ahead(hold_ahead_r),
        .i_ret_valid (ret_valid[p]),
        .i_ret_next  (ret_next[p]),
        .i_ret_skip  (ret_skip[p]),
        .i_ret_data  (ret_data[p]),
        .o_ret_port  (ret_port[p]),
        .o_ret_pg    (ret_pg[p]),
        .o_ret_shared(ret_shared[p]),
        .o_ret_owned (ret_owned[p]),
        .o_disc      (port_disc[p]),
        .o_rel       (port_rel[p]),
        .o_upd       (port_upd[p]),
        .i_fin_ack   (fin_ack[p]),
        .i_credit_ret(credit_ret[p]),
        .o_credit    (o_rel_credit[p]),
        .o_tx_tvalid (o_tx_tvalid[p]),
        .i_tx_tready (i_tx_tready[p]),
        .o_tx_tdata  (o_tx_tdata[p]),
        .o_tx_tkeep  (o_tx_tkeep[p]),
        .o_tx_tlast  (o_tx_tlast[p]),
        .o_tx_tuser  (o_tx_tuser[p])
    );
  end

  tn_egr_rel #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rel (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rel      (i_rel),
      .o_rel_ready(o_rel_ready),
      .i_egr_rel  (egr_rel_r),
      .i_egr_port (egr_port_r),
      .o_egr_taken(egr_taken),
      .o_egr_port (egr_taken_port),
      .i_upd      ({upd_r[1].valid, upd_r[0].valid}),
      .i_ref_ret  (i_ref_ret),
      .o_upd_room (egr_room),
      .o_lnk_req  (o_lnk_req),
      .i_lnk_gnt  (i_lnk_gnt),
      .i_lnk_ret  (i_lnk_ret),
      .o_free     (rel_free),
      .i_free_pop (rel_pop),
      .o_orphan   (rel_orphan)
  );

  // read returns with an owner
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      ret_ok[l] = i_rd_ret[l].valid && 32'(i_rd_ret[l].port) < NUM_PORTS
          && ret_owned[i_rd_ret[l].port[PORT_IDX_W-1:0]];
    end
  end

  // free slots
  // Release takes the first slot once its ready cell has waited REL_PERIOD - 1 cycles.
  // Otherwise the skid and the inline frees go first and release fills what is left.
  always_comb begin
    logic     [1:0] slot;
    logic           lane;
    tn_free_t       head;

    for (int l = 0; l < 2; l++) begin
      inline_free[l]       = '0;
      inline_free[l].valid = ret_ok[l] && !ret_shared[i_rd_ret[l].port[PORT_IDX_W-1:0]];
      inline_free[l].addr  = i_rd_ret[l].addr;
      inline_free[l].port  = ret_port[i_rd_ret[l].port[PORT_IDX_W-1:0]];
      inline_free[l].pg    = ret_pg[i_rd_ret[l].port[PORT_IDX_W-1:0]];
    end

    rel_has_cell   = rel_free[0].valid || rel_free[1].valid;
    rel_due        = rel_has_cell && rel_wait_r == REL_WAIT_W'(REL_PERIOD - 1);
    free_nxt       = '0;
    rel_pop        = '0;
    skid_nxt       = skid_r;
    skid_wr_nxt    = skid_wr_r;
    skid_rd_nxt    = skid_rd_r;
    skid_count_nxt = skid_count_r;
    slot           = '0;

    // overdue release cell
    if (rel_due) begin
      lane          = rel_free[rel_first_r].valid ? rel_first_r : ~rel_first_r;
      free_nxt[0]   = rel_free[lane];
      rel_pop[lane] = 1'b1;
      slot          = 2'd1;
    end

    // skid, oldest first
    for (int k = 0; k < 2; k++) begin
      head = skid_r[skid_rd_r+SKID_IDX_W'(k)];
      if (SKID_COUNT_W'(k) < skid_count_r && slot < 2'd2) begin
        free_nxt[slot[0]] = head;
        skid_rd_nxt       = skid_rd_nxt + 1'b1;
        skid_count_nxt    = skid_count_nxt - 1'b1;
        slot              = slot + 1'b1;
      end
    end

    // this cycle's returns, the rest into the skid
    for (int l = 0; l < 2; l++) begin
      if (inline_free[l].valid) begin
        if (slot < 2'd2) begin
          free_nxt[slot[0]] = inline_free[l];
          slot              = slot + 1'b1;
        end else begin
          skid_nxt[skid_wr_nxt] = inline_free[l];
          skid_wr_nxt           = skid_wr_nxt + 1'b1;
          skid_count_nxt        = skid_count_nxt + 1'b1;
        end
      end
    end

    // release fills the slots left
    for (int k = 0; k < 2; k++) begin
      lane = rel_first_r ^ k[0];
      if (rel_free[lane].valid && !rel_pop[lane] && slot < 2'd2) begin
        free_nxt[slot[0]] = rel_free[lane];
        rel_pop[lane]     = 1'b1;
        slot              = slot + 1'b1;
      end
    end
    rel_first_nxt = ~rel_first_r;

    if (rel_pop != '0 || !rel_has_cell) rel_wait_nxt = '0;
    else rel_wait_nxt = rel_wait_r + 1'b1;
  end

  // read holds, with hysteresis
  assign hold_ahead_nxt = skid_count_nxt >= SKID_COUNT_W'(SKID_HOLD)
      || (hold_ahead_r && skid_count_nxt != '0);
  assign hold_start_nxt = skid_count_nxt >= SKID_COUNT_W'(SKID_FULL)
      || (hold_start_r && skid_count_nxt >= SKID_COUNT_W'(SKID_HOLD));

  // finished copies, two per cycle in rotating priority
  // The second pick is the next request in ring order, and when its update shares a bank
  // with the first it is not replaced by a later port, so that it is first in the next cycle.
  // Nothing is taken while the release engine has no room, which keeps the order intact.
  function automatic logic [PORT_IDX_W-1:0] ring(input logic [PORT_IDX_W-1:0] base,
                                                 input int unsigned step);
    int unsigned sum;
    sum = 32'(base) + step;
    if (sum >= NUM_PORTS) sum = sum - NUM_PORTS;
    return PORT_IDX_W'(sum);
  endfunction

  always_comb begin
    logic                         first_found;
    logic                         second_found;
    int unsigned                  first_step;
    int unsigned                  second_step;
    logic        [PORT_IDX_W-1:0] first;
    logic        [PORT_IDX_W-1:0] second;

    for (int p = 0; p < NUM_PORTS; p++) begin
      fin_ready[p] = egr_room && (port_disc[p].valid || port_rel[p].valid || port_upd[p].valid);
    end

    first_found  = 1'b0;
    second_found = 1'b0;
    first_step   = 0;
    second_step  = 0;
    for (int k = NUM_PORTS - 1; k >= 0; k--) begin
      if (fin_ready[ring(fin_first_r, k)]) begin
        second_found = first_found;
        second_step  = first_step;
        first_found  = 1'b1;
        first_step   = k;
      end
    end
    first = ring(fin_first_r, first_step);
    second = ring(fin_first_r, second_step);
    second_found = second_found
        && !(port_upd[first].valid && port_upd[second].valid
             && port_upd[first].tail[BANK_W-1:0] == port_upd[second].tail[BANK_W-1:0]);

    fin_ack = '0;
    disc_nxt = '0;
    egr_rel_nxt = '0;
    egr_port_nxt = {second, first};
    upd_nxt = '0;
    fin_first_nxt = fin_first_r;
    if (first_found) begin
      fin_ack[first] = 1'b1;
      disc_nxt[0]    = port_disc[first];
      egr_rel_nxt[0] = port_rel[first];
      upd_nxt[0]     = port_upd[first];
      fin_first_nxt  = ring(fin_first_r, first_step + 1);
    end
    if (second_found) begin
      fin_ack[second] = 1'b1;
      disc_nxt[1]     = port_disc[second];
      egr_rel_nxt[1]  = port_rel[second];
      upd_nxt[1]      = port_upd[second];
      fin_first_nxt   = ring(fin_first_r, second_step + 1);
    end
  end

  // detected errors
  assign error_nxt = (i_rd_ret[0].valid && !ret_ok[0]) || (i_rd_ret[1].valid && !ret_ok[1])
      || rel_orphan;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r       <= '0;
      rel_first_r  <= 1'b0;
      rel_wait_r   <= '0;
      skid_wr_r    <= '0;
      skid_rd_r    <= '0;
      skid_count_r <= '0;
      hold_start_r <= 1'b0;
      hold_ahead_r <= 1'b0;
      fin_first_r  <= '0;
      disc_r       <= '0;
      egr_rel_r    <= '0;
      upd_r        <= '0;
      error_r      <= 1'b0;
    end else begin
      free_r       <= free_nxt;
      rel_first_r  <= rel_first_nxt;
      rel_wait_r   <= rel_wait_nxt;
      skid_wr_r    <= skid_wr_nxt;
      skid_rd_r    <= skid_rd_nxt;
      skid_count_r <= skid_count_nxt;
      hold_start_r <= hold_start_nxt;
      hold_ahead_r <= hold_ahead_nxt;
      fin_first_r  <= fin_first_nxt;
      disc_r       <= disc_nxt;
      egr_rel_r    <= egr_rel_nxt;
      upd_r        <= upd_nxt;
      error_r      <= error_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    skid_r     <= skid_nxt;
    egr_port_r <= egr_port_nxt;
  end

  assign o_free     = free_r;
  assign o_disc_evt = disc_r;
  assign o_ref_upd  = upd_r;
  assign o_error    = error_r;

  // checks
  a_free_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free[0].valid && o_free[1].valid |-> o_free[0].addr != o_free[1].addr);

  a_free_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!o_free[0].valid || 32'(o_free[0].addr) < NUM_CELLS)
    && (!o_free[1].valid || 32'(o_free[1].addr) < NUM_CELLS));

  a_free_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free[1].valid |-> o_free[0].valid);

  a_upd_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ref_upd[0].valid && o_ref_upd[1].valid
    |-> o_ref_upd[0].tail[BANK_W-1:0] != o_ref_upd[1].tail[BANK_W-1:0]);

  a_ret_ports_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_ret[0].valid && i_rd_ret[1].valid |-> i_rd_ret[0].port != i_rd_ret[1].port);

  a_desc_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_deq_desc[0].valid || 32'(i_deq_desc[0].qid >> CLASS_BITS) < NUM_PORTS)
    && (!i_deq_desc[1].valid || 32'(i_deq_desc[1].qid >> CLASS_BITS) < NUM_PORTS));

  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(skid_count_r) <= SKID_DEPTH);

  a_hold_nested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_start_r |-> hold_ahead_r);

  a_rel_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_due |-> rel_pop != '0);

  // finished-copy wait, in cycles with room
  logic [NUM_PORTS-1:0][FIN_WAIT_W-1:0] fin_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_wait_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!(port_disc[p].valid || port_rel[p].valid || port_upd[p].valid) || fin_ack[p]) begin
          fin_wait_r[p] <= '0;
        end else if (egr_room && 32'(fin_wait_r[p]) <= FIN_BOUND) begin
          fin_wait_r[p] <= fin_wait_r[p] + 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_fin_checks
    a_fin_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fin_wait_r[p]) <= FIN_BOUND);
  end

endmodule
