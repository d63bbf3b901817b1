module tn_buf_grant_formal
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS = 4,
    parameter  int unsigned NUM_CELLS = 16,
    localparam int unsigned WAIT_W    = $clog2(NUM_PORTS) + 1
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    output logic        [NUM_BANKS-1:0]                  o_wr_bank_free,
    input  logic        [NUM_PORTS-1:0]                  i_rd_req,
    input  logic        [NUM_PORTS-1:0][     CELL_W-1:0] i_rd_cell,
    output logic        [NUM_PORTS-1:0]                  o_rd_gnt,
    output tn_rd_ret_t  [          1:0]                  o_rd_ret,
    output logic        [          1:0][     CELL_W-1:0] o_rd_skip,
    output logic        [          1:0][CELL_DATA_W-1:0] o_rd_data,
    input  tn_lnk_req_t [          1:0]                  i_lnk_req,
    output logic        [          1:0]                  o_lnk_gnt,
    output tn_lnk_ret_t [          1:0]                  o_lnk_ret
);

  // the write lanes stay idle, because the scheduler never sees them and the
  // link write queue relies on the ingress write order
  tn_buf #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_buf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_wr_bank_free(o_wr_bank_free),
      .i_wr          ('0),
      .i_wr_data     ('0),
      .i_rd_req      (i_rd_req),
      .i_rd_cell     (i_rd_cell),
      .o_rd_gnt      (o_rd_gnt),
      .o_rd_ret      (o_rd_ret),
      .o_rd_skip     (o_rd_skip),
      .o_rd_data     (o_rd_data),
      .i_lnk_req     (i_lnk_req),
      .o_lnk_gnt     (o_lnk_gnt),
      .o_lnk_ret     (o_lnk_ret)
  );

  // start in reset
  // the solver takes its first state from this initial value
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // cycles each request has waited
  logic [NUM_PORTS-1:0][WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!i_rst_n) wait_r[p] <= '0;
      else if (i_rd_req[p] && !o_rd_gnt[p]) wait_r[p] <= wait_r[p] + 1'b1;
      else wait_r[p] <= '0;
    end
  end

  // cycles each link-only request has waited
  logic [1:0][1:0] lnk_wait_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (!i_rst_n) lnk_wait_r[lane] <= '0;
      else if (i_lnk_req[lane].valid && !o_lnk_gnt[lane])
        lnk_wait_r[lane] <= lnk_wait_r[lane] + 1'b1;
      else lnk_wait_r[lane] <= '0;
    end
  end

  // read-grant bounds
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_bound
    always_comb begin
      if (started_r && i_rst_n) assert (wait_r[p] < WAIT_W'(NUM_PORTS));
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : gen_link_bound
    always_comb begin
      if (started_r && i_rst_n) assert (lnk_wait_r[lane] < 2'd2);
    end
  end

endmodule
