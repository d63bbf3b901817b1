module tn_adm_alpha
  import tn_pkg::*;
#(
    localparam int unsigned VALUE_W = COUNT_W + ALPHA_MAX - ALPHA_ONE
) (
    input  logic [ALPHA_W-1:0] i_code,
    input  logic [COUNT_W-1:0] i_free,
    output logic [VALUE_W-1:0] o_value
);
  logic [VALUE_W-1:0] free;

  assign free = VALUE_W'(i_free);

  always_comb begin
    case (i_code)
      4'd0: o_value = free >> 7;
      4'd1: o_value = free >> 6;
      4'd2: o_value = free >> 5;
      4'd3: o_value = free >> 4;
      4'd4: o_value = free >> 3;
      4'd5: o_value = free >> 2;
      4'd6: o_value = free >> 1;
      4'd7: o_value = free;
      4'd8: o_value = free << 1;
      4'd9: o_value = free << 2;
      default: o_value = free << 3;
    endcase
  end
endmodule
