module tn_csr
  import tn_pkg::*;
#(
  parameter  int unsigned NUM_PORTS   = 16,
  parameter  int unsigned NUM_CELLS   = 32768,
  parameter  int unsigned NUM_CLASSES = 8,
  parameter  int unsigned NUM_GROUPS  = 4096,
  localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
  input  logic                                                  i_clk,
  input  logic                                                  i_rst_n,
  input  logic                                                  i_psel,
  input  logic                                                  i_penable,
  input  logic                                                  i_pwrite,
  input  logic [APB_ADDR_W-1:0]                                 i_paddr,
  input  logic [APB_DATA_W-1:0]                                 i_pwdata,
  input  logic [APB_DATA_W/8-1:0]                               i_pstrb,
  input  logic [2:0]                                            i_pprot,
  output logic [APB_DATA_W-1:0]                                 o_prdata,
  output logic                                                  o_pready,
  output logic                                                  o_pslverr,
  output logic                                                  o_irq,
  input  logic                                                  i_init_done,
  output tn_pg_cfg_t [NUM_CLASSES-1:0]                          o_pg_cfg,
  output tn_q_cfg_t [NUM_CLASSES-1:0]                           o_q_cfg,
  output tn_glb_cfg_t                                           o_glb_cfg,
  output tn_sch_cfg_t [NUM_QUEUES-1:0]                          o_sch_cfg,
  output logic [NUM_PORTS-1:0]                                  o_flush,
  input  logic [NUM_PORTS-1:0]                                  i_port_empty,
  input  logic [NUM_PORTS-1:0]                                  i_port_idle,
  input  logic [NUM_PORTS-1:0]                                  i_port_busy,
  input  tn_drop_evt_t [1:0]                                    i_drop_evt,
  input  tn_drop_evt_t [1:0]                                    i_disc_evt,
  input  tn_mark_evt_t [1:0]                                    i_mark_evt,
  input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0]    i_ing_cells,
  input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0]    i_ing_desc,
  input  logic [NUM_QUEUES-1:0][COUNT_W-1:0]                    i_q_cells,
  input  logic [NUM_QUEUES-1:0][COUNT_W-1:0]                    i_q_desc,
  input  logic [COUNT_W-1:0]                                    i_shared_used,
  input  logic [COUNT_W-1:0]                                    i_headroom_used,
  input  logic [COUNT_W-1:0]                                    i_desc_used,
  input  logic [COUNT_W-1:0]                                    i_free_count
);
  assign o_prdata = '0;
  assign o_pready = 1'b1;
  assign o_pslverr = 1'b0;
  assign o_irq = 1'b0;
  assign o_pg_cfg = '0;
  assign o_q_cfg = '0;
  assign o_glb_cfg = '0;
  assign o_sch_cfg = '0;
  assign o_flush = '0;
endmodule
