module tn_arb #(
  parameter  int unsigned NUM_REQ = 16,
  parameter  int unsigned NUM_GNT = 2,
  localparam int unsigned IDX_W   = $clog2(NUM_REQ)
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic [NUM_GNT-1:0][NUM_REQ-1:0]   i_req,
  output logic [NUM_GNT-1:0][NUM_REQ-1:0]   o_gnt,
  output logic [NUM_GNT-1:0]                o_gnt_valid,
  output logic [NUM_GNT-1:0][IDX_W-1:0]     o_gnt_idx
);
  assign o_gnt = '0;
  assign o_gnt_valid = '0;
  assign o_gnt_idx = '0;
endmodule
