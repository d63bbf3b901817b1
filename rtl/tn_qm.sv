module tn_qm
  import tn_pkg::*;
#(
  parameter  int unsigned NUM_PORTS   = 16,
  parameter  int unsigned NUM_CELLS   = 32768,
  parameter  int unsigned NUM_CLASSES = 8,
  localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  output logic                        o_init_done,
  input  tn_enq_t [3:0]               i_enq,
  output logic                        o_enq_ready,
  output logic [NUM_QUEUES-1:0]       o_q_ready,
  input  tn_deq_t [1:0]               i_deq,
  output tn_enq_t [1:0]               o_deq_desc,
  output logic [NUM_PORTS-1:0]        o_port_empty
);
  assign o_init_done = 1'b0;
  assign o_enq_ready = 1'b0;
  assign o_q_ready = '0;
  assign o_deq_desc = '0;
  assign o_port_empty = '1;
endmodule
