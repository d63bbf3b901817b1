module tn_arb_formal #(
    parameter  int unsigned NUM_REQ = 4,
    parameter  int unsigned NUM_GNT = 2,
    localparam int unsigned IDX_W   = $clog2(NUM_REQ)
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [NUM_GNT-1:0][NUM_REQ-1:0] i_req,
    input logic [NUM_REQ-1:0]              i_req_cell,
    input logic [NUM_REQ-1:0]              i_req_last,
    input logic [NUM_GNT-1:0]              i_cell_ok,
    input logic                            i_last_ok
);

  logic [NUM_GNT-1:0][NUM_REQ-1:0] gnt;
  logic [NUM_GNT-1:0] gnt_valid;
  logic [NUM_GNT-1:0][IDX_W-1:0] gnt_idx;

  tn_arb #(
      .NUM_REQ(NUM_REQ),
      .NUM_GNT(NUM_GNT),
      .GNT_REG(1'b1)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_req_cell (i_req_cell),
      .i_req_last (i_req_last),
      .i_cell_ok  (i_cell_ok),
      .i_last_ok  (i_last_ok),
      .o_gnt      (gnt),
      .o_gnt_valid(gnt_valid),
      .o_gnt_idx  (gnt_idx)
  );

  // start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // index output
  for (genvar g = 0; g < NUM_GNT; g++) begin : gen_index
    always_comb begin
      if (started_r && i_rst_n && gnt_valid[g]) assert (gnt[g][gnt_idx[g]]);
    end
  end

endmodule
