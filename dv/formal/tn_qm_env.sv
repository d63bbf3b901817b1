module tn_qm_env
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES = 4,
    localparam int unsigned Q_W        = $clog2(NUM_QUEUES)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  tn_enq_t [           3:0] i_enq,
    input  tn_deq_t [           1:0] i_deq,
    input  logic                     i_init_done,
    input  logic                     i_enq_ready,
    input  logic    [NUM_QUEUES-1:0] i_q_ready,
    output logic                     o_started,
    output logic    [           4:0] o_skid,
    output tn_deq_t [           1:0] o_last_deq
);

  // start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // entries sent since o_enq_ready fell
  logic [4:0] skid_r;
  logic [2:0] enq_count;

  always_comb begin
    enq_count = '0;
    for (int k = 0; k < 4; k++) enq_count = enq_count + 3'(i_enq[k].valid);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_enq_ready) skid_r <= '0;
    else skid_r <= skid_r + 5'(enq_count);
  end

  // dequeues of the previous cycle
  tn_deq_t [1:0] last_deq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_deq_r <= '0;
    else last_deq_r <= i_deq;
  end

  assign o_started  = started_r;
  assign o_skid     = skid_r;
  assign o_last_deq = last_deq_r;

  // legal environment
`ifdef FORMAL
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    for (int k = 0; k < 4; k++) begin
      if (i_enq[k].valid) begin
        assume (i_rst_n && i_init_done);
        assume (32'(i_enq[k].qid) < NUM_QUEUES);
      end
    end
    if (!i_enq_ready) assume (32'(skid_r) + 32'(enq_count) <= PKT_SKID);
    for (int k = 0; k < 2; k++) begin
      if (i_deq[k].valid) begin
        assume (i_rst_n);
        assume (32'(i_deq[k].qid) < NUM_QUEUES);
        assume (i_q_ready[i_deq[k].qid[Q_W-1:0]]);
        for (int j = 0; j < 2; j++) begin
          assume (!last_deq_r[j].valid || last_deq_r[j].qid != i_deq[k].qid);
        end
      end
    end
    if (i_deq[0].valid && i_deq[1].valid) assume (i_deq[0].qid != i_deq[1].qid);
  end
`endif

endmodule
