module tn_tb
  import tn_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 16,
    parameter int unsigned NUM_CELLS   = 32768,
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned NUM_GROUPS  = 4096
) (
    input logic clk,
    input logic rst_n,

    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    output logic irq,

    // whole vectors for the monitors
    output logic [            NUM_PORTS-1:0] rx_tvalid_all,
    output logic [            NUM_PORTS-1:0] rx_tready_all,
    output logic [     NUM_PORTS*KEEP_W-1:0] rx_tkeep_all,
    output logic [            NUM_PORTS-1:0] rx_tlast_all,
    output logic [            NUM_PORTS-1:0] meta_valid_all,
    output logic [            NUM_PORTS-1:0] meta_ready_all,
    output logic [NUM_PORTS*NUM_CLASSES-1:0] xoff_all,
    output logic [            NUM_PORTS-1:0] tx_tvalid_all,
    output logic [            NUM_PORTS-1:0] tx_tready_all,
    output logic [     NUM_PORTS*DATA_W-1:0] tx_tdata_all,
    output logic [     NUM_PORTS*KEEP_W-1:0] tx_tkeep_all,
    output logic [            NUM_PORTS-1:0] tx_tlast_all,
    output logic [            NUM_PORTS-1:0] tx_tuser_all
);

  logic     [NUM_PORTS-1:0][     DATA_W-1:0] rx_tdata_all;
  logic     [NUM_PORTS-1:0]                  rx_tuser_all;
  tn_meta_t [NUM_PORTS-1:0]                  meta_all;
  logic     [NUM_PORTS-1:0][NUM_CLASSES-1:0] pause_all;

  // per-port names that AxiStreamBus.from_prefix can find
  // the inputs below are driven by the cocotb testbench and the outputs read by it
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic                   rx_tvalid;
    logic                   rx_tready;
    logic [     DATA_W-1:0] rx_tdata;
    logic [     KEEP_W-1:0] rx_tkeep;
    logic                   rx_tlast;
    logic                   rx_tuser;
    logic                   meta_valid;
    logic                   meta_ready;
    logic                   meta_mcast;
    logic [    GROUP_W-1:0] meta_dest;
    logic [    CLASS_W-1:0] meta_tc;
    logic [            1:0] meta_color;
    logic                   meta_ecn;
    logic [    CLASS_W-1:0] meta_pg;
    logic [NUM_CLASSES-1:0] pause;
    logic [NUM_CLASSES-1:0] xoff;
    logic                   tx_tvalid;
    logic                   tx_tready;
    logic [     DATA_W-1:0] tx_tdata;
    logic [     KEEP_W-1:0] tx_tkeep;
    logic                   tx_tlast;
    logic                   tx_tuser;

    assign rx_tvalid_all[p]               = rx_tvalid;
    assign rx_tready                      = rx_tready_all[p];
    assign rx_tdata_all[p]                = rx_tdata;
    assign rx_tkeep_all[p*KEEP_W+:KEEP_W] = rx_tkeep;
    assign rx_tlast_all[p]                = rx_tlast;
    assign rx_tuser_all[p]                = rx_tuser;

    assign meta_valid_all[p]              = meta_valid;
    assign meta_ready                     = meta_ready_all[p];
    assign meta_all[p].mcast              = meta_mcast;
    assign meta_all[p].dest               = meta_dest;
    assign meta_all[p].tc                 = meta_tc;
    assign meta_all[p].color              = tn_color_e'(meta_color);
    assign meta_all[p].ecn                = meta_ecn;
    assign meta_all[p].pg                 = meta_pg;

    assign pause_all[p]                   = pause;
    assign xoff                           = xoff_all[p*NUM_CLASSES+:NUM_CLASSES];

    assign tx_tvalid                      = tx_tvalid_all[p];
    assign tx_tready_all[p]               = tx_tready;
    assign tx_tdata                       = tx_tdata_all[p*DATA_W+:DATA_W];
    assign tx_tkeep                       = tx_tkeep_all[p*KEEP_W+:KEEP_W];
    assign tx_tlast                       = tx_tlast_all[p];
    assign tx_tuser                       = tx_tuser_all[p];
  end
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */

  tn_top #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CELLS  (NUM_CELLS),
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_GROUPS (NUM_GROUPS)
  ) u_top (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_rx_tvalid (rx_tvalid_all),
      .o_rx_tready (rx_tready_all),
      .i_rx_tdata  (rx_tdata_all),
      .i_rx_tkeep  (rx_tkeep_all),
      .i_rx_tlast  (rx_tlast_all),
      .i_rx_tuser  (rx_tuser_all),
      .i_meta_valid(meta_valid_all),
      .o_meta_ready(meta_ready_all),
      .i_meta      (meta_all),
      .i_pause     (pause_all),
      .o_xoff      (xoff_all),
      .o_tx_tvalid (tx_tvalid_all),
      .i_tx_tready (tx_tready_all),
      .o_tx_tdata  (tx_tdata_all),
      .o_tx_tkeep  (tx_tkeep_all),
      .o_tx_tlast  (tx_tlast_all),
      .o_tx_tuser  (tx_tuser_all),
      .i_psel      (apb_psel),
      .i_penable   (apb_penable),
      .i_pwrite    (apb_pwrite),
      .i_paddr     (apb_paddr),
      .i_pwdata    (apb_pwdata),
      .i_pstrb     (apb_pstrb),
      .i_pprot     (apb_pprot),
      .o_prdata    (apb_prdata),
      .o_pready    (apb_pready),
      .o_pslverr   (apb_pslverr),
      .o_irq       (irq)
  );

endmodule
