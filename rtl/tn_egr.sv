module tn_egr
  import tn_pkg::*;
#(
  parameter int unsigned NUM_PORTS   = 16,
  parameter int unsigned NUM_CELLS   = 32768,
  parameter int unsigned NUM_CLASSES = 8
) (
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  tn_enq_t [1:0]                      i_deq_desc,
  output logic [NUM_PORTS-1:0]               o_desc_taken,
  input  logic [NUM_PORTS-1:0]               i_flush,
  output logic [NUM_PORTS-1:0]               o_port_idle,
  output logic [NUM_PORTS-1:0]               o_rd_req,
  output logic [NUM_PORTS-1:0][CELL_W-1:0]   o_rd_cell,
  input  logic [NUM_PORTS-1:0]               i_rd_gnt,
  input  tn_rd_ret_t [1:0]                   i_rd_ret,
  input  logic [1:0][CELL_DATA_W-1:0]        i_rd_data,
  input  tn_rel_t [1:0]                      i_rel,
  output logic                               o_rel_ready,
  output tn_lnk_req_t [1:0]                  o_lnk_req,
  input  logic [1:0]                         i_lnk_gnt,
  input  tn_lnk_ret_t [1:0]                  i_lnk_ret,
  output tn_free_t [1:0]                     o_free,
  output tn_drop_evt_t [1:0]                 o_disc_evt,
  output logic [NUM_PORTS-1:0]               o_tx_tvalid,
  input  logic [NUM_PORTS-1:0]               i_tx_tready,
  output logic [NUM_PORTS-1:0][DATA_W-1:0]   o_tx_tdata,
  output logic [NUM_PORTS-1:0][KEEP_W-1:0]   o_tx_tkeep,
  output logic [NUM_PORTS-1:0]               o_tx_tlast,
  output logic [NUM_PORTS-1:0]               o_tx_tuser
);
  assign o_desc_taken = '0;
  assign o_port_idle = '1;
  assign o_rd_req = '0;
  assign o_rd_cell = '0;
  assign o_rel_ready = 1'b0;
  assign o_lnk_req = '0;
  assign o_free = '0;
  assign o_disc_evt = '0;
  assign o_tx_tvalid = '0;
  assign o_tx_tdata = '0;
  assign o_tx_tkeep = '0;
  assign o_tx_tlast = '0;
  assign o_tx_tuser = '0;
endmodule
