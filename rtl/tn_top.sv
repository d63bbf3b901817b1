module tn_top
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CELLS   = 32768,
    parameter  int unsigned NUM_CLASSES = 8,
    parameter  int unsigned NUM_GROUPS  = 4096,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [NUM_PORTS-1:0]             i_rx_tvalid,
    output logic [NUM_PORTS-1:0]             o_rx_tready,
    input  logic [NUM_PORTS-1:0][DATA_W-1:0] i_rx_tdata,
    input  logic [NUM_PORTS-1:0][KEEP_W-1:0] i_rx_tkeep,
    input  logic [NUM_PORTS-1:0]             i_rx_tlast,
    input  logic [NUM_PORTS-1:0]             i_rx_tuser,

    input  logic     [NUM_PORTS-1:0] i_meta_valid,
    output logic     [NUM_PORTS-1:0] o_meta_ready,
    input  tn_meta_t [NUM_PORTS-1:0] i_meta,

    input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_pause,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] o_xoff,

    output logic [NUM_PORTS-1:0]             o_tx_tvalid,
    input  logic [NUM_PORTS-1:0]             i_tx_tready,
    output logic [NUM_PORTS-1:0][DATA_W-1:0] o_tx_tdata,
    output logic [NUM_PORTS-1:0][KEEP_W-1:0] o_tx_tkeep,
    output logic [NUM_PORTS-1:0]             o_tx_tlast,
    output logic [NUM_PORTS-1:0]             o_tx_tuser,

    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,

    output logic o_irq
);

  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);

  // initialization
  logic                                                         fl_init_done;
  logic                                                         qm_init_done;
  logic                                                         mcr_init_done;
  logic                                                         init_done;

  // cell write path
  logic         [           1:0][   NUM_PORTS-1:0]              arb_req;
  logic         [ NUM_PORTS-1:0]                                arb_cell;
  logic         [ NUM_PORTS-1:0]                                arb_last;
  logic         [ NUM_PORTS-1:0]                                gnt_cell;
  logic         [           1:0][   NUM_PORTS-1:0]              arb_gnt;
  logic         [           1:0]                                arb_gnt_valid;
  logic         [           1:0][  PORT_IDX_W-1:0]              arb_gnt_idx;
  logic         [ NUM_BANKS-1:0]                                wr_bank_free;
  logic         [ NUM_BANKS-1:0]                                wr_bank_free_next;
  logic         [           1:0]                                alloc_sure;
  logic         [           1:0]                                alloc_ok;
  logic         [           1:0][      CELL_W-1:0]              alloc_cell;
  logic         [           1:0]                                alloc_take;
  tn_cell_wr_t  [           1:0]                                cell_wr;
  logic         [           1:0][ CELL_DATA_W-1:0]              cell_wr_data;
  tn_charge_t   [           1:0]                                charge;
  tn_pkt_t      [           1:0]                                pkt;
  logic         [   COUNT_W-1:0]                                free_count;

  // cell read path
  logic         [ NUM_PORTS-1:0]                                rd_req;
  logic         [ NUM_PORTS-1:0][      CELL_W-1:0]              rd_cell;
  logic         [ NUM_PORTS-1:0]                                rd_gnt;
  tn_rd_ret_t   [           1:0]                                rd_ret;
  logic         [           1:0][      CELL_W-1:0]              rd_skip;
  logic         [           1:0][ CELL_DATA_W-1:0]              rd_data;
  tn_lnk_req_t  [           1:0]                                lnk_req;
  logic         [           1:0]                                lnk_gnt;
  tn_lnk_ret_t  [           1:0]                                lnk_ret;
  tn_free_t     [           1:0]                                cell_free;
  tn_ref_upd_t  [           1:0]                                ref_upd;
  tn_ref_ret_t  [           1:0]                                ref_ret;

  // admission and queues
  logic                                                         pkt_ready;
  logic         [ NUM_PORTS-1:0][ NUM_CLASSES-1:0]              doom;
  tn_enq_t      [           1:0]                                adm_enq;
  tn_enq_t      [           3:0]                                qm_enq;
  logic                                                         enq_ready;
  tn_rel_t      [           1:0]                                rel;
  logic                                                         rel_ready;
  logic         [NUM_QUEUES-1:0]                                q_ready;
  logic         [NUM_QUEUES-1:0]                                q_backlog;
  tn_deq_t      [           1:0]                                deq;
  tn_enq_t      [           1:0]                                deq_desc;
  logic         [ NUM_PORTS-1:0]                                desc_taken;
  logic         [ NUM_PORTS-1:0][EGR_CREDIT_W-1:0]              rel_credit;

  // configuration, status and counters
  tn_glb_cfg_t                                                  glb_cfg;
  tn_sch_cfg_t  [NUM_QUEUES-1:0]                                sch_cfg;
  logic         [ NUM_PORTS-1:0]                                flush;
  logic         [ NUM_PORTS-1:0]                                port_empty;
  logic         [ NUM_PORTS-1:0]                                port_idle;
  logic         [ NUM_PORTS-1:0]                                port_busy;
  logic         [ NUM_PORTS-1:0]                                adm_port_busy;
  tn_drop_evt_t [           1:0]                                drop_evt;
  tn_drop_evt_t [           1:0]                                disc_evt;
  tn_mark_evt_t [           1:0]                                mark_evt;
  logic         [ NUM_PORTS-1:0][ NUM_CLASSES-1:0][COUNT_W-1:0] ing_cells;
  logic         [ NUM_PORTS-1:0][ NUM_CLASSES-1:0][COUNT_W-1:0] ing_desc;
  logic         [NUM_QUEUES-1:0][     COUNT_W-1:0]              q_cells;
  logic         [NUM_QUEUES-1:0][     COUNT_W-1:0]              q_desc;
  logic         [   COUNT_W-1:0]                                shared_used;
  logic         [   COUNT_W-1:0]                                headroom_used;
  logic         [   COUNT_W-1:0]                                desc_used;

  assign init_done = fl_init_done & qm_init_done & mcr_init_done;

  // detected errors, one bit per unit
  logic fl_error;
  logic buf_error;
  logic adm_error;
  logic mcr_error;
  logic qm_error;
  logic egr_error;
  logic [ERROR_W-1:0] error;

  always_comb begin
    error                = '0;
    error[ERR_ADM_COUNT] = adm_error;
    error[ERR_FL]        = fl_error;
    error[ERR_BUF_LINK]  = buf_error;
    error[ERR_QM]        = qm_error;
    error[ERR_MCR]       = mcr_error;
    error[ERR_EGR]       = egr_error;
  end

  tn_ing #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_ing (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init_done (init_done),
      .i_rx_tvalid (i_rx_tvalid),
      .o_rx_tready (o_rx_tready),
      .i_rx_tdata  (i_rx_tdata),
      .i_rx_tkeep  (i_rx_tkeep),
      .i_rx_tlast  (i_rx_tlast),
      .i_rx_tuser  (i_rx_tuser),
      .i_meta_valid(i_meta_valid),
      .o_meta_ready(o_meta_ready),
      .i_meta      (i_meta),
      .o_arb_req   (arb_req),
      .o_arb_cell  (arb_cell),
      .o_arb_last  (arb_last),
      .i_gnt       (arb_gnt),
      .o_gnt_cell  (gnt_cell),
      .i_alloc_cell(alloc_cell),
      .i_pkt_ready (pkt_ready),
      .i_doom      (doom),
      .o_wr        (cell_wr),
      .o_wr_data   (cell_wr_data),
      .o_charge    (charge),
      .o_pkt       (pkt)
  );

  tn_arb #(
      .NUM_REQ(NUM_PORTS),
      .NUM_GNT(2),
      .GNT_REG(1'b1)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (arb_req),
      .i_req_cell (arb_cell),
      .i_req_last (arb_last),
      .i_cell_ok  (alloc_sure),
      .i_last_ok  (pkt_ready),
      .o_gnt      (arb_gnt),
      .o_gnt_valid(arb_gnt_valid),
      .o_gnt_idx  (arb_gnt_idx)
  );

  // a granted lane takes its cell when the port's granted request writes one
  always_comb begin
    for (int g = 0; g < 2; g++) alloc_take[g] = |(arb_gnt[g] & gnt_cell);
  end

  tn_fl #(
      .NUM_CELLS(NUM_CELLS)
  ) u_fl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_init_done     (fl_init_done),
      .i_bank_free     (wr_bank_free),
      .i_bank_free_next(wr_bank_free_next),
      .o_alloc_sure    (alloc_sure),
      .o_alloc_ok      (alloc_ok),
      .o_alloc_cell    (alloc_cell),
      .i_alloc_take    (alloc_take),
      .i_free          (cell_free),
      .o_free_count    (free_count),
      .o_error         (fl_error)
  );

  tn_buf #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_buf (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_wr_bank_free     (wr_bank_free),
      .o_wr_bank_free_next(wr_bank_free_next),
      .i_wr               (cell_wr),
      .i_wr_data          (cell_wr_data),
      .i_rd_req           (rd_req),
      .i_rd_cell          (rd_cell),
      .o_rd_gnt           (rd_gnt),
      .o_rd_ret           (rd_ret),
      .o_rd_skip          (rd_skip),
      .o_rd_data          (rd_data),
      .i_lnk_req          (lnk_req),
      .o_lnk_gnt          (lnk_gnt),
      .o_lnk_ret          (lnk_ret),
      .o_error            (buf_error)
  );

  // watchdog and shapers
  logic [WD_PRESCALE_W-1:0] wd_prescale;
  tn_wd_class_cfg_t [NUM_CLASSES-1:0] wd_cfg;
  logic [NUM_QUEUES-1:0] wd_drop;
  logic [NUM_QUEUES-1:0] wd_fwd;
  logic [NUM_QUEUES-1:0] wd_storm_evt;
  logic [NUM_QUEUES-1:0] wd_restore_evt;
  tn_shaper_cfg_t [NUM_PORTS-1:0] port_shaper;

  // threshold profiles
  tn_pg_cfg_t [NUM_PROFILES-1:0] pg_profile_cfg;
  tn_q_cfg_t [NUM_PROFILES-1:0] q_profile_cfg;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][PROFILE_W-1:0] pg_profile;
  logic [NUM_QUEUES-1:0][PROFILE_W-1:0] q_profile;

  // multicast
  tn_grp_rd_t [1:0] grp_rd;
  logic [1:0][MAX_PORTS-1:0] grp_ports;
  tn_grp_wr_t grp_wr;
  tn_grp_rd_t grp_rd_req;
  logic grp_rd_ack;
  logic [MAX_PORTS-1:0] grp_rd_data;
  logic grp_hold;
  tn_pend_t [1:0] pend;
  tn_pend_done_t [1:0] pend_done;
  tn_enq_t [1:0] mcr_enq;
  logic [NUM_PORTS-1:0] mcr_port_busy;
  tn_copy_drop_t [1:0] copy_drop;
  /* verilator lint_off UNUSEDSIGNAL */
  // tn_adm gives the entry count in COUNT_W bits, but it never passes PEND_DEPTH
  logic [COUNT_W-1:0] pend_used;
  /* verilator lint_on UNUSEDSIGNAL */

  tn_adm #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CELLS  (NUM_CELLS),
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_GROUPS (NUM_GROUPS)
  ) u_adm (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pg_cfg       (pg_profile_cfg),
      .i_q_cfg        (q_profile_cfg),
      .i_pg_profile   (pg_profile),
      .i_q_profile    (q_profile),
      .i_glb_cfg      (glb_cfg),
      .i_flush        (flush),
      .i_wd_drop      (wd_drop),
      .i_charge       (charge),
      .i_free         (cell_free),
      .i_pkt          (pkt),
      .o_pkt_ready    (pkt_ready),
      .i_hold         (grp_hold),
      .o_grp_rd       (grp_rd),
      .i_grp_ports    (grp_ports),
      .o_doom         (doom),
      .o_enq          (adm_enq),
      .i_enq_ready    (enq_ready),
      .o_pend         (pend),
      .i_pend_done    (pend_done),
      .o_pend_used    (pend_used),
      .o_rel          (rel),
      .i_rel_ready    (rel_ready),
      .i_deq          (deq_desc),
      .o_xoff         (o_xoff),
      .o_drop_evt     (drop_evt),
      .o_copy_drop    (copy_drop),
      .o_mark_evt     (mark_evt),
      .o_port_busy    (adm_port_busy),
      .o_ing_cells    (ing_cells),
      .o_ing_desc     (ing_desc),
      .o_q_cells      (q_cells),
      .o_q_desc       (q_desc),
      .o_shared_used  (shared_used),
      .o_headroom_used(headroom_used),
      .o_desc_used    (desc_used),
      .o_error        (adm_error)
  );

  tn_mcr #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CELLS  (NUM_CELLS),
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_GROUPS (NUM_GROUPS)
  ) u_mcr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (mcr_init_done),
      .i_grp_rd     (grp_rd),
      .o_grp_ports  (grp_ports),
      .i_grp_wr     (grp_wr),
      .i_grp_rd_req (grp_rd_req),
      .o_grp_rd_ack (grp_rd_ack),
      .o_grp_rd_data(grp_rd_data),
      .o_hold       (grp_hold),
      .i_pend       (pend),
      .o_enq        (mcr_enq),
      .i_enq_ready  (enq_ready),
      .o_pend_done  (pend_done),
      .o_port_busy  (mcr_port_busy),
      .i_ref_upd    (ref_upd),
      .o_ref_ret    (ref_ret),
      .o_error      (mcr_error)
  );

  assign qm_enq[1:0] = adm_enq;
  assign qm_enq[3:2] = mcr_enq;
  assign port_busy   = adm_port_busy | mcr_port_busy;

  tn_qm #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CELLS  (NUM_CELLS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_qm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_init_done (qm_init_done),
      .i_enq       (qm_enq),
      .o_enq_ready (enq_ready),
      .o_q_ready   (q_ready),
      .o_q_backlog (q_backlog),
      .i_deq       (deq),
      .o_deq_desc  (deq_desc),
      .o_port_empty(port_empty),
      .o_error     (qm_error)
  );

  tn_sch #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_sch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sch_cfg    (sch_cfg),
      .i_port_shaper(port_shaper),
      .i_pause      (i_pause),
      .i_flush      (flush),
      .i_wd_fwd     (wd_fwd),
      .i_wd_drop    (wd_drop),
      .i_q_ready    (q_ready),
      .i_q_backlog  (q_backlog),
      .o_deq        (deq),
      .i_deq_desc   (deq_desc),
      .i_desc_taken (desc_taken),
      .i_rel_credit (rel_credit),
      .i_port_idle  (port_idle)
  );

  tn_wd #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_wd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wd_prescale   (wd_prescale),
      .i_wd_cfg        (wd_cfg),
      .i_pause         (i_pause),
      .i_q_backlog     (q_backlog),
      .i_flush         (flush),
      .o_wd_drop       (wd_drop),
      .o_wd_fwd        (wd_fwd),
      .o_wd_storm_evt  (wd_storm_evt),
      .o_wd_restore_evt(wd_restore_evt)
  );

  tn_egr #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CELLS  (NUM_CELLS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_egr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_deq_desc  (deq_desc),
      .o_desc_taken(desc_taken),
      .o_rel_credit(rel_credit),
      .i_flush     (flush),
      .i_wd_drop   (wd_drop),
      .o_port_idle (port_idle),
      .o_rd_req    (rd_req),
      .o_rd_cell   (rd_cell),
      .i_rd_gnt    (rd_gnt),
      .i_rd_ret    (rd_ret),
      .i_rd_skip   (rd_skip),
      .i_rd_data   (rd_data),
      .i_rel       (rel),
      .o_rel_ready (rel_ready),
      .o_lnk_req   (lnk_req),
      .i_lnk_gnt   (lnk_gnt),
      .i_lnk_ret   (lnk_ret),
      .o_free      (cell_free),
      .o_disc_evt  (disc_evt),
      .o_ref_upd   (ref_upd),
      .i_ref_ret   (ref_ret),
      .o_tx_tvalid (o_tx_tvalid),
      .i_tx_tready (i_tx_tready),
      .o_tx_tdata  (o_tx_tdata),
      .o_tx_tkeep  (o_tx_tkeep),
      .o_tx_tlast  (o_tx_tlast),
      .o_tx_tuser  (o_tx_tuser),
      .o_error     (egr_error)
  );

  tn_csr #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CELLS  (NUM_CELLS),
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_GROUPS (NUM_GROUPS)
  ) u_csr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_irq           (o_irq),
      .i_init_done     (init_done),
      .o_glb_cfg       (glb_cfg),
      .o_pg_cfg        (pg_profile_cfg),
      .o_q_cfg         (q_profile_cfg),
      .o_sch_cfg       (sch_cfg),
      .o_flush         (flush),
      .i_port_empty    (port_empty),
      .i_port_idle     (port_idle),
      .i_port_busy     (port_busy),
      .i_grp_rd_ack    (grp_rd_ack),
      .i_grp_rd_data   (grp_rd_data),
      .i_pend_used     (PEND_CNT_W'(pend_used)),
      .i_wd_storm_evt  (wd_storm_evt),
      .i_wd_restore_evt(wd_restore_evt),
      .i_wd_state      (wd_drop | wd_fwd),
      .i_error         (error),
      .i_drop_evt      (drop_evt),
      .i_disc_evt      (disc_evt),
      .i_copy_drop     (copy_drop),
      .i_mark_evt      (mark_evt),
      .i_ing_cells     (ing_cells),
      .i_ing_desc      (ing_desc),
      .i_q_cells       (q_cells),
      .i_q_desc        (q_desc),
      .i_shared_used   (shared_used),
      .i_headroom_used (headroom_used),
      .i_desc_used     (desc_used),
      .i_free_count    (free_count),
      .o_pg_profile    (pg_profile),
      .o_q_profile     (q_profile),
      .o_port_shaper   (port_shaper),
      .o_wd_prescale   (wd_prescale),
      .o_wd_cfg        (wd_cfg),
      .o_grp_wr        (grp_wr),
      .o_grp_rd_req    (grp_rd_req)
  );

  // at most two banks read per cycle, which the promises of tn_fl rely on
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(~wr_bank_free_next) <= 2);

  // write grants agree with their summaries
  for (genvar g = 0; g < 2; g++) begin : g_gnt_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !alloc_take[g] || alloc_ok[g]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arb_gnt_valid[g] == (arb_gnt[g] != '0));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arb_gnt_valid[g] |-> arb_gnt[g] == (NUM_PORTS'(1) << arb_gnt_idx[g]));
  end

endmodule
