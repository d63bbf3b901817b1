module tn_init_sweep #(
    parameter  int unsigned NUM_WORDS = 2048,
    localparam int unsigned WORD_W    = (NUM_WORDS > 1) ? $clog2(NUM_WORDS) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_active,
    output logic [WORD_W-1:0] o_word,
    output logic              o_done
);

  logic active_nxt;
  logic done_nxt;
  logic [WORD_W-1:0] word_nxt;

  always_comb begin
    word_nxt   = o_word;
    active_nxt = o_active;
    done_nxt   = o_done;
    if (o_active) begin
      word_nxt = o_word + 1'b1;
      if (o_word == WORD_W'(NUM_WORDS - 1)) begin
        active_nxt = 1'b0;
        done_nxt   = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_active <= 1'b1;
      o_done   <= 1'b0;
      o_word   <= '0;
    end else begin
      o_active <= active_nxt;
      o_done   <= done_nxt;
      o_word   <= word_nxt;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_active && o_done));

endmodule
