module tn_sch
  import tn_pkg::*;
#(
  parameter  int unsigned NUM_PORTS   = 16,
  parameter  int unsigned NUM_CLASSES = 8,
  localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  input  tn_sch_cfg_t [NUM_QUEUES-1:0]          i_sch_cfg,
  input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] i_pause,
  input  logic [NUM_PORTS-1:0]                  i_flush,
  input  logic [NUM_QUEUES-1:0]                 i_q_ready,
  output tn_deq_t [1:0]                         o_deq,
  input  tn_enq_t [1:0]                         i_deq_desc,
  input  logic [NUM_PORTS-1:0]                  i_desc_taken
);
  assign o_deq = '0;
endmodule
