module tn_mcr
  import tn_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 16,
    parameter int unsigned NUM_CELLS   = 32768,
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned NUM_GROUPS  = 4096
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    output logic                                         o_init_done,
    input  tn_grp_rd_t    [          1:0]                i_grp_rd,
    output logic          [          1:0][MAX_PORTS-1:0] o_grp_ports,
    input  tn_grp_wr_t                                   i_grp_wr,
    input  tn_grp_rd_t                                   i_grp_rd_req,
    output logic                                         o_grp_rd_ack,
    output logic          [MAX_PORTS-1:0]                o_grp_rd_data,
    output logic                                         o_hold,
    input  tn_pend_t      [          1:0]                i_pend,
    output tn_enq_t       [          1:0]                o_enq,
    input  logic                                         i_enq_ready,
    output tn_pend_done_t [          1:0]                o_pend_done,
    output logic          [NUM_PORTS-1:0]                o_port_busy,
    input  tn_ref_upd_t   [          1:0]                i_ref_upd,
    output tn_ref_ret_t   [          1:0]                o_ref_ret,
    output logic                                         o_error
);

  logic grp_init_done;
  logic ref_init_done;
  logic pend_overflow;
  logic ref_underflow;

  tn_mcr_grp #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_GROUPS(NUM_GROUPS)
  ) u_grp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (grp_init_done),
      .i_grp_rd     (i_grp_rd),
      .o_grp_ports  (o_grp_ports),
      .i_grp_wr     (i_grp_wr),
      .i_grp_rd_req (i_grp_rd_req),
      .o_grp_rd_ack (o_grp_rd_ack),
      .o_grp_rd_data(o_grp_rd_data),
      .o_hold       (o_hold)
  );

  tn_mcr_pend #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_pend (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_pend     (i_pend),
      .o_enq      (o_enq),
      .i_enq_ready(i_enq_ready),
      .o_pend_done(o_pend_done),
      .o_port_busy(o_port_busy),
      .o_overflow (pend_overflow)
  );

  tn_mcr_ref #(
      .NUM_CELLS(NUM_CELLS)
  ) u_ref (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(ref_init_done),
      .i_ref_upd  (i_ref_upd),
      .o_ref_ret  (o_ref_ret),
      .o_underflow(ref_underflow)
  );

  assign o_init_done = grp_init_done && ref_init_done;

  // detected errors
  logic error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) error_r <= 1'b0;
    else error_r <= pend_overflow || ref_underflow;
  end

  assign o_error = error_r;

endmodule
