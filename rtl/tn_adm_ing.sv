module tn_adm_ing
  import tn_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 16,
    parameter int unsigned NUM_CLASSES = 8
) (
    input  logic                                                           i_clk,
    input  logic                                                           i_rst_n,
    input  tn_pg_cfg_t [NUM_PROFILES-1:0]                                  i_pg_cfg,
    input  logic       [   NUM_PORTS-1:0][NUM_CLASSES-1:0][ PROFILE_W-1:0] i_pg_profile,
    input  logic       [     COUNT_W-1:0]                                  i_shared_size,
    input  tn_charge_t [             1:0]                                  i_charge,
    input  tn_free_t   [             1:0]                                  i_free,
    input  logic       [   NUM_PORTS-1:0][NUM_CLASSES-1:0][   COUNT_W-1:0] i_desc,
    input  logic       [   NUM_PORTS-1:0][NUM_CLASSES-1:0][PEND_CNT_W-1:0] i_pend,
    output logic       [     COUNT_W-1:0]                                  o_free_cells,
    output logic       [   NUM_PORTS-1:0][NUM_CLASSES-1:0]                 o_xoff,
    output logic       [   NUM_PORTS-1:0][NUM_CLASSES-1:0]                 o_doom,
    output logic       [   NUM_PORTS-1:0][NUM_CLASSES-1:0][   COUNT_W-1:0] o_cells,
    output logic       [     COUNT_W-1:0]                                  o_shared_used,
    output logic       [     COUNT_W-1:0]                                  o_headroom_used,
    output logic                                                           o_wrap
);

  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned ALPHA_VAL_W = COUNT_W + ALPHA_MAX - ALPHA_ONE;
  localparam int unsigned FREE_W = COUNT_W + 2;
  localparam int unsigned LANE_CNT_W = $clog2(NUM_LANES + 1) + 1;
  localparam int unsigned SUM_W = COUNT_W + 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  // selected profile fields, the alpha and xoff terms are kept per profile
  typedef struct packed {
    logic                  lossless;
    logic [COUNT_W-1:0]    minimum;
    logic [COUNT_W-1:0]    headroom;
    logic [COUNT_W-1:0]    xon;
    logic [COUNT_W-1:0]    desc_xoff;
    logic [COUNT_W-1:0]    desc_xon;
    logic [PEND_CNT_W-1:0] pend_xoff;
    logic [PEND_CNT_W-1:0] pend_xon;
  } adm_pg_sel_t;

  // Charges are added before frees are taken away, so the top is checked on the charges
  // alone. A count that would leave [0, max] is held at the bound it passed.
  function automatic logic [COUNT_W:0] update(input logic [COUNT_W-1:0] count,
                                              input logic [LANE_CNT_W-1:0] up,
                                              input logic [LANE_CNT_W-1:0] down);
    sum_t raised;
    sum_t sum;
    logic wrap;
    raised = sum_t'(count) + sum_t'(up);
    sum = raised - sum_t'(down);
    wrap = sum < 0 || raised > sum_t'({COUNT_W{1'b1}});
    if (sum < 0) return {wrap, COUNT_W'(0)};
    if (sum > sum_t'({COUNT_W{1'b1}})) return {wrap, {COUNT_W{1'b1}}};
    return {wrap, sum[COUNT_W-1:0]};
  endfunction

  // a part's count plus this cycle's charges to it, capped at the lane count
  function automatic logic [LANE_CNT_W-1:0] saturate_lanes(input logic [COUNT_W-1:0] count,
                                                           input logic [LANE_CNT_W-1:0] added);
    logic [LANE_CNT_W-1:0] low;
    logic [LANE_CNT_W-1:0] sum;
    low = count >= COUNT_W'(NUM_LANES) ? LANE_CNT_W'(NUM_LANES) : LANE_CNT_W'(count);
    sum = low + added;
    return sum > LANE_CNT_W'(NUM_LANES) ? LANE_CNT_W'(NUM_LANES) : sum;
  endfunction

  adm_pg_sel_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] pg_sel_r;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][PROFILE_W-1:0] profile_r;
  tn_charge_t [NUM_LANES-1:0] charge_r;
  tn_free_t [NUM_LANES-1:0] free_r;

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] imin_r;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] imin_nxt;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] ishr_r;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] ishr_nxt;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] ihdr_r;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] ihdr_nxt;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] icells_r;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][COUNT_W-1:0] icells_nxt;
  logic [COUNT_W-1:0] shared_r;
  logic [COUNT_W-1:0] shared_nxt;
  logic [COUNT_W-1:0] headroom_r;
  logic [COUNT_W-1:0] headroom_nxt;

  // per-lane parts taken by the ingress updates, for S and H one cycle later
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_LANES-1:0] charge_shared_hit;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_LANES-1:0] charge_headroom_hit;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_LANES-1:0] free_shared_hit;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_LANES-1:0] free_headroom_hit;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][3:0] ing_wrap;
  logic [1:0] pool_wrap;
  logic wrapped_r;
  logic [NUM_LANES-1:0] charge_shared_r;
  logic [NUM_LANES-1:0] charge_shared_nxt;
  logic [NUM_LANES-1:0] charge_headroom_r;
  logic [NUM_LANES-1:0] charge_headroom_nxt;
  logic [NUM_LANES-1:0] free_shared_r;
  logic [NUM_LANES-1:0] free_shared_nxt;
  logic [NUM_LANES-1:0] free_headroom_r;
  logic [NUM_LANES-1:0] free_headroom_nxt;

  // free count and group thresholds
  logic [COUNT_W-1:0] free_cells_r;
  logic [COUNT_W-1:0] free_cells_nxt;
  logic [NUM_PROFILES-1:0][ALPHA_VAL_W-1:0] pg_alpha_r;
  logic [NUM_PROFILES-1:0][ALPHA_VAL_W-1:0] pg_alpha_nxt;
  logic [NUM_PROFILES-1:0][ALPHA_VAL_W-1:0] pg_xoff_thr_r;
  logic [NUM_PROFILES-1:0][ALPHA_VAL_W-1:0] pg_xoff_thr_nxt;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff_r;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff_nxt;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] doom_r;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] doom_nxt;

  // The selected profile of every (port, group) is registered, which cuts the select and its
  // fanout out of the counter paths. A commit therefore reaches this block one cycle late.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int g = 0; g < NUM_CLASSES; g++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        // the alpha and xoff fields are read once per profile
        tn_pg_cfg_t cfg;
        /* verilator lint_on UNUSEDSIGNAL */
        cfg = i_pg_cfg[i_pg_profile[p][g]];
        profile_r[p][g] <= i_pg_profile[p][g];
        pg_sel_r[p][g].lossless <= cfg.lossless;
        pg_sel_r[p][g].minimum <= cfg.min;
        pg_sel_r[p][g].headroom <= cfg.headroom;
        pg_sel_r[p][g].xon <= cfg.xon;
        pg_sel_r[p][g].desc_xoff <= cfg.desc_xoff;
        pg_sel_r[p][g].desc_xon <= cfg.desc_xon;
        pg_sel_r[p][g].pend_xoff <= cfg.pend_xoff;
        pg_sel_r[p][g].pend_xon <= cfg.pend_xon;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_r <= '0;
      free_r   <= '0;
    end else begin
      charge_r <= i_charge;
      free_r   <= i_free;
    end
  end

  // ingress accounting, charges before frees
  // The lane counts are split between the parts first, so each counter sees one short
  // compare and one add instead of four chained updates.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int g = 0; g < NUM_CLASSES; g++) begin
        logic [NUM_LANES-1:0] charge_hit;
        logic [NUM_LANES-1:0] free_hit;
        logic [LANE_CNT_W-1:0] charges;
        logic [LANE_CNT_W-1:0] frees;
        logic signed [COUNT_W+1:0] room;
        logic [LANE_CNT_W-1:0] to_min;
        logic [LANE_CNT_W-1:0] to_shared;
        logic [LANE_CNT_W-1:0] to_headroom;
        logic [LANE_CNT_W-1:0] headroom_left;
        logic [LANE_CNT_W-1:0] shared_left;
        logic [LANE_CNT_W-1:0] from_headroom;
        logic [LANE_CNT_W-1:0] from_shared;
        logic [LANE_CNT_W-1:0] from_min;

        for (int k = 0; k < NUM_LANES; k++) begin
          charge_hit[k] = charge_r[k].valid && charge_r[k].port == PORT_W'(p)
              && charge_r[k].pg == CLASS_W'(g);
          free_hit[k] = free_r[k].valid && free_r[k].port == PORT_W'(p)
              && free_r[k].pg == CLASS_W'(g);
        end
        charges = LANE_CNT_W'($countones(charge_hit));
        frees = LANE_CNT_W'($countones(free_hit));

        // charges
        room = $signed((COUNT_W + 2)'(pg_sel_r[p][g].minimum)) -
            $signed((COUNT_W + 2)'(imin_r[p][g]));
        if (room >= $signed((COUNT_W + 2)'(charges))) begin
          to_min = charges;
        end else if (room > 0) begin
          to_min = LANE_CNT_W'(room);
        end else begin
          to_min = '0;
        end
        if (pg_sel_r[p][g].lossless && xoff_r[p][g]) begin
          to_headroom = charges - to_min;
          to_shared   = '0;
        end else begin
          to_headroom = '0;
          to_shared   = charges - to_min;
        end

        // frees, from what the charges left
        headroom_left = saturate_lanes(ihdr_r[p][g], to_headroom);
        shared_left = saturate_lanes(ishr_r[p][g], to_shared);
        from_headroom = frees < headroom_left ? frees : headroom_left;
        from_shared = frees - from_headroom < shared_left ? frees - from_headroom : shared_left;
        from_min = frees - from_headroom - from_shared;

        {ing_wrap[p][g][0], imin_nxt[p][g]} = update(imin_r[p][g], to_min, from_min);
        {ing_wrap[p][g][1], ishr_nxt[p][g]} = update(ishr_r[p][g], to_shared, from_shared);
        {ing_wrap[p][g][2], ihdr_nxt[p][g]} = update(ihdr_r[p][g], to_headroom, from_headroom);
        {ing_wrap[p][g][3], icells_nxt[p][g]} = update(icells_r[p][g], charges, frees);

        // lane of each move, in lane order
        for (int k = 0; k < NUM_LANES; k++) begin
          logic [LANE_CNT_W-1:0] charge_rank;
          logic [LANE_CNT_W-1:0] free_rank;
          charge_rank = k == 0 ? '0 : LANE_CNT_W'(charge_hit[0]);
          free_rank = k == 0 ? '0 : LANE_CNT_W'(free_hit[0]);
          charge_headroom_hit[p][g][k] = charge_hit[k] && charge_rank >= to_min
              && to_headroom != '0;
          charge_shared_hit[p][g][k] = charge_hit[k] && charge_rank >= to_min && to_shared != '0;
          free_headroom_hit[p][g][k] = free_hit[k] && free_rank < from_headroom;
          free_shared_hit[p][g][k] = free_hit[k] && free_rank >= from_headroom
              && free_rank < from_headroom + from_shared;
        end
      end
    end
  end

  always_comb begin
    charge_shared_nxt   = '0;
    charge_headroom_nxt = '0;
    free_shared_nxt     = '0;
    free_headroom_nxt   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int g = 0; g < NUM_CLASSES; g++) begin
        charge_shared_nxt |= charge_shared_hit[p][g];
        charge_headroom_nxt |= charge_headroom_hit[p][g];
        free_shared_nxt |= free_shared_hit[p][g];
        free_headroom_nxt |= free_headroom_hit[p][g];
      end
    end
  end

  always_comb begin
    {pool_wrap[0], shared_nxt} = update(shared_r, LANE_CNT_W'($countones(charge_shared_r)),
                                        LANE_CNT_W'($countones(free_shared_r)));
    {pool_wrap[1], headroom_nxt} = update(
      headroom_r,
      LANE_CNT_W'($countones(
          charge_headroom_r
      )),
      LANE_CNT_W'($countones(
          free_headroom_r))
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      imin_r            <= '0;
      ishr_r            <= '0;
      ihdr_r            <= '0;
      icells_r          <= '0;
      shared_r          <= '0;
      headroom_r        <= '0;
      charge_shared_r   <= '0;
      charge_headroom_r <= '0;
      free_shared_r     <= '0;
      free_headroom_r   <= '0;
      wrapped_r         <= 1'b0;
    end else begin
      imin_r            <= imin_nxt;
      ishr_r            <= ishr_nxt;
      ihdr_r            <= ihdr_nxt;
      icells_r          <= icells_nxt;
      shared_r          <= shared_nxt;
      headroom_r        <= headroom_nxt;
      charge_shared_r   <= charge_shared_nxt;
      charge_headroom_r <= charge_headroom_nxt;
      free_shared_r     <= free_shared_nxt;
      free_headroom_r   <= free_headroom_nxt;
      wrapped_r         <= wrapped_r || o_wrap;
    end
  end

  // free shared count less the margin
  always_comb begin
    logic signed [FREE_W-1:0] cells_left;
    cells_left = $signed(FREE_W'(i_shared_size)) - $signed(FREE_W'(shared_r)) -
        $signed(FREE_W'(FREE_MARGIN));
    free_cells_nxt = cells_left < 0 ? '0 : COUNT_W'(cells_left);
  end

  // profile thresholds
  for (genvar i = 0; i < NUM_PROFILES; i++) begin : g_profile_alpha
    tn_adm_alpha u_alpha (
        .i_code (i_pg_cfg[i].alpha),
        .i_free (free_cells_r),
        .o_value(pg_alpha_nxt[i])
    );
  end

  always_comb begin
    for (int i = 0; i < NUM_PROFILES; i++) begin
      pg_xoff_thr_nxt[i] = ALPHA_VAL_W'(i_pg_cfg[i].xoff) < pg_alpha_nxt[i] ?
          ALPHA_VAL_W'(i_pg_cfg[i].xoff) : pg_alpha_nxt[i];
    end
  end

  // xoff and doom
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int g = 0; g < NUM_CLASSES; g++) begin
        adm_pg_sel_t cfg;
        logic [PROFILE_W-1:0] profile;
        logic above_min;
        logic set_xoff;
        logic clear_xoff;
        cfg = pg_sel_r[p][g];
        profile = profile_r[p][g];
        above_min = imin_r[p][g] >= cfg.minimum;
        set_xoff = (above_min && ALPHA_VAL_W'(ishr_r[p][g]) >= pg_xoff_thr_r[profile])
                 || i_desc[p][g] >= cfg.desc_xoff || i_pend[p][g] >= cfg.pend_xoff;
        clear_xoff = ishr_r[p][g] < cfg.xon && ihdr_r[p][g] == '0
                   && i_desc[p][g] < cfg.desc_xon && i_pend[p][g] < cfg.pend_xon;
        xoff_nxt[p][g] = cfg.lossless && (set_xoff || (xoff_r[p][g] && !clear_xoff));
        if (cfg.lossless) begin
          doom_nxt[p][g] = xoff_r[p][g] && ihdr_r[p][g] >= cfg.headroom;
        end else begin
          doom_nxt[p][g] = above_min && ALPHA_VAL_W'(ishr_r[p][g]) >= pg_alpha_r[profile];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_cells_r  <= '0;
      pg_alpha_r    <= '0;
      pg_xoff_thr_r <= '0;
      xoff_r        <= '0;
      doom_r        <= '0;
    end else begin
      free_cells_r  <= free_cells_nxt;
      pg_alpha_r    <= pg_alpha_nxt;
      pg_xoff_thr_r <= pg_xoff_thr_nxt;
      xoff_r        <= xoff_nxt;
      doom_r        <= doom_nxt;
    end
  end

  assign o_free_cells = free_cells_r;
  assign o_xoff = xoff_r;
  assign o_doom = doom_r;
  assign o_cells = icells_r;
  assign o_shared_used = shared_r;
  assign o_headroom_used = headroom_r;

  assign o_wrap = ing_wrap != '0 || pool_wrap != '0;

  // the parts of a count held at a bound no longer add up
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    for (genvar g = 0; g < NUM_CLASSES; g++) begin : g_group_check
      a_min_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || wrapped_r)
        imin_nxt[p][g] <= imin_r[p][g] || imin_nxt[p][g] <= pg_sel_r[p][g].minimum);

      a_parts_sum :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || wrapped_r)
        icells_r[p][g] == imin_r[p][g] + ishr_r[p][g] + ihdr_r[p][g]);
    end
  end
endmodule
