module tn_ram_sp #(
  parameter  int unsigned WIDTH = 1024,
  parameter  int unsigned DEPTH = 4096,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);
  logic [WIDTH-1:0] mem[DEPTH];
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem[i_addr] <= i_wdata;
      else o_rdata <= mem[i_addr];
    end
  end
endmodule
