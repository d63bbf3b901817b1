module tn_egr
  import tn_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 16,
    parameter int unsigned NUM_CELLS   = 32768,
    parameter int unsigned NUM_CLASSES = 8
) (
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    input  tn_enq_t      [                      1:0]                  i_deq_desc,
    output logic         [            NUM_PORTS-1:0]                  o_desc_taken,
    input  logic         [            NUM_PORTS-1:0]                  i_flush,
    input  logic         [NUM_PORTS*NUM_CLASSES-1:0]                  i_wd_drop,
    output logic         [            NUM_PORTS-1:0]                  o_port_idle,
    output logic         [            NUM_PORTS-1:0]                  o_rd_req,
    output logic         [            NUM_PORTS-1:0][     CELL_W-1:0] o_rd_cell,
    input  logic         [            NUM_PORTS-1:0]                  i_rd_gnt,
    input  tn_rd_ret_t   [                      1:0]                  i_rd_ret,
    input  logic         [                      1:0][     CELL_W-1:0] i_rd_skip,
    input  logic         [                      1:0][CELL_DATA_W-1:0] i_rd_data,
    input  tn_rel_t      [                      1:0]                  i_rel,
    output logic                                                      o_rel_ready,
    output tn_lnk_req_t  [                      1:0]                  o_lnk_req,
    input  logic         [                      1:0]                  i_lnk_gnt,
    input  tn_lnk_ret_t  [                      1:0]                  i_lnk_ret,
    output tn_free_t     [                      1:0]                  o_free,
    output tn_drop_evt_t [                      1:0]                  o_disc_evt,
    output tn_ref_upd_t  [                      1:0]                  o_ref_upd,
    input  tn_ref_ret_t  [                      1:0]                  i_ref_ret,
    output logic         [            NUM_PORTS-1:0]                  o_tx_tvalid,
    input  logic         [            NUM_PORTS-1:0]                  i_tx_tready,
    output logic         [            NUM_PORTS-1:0][     DATA_W-1:0] o_tx_tdata,
    output logic         [            NUM_PORTS-1:0][     KEEP_W-1:0] o_tx_tkeep,
    output logic         [            NUM_PORTS-1:0]                  o_tx_tlast,
    output logic         [            NUM_PORTS-1:0]                  o_tx_tuser,
    output logic                                                      o_error
);

  localparam int unsigned CLASS_BITS = $clog2(NUM_CLASSES);
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);

  logic [NUM_PORTS-1:0][1:0] desc_valid;
  logic [NUM_PORTS-1:0] ret_valid;
  logic [NUM_PORTS-1:0][CELL_W-1:0] ret_next;
  logic [NUM_PORTS-1:0][CELL_W-1:0] ret_skip;
  logic [NUM_PORTS-1:0] ret_shared;
  logic [NUM_PORTS-1:0][CELL_DATA_W-1:0] ret_data;
  logic [NUM_PORTS-1:0][PORT_W-1:0] ret_port;
  logic [NUM_PORTS-1:0][CLASS_W-1:0] ret_pg;
  tn_drop_evt_t [NUM_PORTS-1:0] port_disc;
  tn_rel_t [NUM_PORTS-1:0] port_rel;
  tn_ref_upd_t [NUM_PORTS-1:0] port_upd;
  logic [NUM_PORTS-1:0] fin_ready;
  logic [NUM_PORTS-1:0] fin_ack;
  logic egr_room;

  tn_free_t [1:0] rel_free;
  logic [1:0] rel_pop;
  tn_free_t [1:0] inline_free;

  tn_free_t [1:0] free_r;
  tn_free_t [1:0] free_nxt;
  logic rel_first_r;
  logic rel_first_nxt;
  tn_drop_evt_t [1:0] disc_r;
  tn_drop_evt_t [1:0] disc_nxt;
  tn_rel_t [1:0] egr_rel_r;
  tn_rel_t [1:0] egr_rel_nxt;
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
        .i_ret_valid (ret_valid[p]),
        .i_ret_next  (ret_next[p]),
        .i_ret_skip  (ret_skip[p]),
        .i_ret_data  (ret_data[p]),
        .o_ret_port  (ret_port[p]),
        .o_ret_pg    (ret_pg[p]),
        .o_ret_shared(ret_shared[p]),
        .o_disc      (port_disc[p]),
        .o_rel       (port_rel[p]),
        .o_upd       (port_upd[p]),
        .i_fin_ack   (fin_ack[p]),
        .o_tx_tvalid (o_tx_tvalid[p]),
        .i_tx_tready (i_tx_tready[p]),
        .o_tx_tdata  (o_tx_tdata[p]),
        .o_tx_tkeep  (o_tx_tkeep[p]),
        .o_tx_tlast  (o_tx_tlast[p]),
        .o_tx_tuser  (o_tx_tuser[p])
    );
  end

  tn_egr_rel u_rel (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rel      (i_rel),
      .o_rel_ready(o_rel_ready),
      .i_egr_rel  (egr_rel_r),
      .i_upd      ({upd_r[1].valid, upd_r[0].valid}),
      .i_ref_ret  (i_ref_ret),
      .o_egr_room (egr_room),
      .o_lnk_req  (o_lnk_req),
      .i_lnk_gnt  (i_lnk_gnt),
      .i_lnk_ret  (i_lnk_ret),
      .o_free     (rel_free),
      .i_free_pop (rel_pop)
  );

  // inline frees take their slots first, release fills the rest
  always_comb begin
    logic [1:0] slot;
    logic       lane;

    for (int l = 0; l < 2; l++) begin
      inline_free[l]       = '0;
      inline_free[l].valid = i_rd_ret[l].valid && !ret_shared[i_rd_ret[l].port[PORT_IDX_W-1:0]];
      inline_free[l].addr  = i_rd_ret[l].addr;
      inline_free[l].port  = ret_port[i_rd_ret[l].port[PORT_IDX_W-1:0]];
      inline_free[l].pg    = ret_pg[i_rd_ret[l].port[PORT_IDX_W-1:0]];
    end

    free_nxt = '0;
    rel_pop  = '0;
    slot     = '0;
    for (int l = 0; l < 2; l++) begin
      if (inline_free[l].valid) begin
        free_nxt[slot[0]] = inline_free[l];
        slot              = slot + 1'b1;
      end
    end
    for (int k = 0; k < 2; k++) begin
      lane = rel_first_r ^ k[0];
      if (rel_free[lane].valid && slot < 2'd2) begin
        free_nxt[slot[0]] = rel_free[lane];
        rel_pop[lane]     = 1'b1;
        slot              = slot + 1'b1;
      end
    end
    rel_first_nxt = ~rel_first_r;
  end

  // finished copies, lowest and highest waiting port
  // two updates whose tails share a bank are split over two cycles
  always_comb begin
    logic                  low_found;
    logic                  high_found;
    logic [PORT_IDX_W-1:0] low;
    logic [PORT_IDX_W-1:0] high;

    for (int p = 0; p < NUM_PORTS; p++) begin
      fin_ready[p] = (port_disc[p].valid && !port_rel[p].valid && !port_upd[p].valid)
          || ((port_rel[p].valid || port_upd[p].valid) && egr_room);
    end

    low_found  = 1'b0;
    high_found = 1'b0;
    low        = '0;
    high       = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (fin_ready[p]) begin
        low_found = 1'b1;
        low       = PORT_IDX_W'(p);
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (fin_ready[p]) begin
        high_found = 1'b1;
        high       = PORT_IDX_W'(p);
      end
    end
    high_found = high_found && high != low
        && !(port_upd[low].valid && port_upd[high].valid
             && port_upd[low].tail[BANK_W-1:0] == port_upd[high].tail[BANK_W-1:0]);

    fin_ack = '0;
    disc_nxt = '0;
    egr_rel_nxt = '0;
    upd_nxt = '0;
    if (low_found) begin
      fin_ack[low]   = 1'b1;
      disc_nxt[0]    = port_disc[low];
      egr_rel_nxt[0] = port_rel[low];
      upd_nxt[0]     = port_upd[low];
    end
    if (high_found) begin
      fin_ack[high]  = 1'b1;
      disc_nxt[1]    = port_disc[high];
      egr_rel_nxt[1] = port_rel[high];
      upd_nxt[1]     = port_upd[high];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r      <= '0;
      rel_first_r <= 1'b0;
      disc_r      <= '0;
      egr_rel_r   <= '0;
      upd_r       <= '0;
    end else begin
      free_r      <= free_nxt;
      rel_first_r <= rel_first_nxt;
      disc_r      <= disc_nxt;
      egr_rel_r   <= egr_rel_nxt;
      upd_r       <= upd_nxt;
    end
  end

  assign o_free     = free_r;
  assign o_disc_evt = disc_r;
  assign o_ref_upd  = upd_r;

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

  a_ret_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_rd_ret[0].valid || 32'(i_rd_ret[0].port) < NUM_PORTS)
    && (!i_rd_ret[1].valid || 32'(i_rd_ret[1].port) < NUM_PORTS));

  a_desc_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_deq_desc[0].valid || 32'(i_deq_desc[0].qid >> CLASS_BITS) < NUM_PORTS)
    && (!i_deq_desc[1].valid || 32'(i_deq_desc[1].qid >> CLASS_BITS) < NUM_PORTS));

  // detected errors
  assign o_error = 1'b0;

endmodule
