module tn_assert_quiet;

  // driven by the testbench while it holds a unit register at a value no correct run reaches
  logic quiet = 1'b0;

  always @(quiet) begin
    if (quiet) $assertoff;
    else $asserton;
  end

endmodule

bind tn_tb tn_assert_quiet u_assert_quiet ();
