module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wmask_in,
    input  wire [63:0] wdata_in
);

  reg [63:0] mem[0:127];
  integer bit_index;

  // Bits written in the cycle of a read of the same word are returned
  // inverted, because the Liberty does not define them. Bits outside the
  // write mask read their stored value. Both clocks are taken as one.
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && waddr_in == raddr_in) rdata_out <= mem[raddr_in] ^ wmask_in;
      else rdata_out <= mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index]) mem[waddr_in][bit_index] <= wdata_in[bit_index];
      end
    end
  end

endmodule
