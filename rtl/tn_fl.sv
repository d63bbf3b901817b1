module tn_fl
  import tn_pkg::*;
#(
  parameter int unsigned NUM_CELLS = 32768
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  output logic                       o_init_done,
  input  logic [NUM_BANKS-1:0]       i_bank_free,
  output logic [1:0]                 o_alloc_ok,
  output logic [1:0][CELL_W-1:0]     o_alloc_cell,
  input  logic [1:0]                 i_alloc_take,
  input  tn_free_t [1:0]             i_free,
  output logic [COUNT_W-1:0]         o_free_count
);
  assign o_init_done = 1'b0;
  assign o_alloc_ok = '0;
  assign o_alloc_cell = '0;
  assign o_free_count = '0;
endmodule
