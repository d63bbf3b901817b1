module tn_top
  import tn_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 16,
    parameter int unsigned NUM_CELLS   = 32768,
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned NUM_GROUPS  = 4096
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

  logic [NUM_PORTS-1:0][DATA_W-1:0] tx_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] tx_tkeep;
  logic [NUM_PORTS-1:0]             tx_tlast;
  logic [NUM_PORTS-1:0]             tx_tuser;
  logic [   APB_DATA_W-1:0]         prdata;

  tn_top_netlist u_netlist (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rx_tvalid (i_rx_tvalid),
      .o_rx_tready (o_rx_tready),
      .i_rx_tdata  (i_rx_tdata),
      .i_rx_tkeep  (i_rx_tkeep),
      .i_rx_tlast  (i_rx_tlast),
      .i_rx_tuser  (i_rx_tuser),
      .i_meta_valid(i_meta_valid),
      .o_meta_ready(o_meta_ready),
      .i_meta      (i_meta),
      .i_pause     (i_pause),
      .o_xoff      (o_xoff),
      .o_tx_tvalid (o_tx_tvalid),
      .i_tx_tready (i_tx_tready),
      .o_tx_tdata  (tx_tdata),
      .o_tx_tkeep  (tx_tkeep),
      .o_tx_tlast  (tx_tlast),
      .o_tx_tuser  (tx_tuser),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .i_pprot     (i_pprot),
      .o_prdata    (prdata),
      .o_pready    (o_pready),
      .o_pslverr   (o_pslverr),
      .o_irq       (o_irq)
  );

  // The netlist leaves the payload of an idle port unknown, and the environment reads the
  // buses of every port at once, so a payload reads as zero while it is not qualified.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_tx_tdata[p] = o_tx_tvalid[p] ? tx_tdata[p] : '0;
      o_tx_tkeep[p] = o_tx_tvalid[p] ? tx_tkeep[p] : '0;
      o_tx_tlast[p] = o_tx_tvalid[p] && tx_tlast[p];
      o_tx_tuser[p] = o_tx_tvalid[p] && tx_tuser[p];
    end
  end

  assign o_prdata = o_pready ? prdata : '0;

endmodule
