module tn_buf
  import tn_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 16,
  parameter int unsigned NUM_CELLS = 32768
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  output logic [NUM_BANKS-1:0]                o_wr_bank_free,
  input  tn_cell_wr_t [1:0]                   i_wr,
  input  logic [1:0][CELL_DATA_W-1:0]         i_wr_data,
  input  logic [NUM_PORTS-1:0]                i_rd_req,
  input  logic [NUM_PORTS-1:0][CELL_W-1:0]    i_rd_cell,
  output logic [NUM_PORTS-1:0]                o_rd_gnt,
  output tn_rd_ret_t [1:0]                    o_rd_ret,
  output logic [1:0][CELL_DATA_W-1:0]         o_rd_data,
  input  tn_lnk_req_t [1:0]                   i_lnk_req,
  output logic [1:0]                          o_lnk_gnt,
  output tn_lnk_ret_t [1:0]                   o_lnk_ret
);
  assign o_wr_bank_free = '0;
  assign o_rd_gnt = '0;
  assign o_rd_ret = '0;
  assign o_rd_data = '0;
  assign o_lnk_gnt = '0;
  assign o_lnk_ret = '0;
endmodule
