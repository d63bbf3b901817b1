module tn_adm_ing_port
  import tn_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 8
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic       [      PORT_W-1:0]                 i_port,
    input  logic                                          i_load_all,
    input  logic       [      PORT_W-1:0]                 i_load_port,
    input  logic       [     CLASS_W-1:0]                 i_load_group,
    input  logic       [NUM_PROFILES-1:0]                 i_load_profile,
    /* verilator lint_off UNUSEDSIGNAL */
    // xoff and alpha arrive through the thresholds of every cycle
    input  tn_pg_cfg_t                                    i_load_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tn_charge_t [             1:0]                 i_charge,
    input  tn_charge_t [             1:0]                 i_free,
    input  logic       [NUM_PROFILES-1:0][     COUNT_W:0] i_doom_thr,
    input  logic       [NUM_PROFILES-1:0][   COUNT_W-1:0] i_xoff_thr,
    input  logic       [ NUM_CLASSES-1:0][   COUNT_W-1:0] i_desc,
    input  logic       [ NUM_CLASSES-1:0][PEND_CNT_W-1:0] i_pend,
    /* verilator lint_off UNUSEDSIGNAL */
    // read by the assertions only
    input  logic                                          i_wrapped,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [ NUM_CLASSES-1:0]                 o_xoff,
    output logic       [ NUM_CLASSES-1:0]                 o_doom,
    output logic       [ NUM_CLASSES-1:0][   COUNT_W-1:0] o_cells,
    output logic       [             1:0]                 o_charge_shared,
    output logic       [             1:0]                 o_charge_headroom,
    output logic       [             1:0]                 o_free_shared,
    output logic       [             1:0]                 o_free_headroom,
    output logic                                          o_wrap
);

  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned LANE_CNT_W = $clog2(NUM_LANES + 1) + 1;

  // profile fields that change only at a commit, held per group
  typedef struct packed {
    logic                  lossless;
    logic [COUNT_W-1:0]    minimum;
    logic [COUNT_W-1:0]    headroom;
    logic [COUNT_W-1:0]    xon;
    logic [COUNT_W-1:0]    desc_xoff;
    logic [COUNT_W-1:0]    desc_xon;
    logic [PEND_CNT_W-1:0] pend_xoff;
    logic [PEND_CNT_W-1:0] pend_xon;
  } adm_pg_held_t;

  // a part's count plus this cycle's charges to it, capped at the lane count
  function automatic logic [LANE_CNT_W-1:0] saturate_lanes(input logic [COUNT_W-1:0] count,
                                                           input logic [LANE_CNT_W-1:0] added);
    logic [LANE_CNT_W-1:0] low;
    logic [LANE_CNT_W-1:0] sum;
    low = count >= COUNT_W'(NUM_LANES) ? LANE_CNT_W'(NUM_LANES) : LANE_CNT_W'(count);
    sum = low + added;
    return sum > LANE_CNT_W'(NUM_LANES) ? LANE_CNT_W'(NUM_LANES) : sum;
  endfunction

  adm_pg_held_t                                     load_fields;
  adm_pg_held_t [NUM_CLASSES-1:0]                   held_r;
  logic         [NUM_CLASSES-1:0][NUM_PROFILES-1:0] profile_hot_r;
  logic         [NUM_CLASSES-1:0][     COUNT_W-1:0] xoff_thr;
  logic         [NUM_CLASSES-1:0][       COUNT_W:0] doom_thr;

  logic         [NUM_CLASSES-1:0][     COUNT_W-1:0] imin_r;
  logic         [NUM_CLASSES-1:0][     COUNT_W-1:0] imin_nxt;
  logic         [NUM_CLASSES-1:0][     COUNT_W-1:0] ishr_r;
  logic         [NUM_CLASSES-1:0][     COUNT_W-1:0] ishr_nxt;
  logic         [NUM_CLASSES-1:0][     COUNT_W-1:0] ihdr_r;
  logic         [NUM_CLASSES-1:0][     COUNT_W-1:0] ihdr_nxt;
  logic         [NUM_CLASSES-1:0][     COUNT_W-1:0] icells_r;
  logic         [NUM_CLASSES-1:0][     COUNT_W-1:0] icells_nxt;
  logic         [NUM_CLASSES-1:0][             3:0] ing_wrap;
  logic                                             wrap_r;
  logic         [NUM_CLASSES-1:0]                   xoff_r;
  logic         [NUM_CLASSES-1:0]                   xoff_nxt;
  logic         [NUM_CLASSES-1:0]                   doom_r;
  logic         [NUM_CLASSES-1:0]                   doom_nxt;

  // lanes of the moves into and out of the shared and headroom parts
  logic         [NUM_CLASSES-1:0][   NUM_LANES-1:0] charge_shared_hit;
  logic         [NUM_CLASSES-1:0][   NUM_LANES-1:0] charge_headroom_hit;
  logic         [NUM_CLASSES-1:0][   NUM_LANES-1:0] free_shared_hit;
  logic         [NUM_CLASSES-1:0][   NUM_LANES-1:0] free_headroom_hit;

  // profile of each group, written by the sweep of the parent
  always_comb begin
    load_fields.lossless  = i_load_cfg.lossless;
    load_fields.minimum   = i_load_cfg.min;
    load_fields.headroom  = i_load_cfg.headroom;
    load_fields.xon       = i_load_cfg.xon;
    load_fields.desc_xoff = i_load_cfg.desc_xoff;
    load_fields.desc_xon  = i_load_cfg.desc_xon;
    load_fields.pend_xoff = i_load_cfg.pend_xoff;
    load_fields.pend_xon  = i_load_cfg.pend_xon;
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < NUM_CLASSES; g++) begin
      if (i_load_all || (i_load_port == i_port && i_load_group == CLASS_W'(g))) begin
        held_r[g]        <= load_fields;
        profile_hot_r[g] <= i_load_profile;
      end
    end
  end

  // thresholds that follow the free count, taken by the held profile index
  always_comb begin
    for (int g = 0; g < NUM_CLASSES; g++) begin
      xoff_thr[g] = '0;
      doom_thr[g] = '0;
      for (int i = 0; i < NUM_PROFILES; i++) begin
        xoff_thr[g] |= i_xoff_thr[i] & {COUNT_W{profile_hot_r[g][i]}};
        doom_thr[g] |= i_doom_thr[i] & {(COUNT_W + 1) {profile_hot_r[g][i]}};
      end
    end
  end

  // ingress accounting, charges before frees
  // The lane counts are split between the parts first, so each counter sees one short
  // compare and one add instead of four chained updates.
  always_comb begin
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
        charge_hit[k] = i_charge[k].valid && i_charge[k].port == i_port
            && i_charge[k].pg == CLASS_W'(g);
        free_hit[k] = i_free[k].valid && i_free[k].port == i_port && i_free[k].pg == CLASS_W'(g);
      end
      charges = LANE_CNT_W'($countones(charge_hit));
      frees = LANE_CNT_W'($countones(free_hit));

      // charges
      room = $signed((COUNT_W + 2)'(held_r[g].minimum)) - $signed((COUNT_W + 2)'(imin_r[g]));
      if (room >= $signed((COUNT_W + 2)'(charges))) begin
        to_min = charges;
      end else if (room > 0) begin
        to_min = LANE_CNT_W'(room);
      end else begin
        to_min = '0;
      end
      if (held_r[g].lossless && xoff_r[g]) begin
        to_headroom = charges - to_min;
        to_shared   = '0;
      end else begin
        to_headroom = '0;
        to_shared   = charges - to_min;
      end

      // frees, from what the charges left
      headroom_left = saturate_lanes(ihdr_r[g], to_headroom);
      shared_left = saturate_lanes(ishr_r[g], to_shared);
      from_headroom = frees < headroom_left ? frees : headroom_left;
      from_shared = frees - from_headroom < shared_left ? frees - from_headroom : shared_left;
      from_min = frees - from_headroom - from_shared;

      {ing_wrap[g][0], imin_nxt[g]} =
          tn_count_step(imin_r[g], COUNT_STEP_W'(to_min), COUNT_STEP_W'(from_min));
      {ing_wrap[g][1], ishr_nxt[g]} =
          tn_count_step(ishr_r[g], COUNT_STEP_W'(to_shared), COUNT_STEP_W'(from_shared));
      {ing_wrap[g][2], ihdr_nxt[g]} =
          tn_count_step(ihdr_r[g], COUNT_STEP_W'(to_headroom), COUNT_STEP_W'(from_headroom));
      {ing_wrap[g][3], icells_nxt[g]} =
          tn_count_step(icells_r[g], COUNT_STEP_W'(charges), COUNT_STEP_W'(frees));

      // lane of each move, in lane order
      for (int k = 0; k < NUM_LANES; k++) begin
        logic [LANE_CNT_W-1:0] charge_rank;
        logic [LANE_CNT_W-1:0] free_rank;
        charge_rank = k == 0 ? '0 : LANE_CNT_W'(charge_hit[0]);
        free_rank = k == 0 ? '0 : LANE_CNT_W'(free_hit[0]);
        charge_headroom_hit[g][k] = charge_hit[k] && charge_rank >= to_min && to_headroom != '0;
        charge_shared_hit[g][k] = charge_hit[k] && charge_rank >= to_min && to_shared != '0;
        free_headroom_hit[g][k] = free_hit[k] && free_rank < from_headroom;
        free_shared_hit[g][k] = free_hit[k] && free_rank >= from_headroom
            && free_rank < from_headroom + from_shared;
      end
    end
  end

  always_comb begin
    o_charge_shared   = '0;
    o_charge_headroom = '0;
    o_free_shared     = '0;
    o_free_headroom   = '0;
    for (int g = 0; g < NUM_CLASSES; g++) begin
      o_charge_shared |= charge_shared_hit[g];
      o_charge_headroom |= charge_headroom_hit[g];
      o_free_shared |= free_shared_hit[g];
      o_free_headroom |= free_headroom_hit[g];
    end
  end

  // xoff and doom
  // A lossless group compares its headroom part with its held headroom, a lossy one its
  // shared part with the alpha term of its profile. Both stay low in the cycle in which every
  // group takes the idle record, because a reset of one cycle leaves no known field before it.
  always_comb begin
    for (int g = 0; g < NUM_CLASSES; g++) begin
      adm_pg_held_t cfg;
      logic above_min;
      logic set_xoff;
      logic clear_xoff;
      logic [COUNT_W-1:0] doom_count;
      logic [COUNT_W:0] doom_limit;
      cfg = held_r[g];
      above_min = imin_r[g] >= cfg.minimum;
      set_xoff = (above_min && ishr_r[g] >= xoff_thr[g])
               || i_desc[g] >= cfg.desc_xoff || i_pend[g] >= cfg.pend_xoff;
      clear_xoff = ishr_r[g] < cfg.xon && ihdr_r[g] == '0
                 && i_desc[g] < cfg.desc_xon && i_pend[g] < cfg.pend_xon;
      xoff_nxt[g] = !i_load_all && cfg.lossless && (set_xoff || (xoff_r[g] && !clear_xoff));
      doom_count = cfg.lossless ? ihdr_r[g] : ishr_r[g];
      doom_limit = cfg.lossless ? (COUNT_W + 1)'(cfg.headroom) : doom_thr[g];
      doom_nxt[g] = !i_load_all && (cfg.lossless ? xoff_r[g] : above_min)
          && (COUNT_W + 1)'(doom_count) >= doom_limit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      imin_r   <= '0;
      ishr_r   <= '0;
      ihdr_r   <= '0;
      icells_r <= '0;
      xoff_r   <= '0;
      doom_r   <= '0;
      wrap_r   <= 1'b0;
    end else begin
      imin_r   <= imin_nxt;
      ishr_r   <= ishr_nxt;
      ihdr_r   <= ihdr_nxt;
      icells_r <= icells_nxt;
      xoff_r   <= xoff_nxt;
      doom_r   <= doom_nxt;
      wrap_r   <= ing_wrap != '0;
    end
  end

  assign o_xoff  = xoff_r;
  assign o_doom  = doom_r;
  assign o_cells = icells_r;
  assign o_wrap  = wrap_r;

  // the parts of a count held at a bound no longer add up
  for (genvar g = 0; g < NUM_CLASSES; g++) begin : g_group_check
    a_min_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_wrapped)
      imin_nxt[g] <= imin_r[g] || imin_nxt[g] <= held_r[g].minimum);

    a_parts_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_wrapped)
      icells_r[g] == imin_r[g] + ishr_r[g] + ihdr_r[g]);

    a_profile_hot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_load_all) $onehot0(
        profile_hot_r[g]
    ));
  end
endmodule
