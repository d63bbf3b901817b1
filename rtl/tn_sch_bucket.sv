module tn_sch_bucket
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned CLASS_SH    = $clog2(NUM_CLASSES),
    localparam int unsigned CHARGE_W    = BYTES_W + 1
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  tn_shaper_cfg_t [NUM_QUEUES-1:0]               i_min_cfg,
    input  tn_shaper_cfg_t [NUM_QUEUES-1:0]               i_max_cfg,
    input  tn_shaper_cfg_t [ NUM_PORTS-1:0]               i_port_cfg,
    input  logic           [ NUM_PORTS-1:0]               i_charge,
    input  logic           [ NUM_PORTS-1:0][CLASS_SH-1:0] i_charge_class,
    input  logic           [ NUM_PORTS-1:0]               i_charge_min,
    input  logic           [ NUM_PORTS-1:0][CHARGE_W-1:0] i_charge_bytes,
    output logic           [NUM_QUEUES-1:0]               o_min_credit,
    output logic           [NUM_QUEUES-1:0]               o_max_debt,
    output logic           [ NUM_PORTS-1:0]               o_port_debt,
    output logic           [NUM_QUEUES-1:0]               o_max_on,
    output logic           [ NUM_PORTS-1:0]               o_port_on
);
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned SWEEP_SH = PORT_IDX_W;
  localparam int unsigned FRAC_W = RATE_FRAC_W - SWEEP_SH;
  localparam int unsigned TOKEN_W = BURST_W + 2;
  localparam int unsigned SUM_W = TOKEN_W + 1;
  localparam int unsigned MAX_SLOT = NUM_CLASSES;
  localparam int unsigned PORT_SLOT = 2 * NUM_CLASSES;
  localparam int unsigned NUM_SLOTS = 2 * NUM_CLASSES + 1;

  typedef logic signed [TOKEN_W-1:0] token_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // every port owns NUM_SLOTS buckets: the minimum shapers, the maximum shapers, the port shaper
  tn_shaper_cfg_t [NUM_PORTS-1:0][NUM_SLOTS-1:0] cfg;
  token_t         [NUM_PORTS-1:0][NUM_SLOTS-1:0] tokens_r;
  token_t         [NUM_PORTS-1:0][NUM_SLOTS-1:0] tokens_nxt;
  logic           [NUM_PORTS-1:0][NUM_SLOTS-1:0] on_r;
  logic           [NUM_PORTS-1:0][NUM_SLOTS-1:0] on_nxt;
  logic           [NUM_PORTS-1:0][NUM_SLOTS-1:0] hit;
  logic           [NUM_PORTS-1:0]                sweep_r;
  logic           [   FRAC_W-1:0]                pass_r;
  logic           [   FRAC_W-1:0]                threshold;

  token_t         [NUM_PORTS-1:0][NUM_SLOTS-1:0] charged;
  token_t         [NUM_SLOTS-1:0]                swept;
  logic           [NUM_SLOTS-1:0]                swept_on;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        cfg[p][c] = i_min_cfg[p*NUM_CLASSES+c];
        cfg[p][MAX_SLOT+c] = i_max_cfg[p*NUM_CLASSES+c];
      end
      cfg[p][PORT_SLOT] = i_port_cfg[p];
    end
  end

  // buckets a charge applies to, none of them while off
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        hit[p][c] = i_charge[p] && i_charge_min[p] && (i_charge_class[p] == CLASS_SH'(c))
            && on_r[p][c];
        hit[p][MAX_SLOT+c] = i_charge[p] && (i_charge_class[p] == CLASS_SH'(c))
            && on_r[p][MAX_SLOT+c];
      end
      hit[p][PORT_SLOT] = i_charge[p] && on_r[p][PORT_SLOT];
    end
  end

  // charges outside the sweep, one class of a port at a time
  always_comb begin
    token_t min_tokens;
    token_t max_tokens;
    for (int p = 0; p < NUM_PORTS; p++) begin
      min_tokens = '0;
      max_tokens = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (i_charge_class[p] == CLASS_SH'(c)) begin
          min_tokens = min_tokens | tokens_r[p][c];
          max_tokens = max_tokens | tokens_r[p][MAX_SLOT+c];
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        charged[p][c] = min_tokens - token_t'(i_charge_bytes[p]);
        charged[p][MAX_SLOT+c] = max_tokens - token_t'(i_charge_bytes[p]);
      end
      charged[p][PORT_SLOT] = tokens_r[p][PORT_SLOT] - token_t'(i_charge_bytes[p]);
    end
  end

  // The byte below the whole bytes of rate * NUM_PORTS is added when the rate's fraction is
  // above the bit-reversed pass count, so over 2**FRAC_W passes exactly the fraction is added
  // and over any run of passes it is off by less than 8 bytes, with no fraction per bucket.
  always_comb begin
    for (int b = 0; b < FRAC_W; b++) threshold[b] = pass_r[FRAC_W-1-b];
  end

  // sweep: one port per cycle, named by a one-hot ring, gets NUM_PORTS cycles of its rates
  // A charge that lands on the swept port is taken here.
  always_comb begin
    tn_shaper_cfg_t                slot_cfg;
    token_t                        slot_tokens;
    logic                          slot_hit;
    logic           [CHARGE_W-1:0] slot_bytes;
    logic                          carry;
    sum_t                          refill;
    sum_t                          charge;
    sum_t                          limit;
    sum_t                          over;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_cfg = '0;
      slot_tokens = '0;
      slot_hit = 1'b0;
      slot_bytes = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (sweep_r[p]) begin
          slot_cfg = slot_cfg | cfg[p][s];
          slot_tokens = slot_tokens | tokens_r[p][s];
          slot_hit = slot_hit | hit[p][s];
          slot_bytes = slot_bytes | i_charge_bytes[p];
        end
      end
      swept_on[s] = slot_cfg.rate != '0;
      carry = slot_cfg.rate[FRAC_W-1:0] > threshold;
      refill = sum_t'({1'b0, slot_cfg.rate[RATE_W-1:FRAC_W]}) + sum_t'({1'b0, carry});
      charge = slot_hit ? sum_t'({1'b0, slot_bytes}) : '0;
      limit = sum_t'({1'b0, slot_cfg.burst});
      over = sum_t'(slot_tokens) + refill - charge - limit;
      if (!swept_on[s] || (over > 0)) swept[s] = token_t'(limit);
      else swept[s] = token_t'(sum_t'(slot_tokens) + refill - charge);
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        tokens_nxt[p][s] = tokens_r[p][s];
        on_nxt[p][s] = on_r[p][s];
        if (sweep_r[p]) begin
          tokens_nxt[p][s] = swept[s];
          on_nxt[p][s] = swept_on[s];
        end else if (hit[p][s]) begin
          tokens_nxt[p][s] = charged[p][s];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r  <= NUM_PORTS'(1);
      pass_r   <= '0;
      tokens_r <= '0;
      on_r     <= '0;
    end else begin
      sweep_r <= {sweep_r[NUM_PORTS-2:0], sweep_r[NUM_PORTS-1]};
      if (sweep_r[NUM_PORTS-1]) pass_r <= pass_r + 1'b1;
      tokens_r <= tokens_nxt;
      on_r     <= on_nxt;
    end
  end

  // whether a bucket is on is taken at its refill, together with its rate
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        o_min_credit[p*NUM_CLASSES+c] = on_r[p][c] && (tokens_r[p][c] > 0);
        o_max_debt[p*NUM_CLASSES+c] = on_r[p][MAX_SLOT+c] && tokens_r[p][MAX_SLOT+c][TOKEN_W-1];
        o_max_on[p*NUM_CLASSES+c] = on_r[p][MAX_SLOT+c];
      end
      o_port_debt[p] = on_r[p][PORT_SLOT] && tokens_r[p][PORT_SLOT][TOKEN_W-1];
      o_port_on[p]   = on_r[p][PORT_SLOT];
    end
  end

  if (NUM_PORTS < 2 || (1 << PORT_IDX_W) != NUM_PORTS) begin : g_bad_ports
    $error("tn_sch_bucket: NUM_PORTS must be a power of two of at least 2");
  end

  a_sweep_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sweep_r != '0) && ((sweep_r & (sweep_r - 1'b1)) == '0));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_check
      a_debt_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !on_r[p][s] || (int'(tokens_r[p][s]) >= -int'(2 * (MAX_PKT_BYTES + WIRE_OVERHEAD))));
    end
  end
endmodule
