module tn_sch_bucket
  import tn_pkg::*;
#(
    localparam int unsigned CHARGE_W = BYTES_W + 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  tn_shaper_cfg_t                i_cfg,
    input  logic                          i_charge,
    input  logic           [CHARGE_W-1:0] i_charge_bytes,
    output logic                          o_credit,
    output logic                          o_debt
);
  localparam int unsigned TOKEN_W = BURST_W + 2;
  localparam int unsigned SUM_W = TOKEN_W + 1;

  typedef logic signed [TOKEN_W-1:0] token_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  token_t                   tokens_r;
  token_t                   tokens_nxt;
  logic   [RATE_FRAC_W-1:0] frac_r;
  logic   [RATE_FRAC_W-1:0] frac_nxt;
  logic                     carry_r;
  logic                     carry_nxt;
  logic                     enabled;
  logic                     enabled_r;
  sum_t                     refill;
  sum_t                     charge;
  token_t                   sum;
  sum_t                     over;
  sum_t                     limit;

  assign enabled = (i_cfg.rate != '0);

  // the carry out of the fraction is added one cycle late, which keeps the
  // whole-byte add short and loses no tokens
  always_comb begin
    {carry_nxt, frac_nxt} = {1'b0, frac_r} + {1'b0, i_cfg.rate[RATE_FRAC_W-1:0]};
    refill = sum_t'({1'b0, i_cfg.rate[RATE_W-1:RATE_FRAC_W]}) + sum_t'({1'b0, carry_r});
    charge = i_charge ? sum_t'({1'b0, i_charge_bytes}) : '0;
    limit = sum_t'({1'b0, i_cfg.burst});

    // the limit test is its own sum beside the update rather than a compare after it
    sum = token_t'(sum_t'(tokens_r) + refill - charge);
    over = sum_t'(tokens_r) + refill - charge - limit;

    if (!enabled) tokens_nxt = token_t'(limit);
    else if (over > 0) tokens_nxt = token_t'(limit);
    else tokens_nxt = sum;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tokens_r  <= '0;
      frac_r    <= '0;
      carry_r   <= 1'b0;
      enabled_r <= 1'b0;
    end else begin
      tokens_r  <= tokens_nxt;
      frac_r    <= enabled ? frac_nxt : '0;
      carry_r   <= enabled && carry_nxt;
      enabled_r <= enabled;
    end
  end

  // The outputs read the enable from a register, which keeps the rate compare out of the
  // path through the arbiter. A rate written to zero ends a debt one cycle late.
  assign o_credit = enabled_r && (tokens_r > 0);
  assign o_debt   = enabled_r && tokens_r[TOKEN_W-1];

  a_debt_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !enabled || (int'(tokens_r) >= -int'(2 * (MAX_PKT_BYTES + WIRE_OVERHEAD))));
endmodule
