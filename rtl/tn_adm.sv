module tn_adm
  import tn_pkg::*;
#(
  parameter  int unsigned NUM_PORTS   = 16,
  parameter  int unsigned NUM_CELLS   = 32768,
  parameter  int unsigned NUM_CLASSES = 8,
  localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
  input  logic                                                  i_clk,
  input  logic                                                  i_rst_n,
  input  tn_pg_cfg_t [NUM_CLASSES-1:0]                          i_pg_cfg,
  input  tn_q_cfg_t [NUM_CLASSES-1:0]                           i_q_cfg,
  input  tn_glb_cfg_t                                           i_glb_cfg,
  input  logic [NUM_PORTS-1:0]                                  i_flush,
  input  tn_charge_t [1:0]                                      i_charge,
  input  tn_free_t [1:0]                                        i_free,
  input  tn_pkt_t [1:0]                                         i_pkt,
  output logic                                                  o_pkt_ready,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                 o_doom,
  output tn_enq_t [1:0]                                         o_enq,
  input  logic                                                  i_enq_ready,
  output tn_rel_t [1:0]                                         o_rel,
  input  logic                                                  i_rel_ready,
  input  tn_enq_t [1:0]                                         i_deq,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                 o_xoff,
  output tn_drop_evt_t [1:0]                                    o_drop_evt,
  output tn_mark_evt_t [1:0]                                    o_mark_evt,
  output logic [NUM_PORTS-1:0]                                  o_port_busy,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0]    o_ing_cells,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0]    o_ing_desc,
  output logic [NUM_QUEUES-1:0][COUNT_W-1:0]                    o_q_cells,
  output logic [NUM_QUEUES-1:0][COUNT_W-1:0]                    o_q_desc,
  output logic [COUNT_W-1:0]                                    o_shared_used,
  output logic [COUNT_W-1:0]                                    o_headroom_used,
  output logic [COUNT_W-1:0]                                    o_desc_used
);
  assign o_pkt_ready = 1'b0;
  assign o_doom = '0;
  assign o_enq = '0;
  assign o_rel = '0;
  assign o_xoff = '0;
  assign o_drop_evt = '0;
  assign o_mark_evt = '0;
  assign o_port_busy = '0;
  assign o_ing_cells = '0;
  assign o_ing_desc = '0;
  assign o_q_cells = '0;
  assign o_q_desc = '0;
  assign o_shared_used = '0;
  assign o_headroom_used = '0;
  assign o_desc_used = '0;
endmodule
