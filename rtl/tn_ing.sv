module tn_ing
  import tn_pkg::*;
#(
  parameter int unsigned NUM_PORTS   = 16,
  parameter int unsigned NUM_CLASSES = 8
) (
  input  logic                                     i_clk,
  input  logic                                     i_rst_n,
  input  logic                                     i_init_done,
  input  logic [NUM_PORTS-1:0]                     i_rx_tvalid,
  output logic [NUM_PORTS-1:0]                     o_rx_tready,
  input  logic [NUM_PORTS-1:0][DATA_W-1:0]         i_rx_tdata,
  input  logic [NUM_PORTS-1:0][KEEP_W-1:0]         i_rx_tkeep,
  input  logic [NUM_PORTS-1:0]                     i_rx_tlast,
  input  logic [NUM_PORTS-1:0]                     i_rx_tuser,
  input  logic [NUM_PORTS-1:0]                     i_meta_valid,
  output logic [NUM_PORTS-1:0]                     o_meta_ready,
  input  tn_meta_t [NUM_PORTS-1:0]                 i_meta,
  output logic [1:0][NUM_PORTS-1:0]                o_arb_req,
  input  logic [1:0][NUM_PORTS-1:0]                i_gnt,
  input  logic [1:0]                               i_alloc_ok,
  input  logic [1:0][CELL_W-1:0]                   i_alloc_cell,
  output logic [1:0]                               o_alloc_take,
  input  logic                                     i_pkt_ready,
  input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]    i_doom,
  output tn_cell_wr_t [1:0]                        o_wr,
  output logic [1:0][CELL_DATA_W-1:0]              o_wr_data,
  output tn_charge_t [1:0]                         o_charge,
  output tn_pkt_t [1:0]                            o_pkt
);
  assign o_rx_tready = '0;
  assign o_meta_ready = '0;
  assign o_arb_req = '0;
  assign o_alloc_take = '0;
  assign o_wr = '0;
  assign o_wr_data = '0;
  assign o_charge = '0;
  assign o_pkt = '0;
endmodule
