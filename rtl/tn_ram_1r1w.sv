module tn_ram_1r1w #(
  parameter  int unsigned WIDTH  = 32,
  parameter  int unsigned DEPTH  = 256,
  parameter  int unsigned MASK_W = 1,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [MASK_W-1:0] i_wmask,
  input  logic [WIDTH-1:0]  i_wdata
);
  localparam int unsigned SLICE_W = WIDTH / MASK_W;
  logic [WIDTH-1:0] mem[DEPTH];
  always_ff @(posedge i_clk) begin
    if (i_re) o_rdata <= mem[i_raddr];
    if (i_we) begin
      for (int s = 0; s < MASK_W; s++) begin
        if (i_wmask[s]) mem[i_waddr][s*SLICE_W+:SLICE_W] <= i_wdata[s*SLICE_W+:SLICE_W];
      end
    end
  end
endmodule
