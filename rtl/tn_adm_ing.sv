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
  localparam int unsigned PORT_IDX_W = $clog2(NUM_PORTS);
  localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES);

  // lossy, with a minimum that no count reaches, so neither XOFF nor doom
  localparam tn_pg_cfg_t IDLE_CFG = '{min: '1, default: '0};

  tn_charge_t [   NUM_LANES-1:0]                  charge_r;
  tn_free_t   [   NUM_LANES-1:0]                  free_r;
  tn_charge_t [   NUM_LANES-1:0]                  free_cell;

  logic       [     COUNT_W-1:0]                  shared_r;
  logic       [     COUNT_W-1:0]                  shared_nxt;
  logic       [     COUNT_W-1:0]                  headroom_r;
  logic       [     COUNT_W-1:0]                  headroom_nxt;

  // per-lane parts taken by the ingress updates, for S and H one cycle later
  logic       [   NUM_PORTS-1:0][  NUM_LANES-1:0] charge_shared_hit;
  logic       [   NUM_PORTS-1:0][  NUM_LANES-1:0] charge_headroom_hit;
  logic       [   NUM_PORTS-1:0][  NUM_LANES-1:0] free_shared_hit;
  logic       [   NUM_PORTS-1:0][  NUM_LANES-1:0] free_headroom_hit;
  logic       [   NUM_PORTS-1:0]                  ing_wrap;
  logic       [             1:0]                  pool_wrap;
  logic                                           pool_wrap_r;
  logic                                           wrapped;
  logic                                           wrapped_r;
  logic       [   NUM_LANES-1:0]                  charge_shared_r;
  logic       [   NUM_LANES-1:0]                  charge_shared_nxt;
  logic       [   NUM_LANES-1:0]                  charge_headroom_r;
  logic       [   NUM_LANES-1:0]                  charge_headroom_nxt;
  logic       [   NUM_LANES-1:0]                  free_shared_r;
  logic       [   NUM_LANES-1:0]                  free_shared_nxt;
  logic       [   NUM_LANES-1:0]                  free_headroom_r;
  logic       [   NUM_LANES-1:0]                  free_headroom_nxt;

  // free count and group thresholds
  logic       [     COUNT_W-1:0]                  free_cells_r;
  logic       [     COUNT_W-1:0]                  free_cells_nxt;
  logic       [NUM_PROFILES-1:0][ALPHA_VAL_W-1:0] pg_alpha;
  logic       [NUM_PROFILES-1:0][    COUNT_W-1:0] pg_xoff_thr_r;
  logic       [NUM_PROFILES-1:0][    COUNT_W-1:0] pg_xoff_thr_nxt;
  logic       [NUM_PROFILES-1:0][      COUNT_W:0] pg_doom_thr_r;
  logic       [NUM_PROFILES-1:0][      COUNT_W:0] pg_doom_thr_nxt;

  // profile sweep over the (port, group) pairs
  logic       [  PORT_IDX_W-1:0]                  sweep_port_r;
  logic       [ CLASS_IDX_W-1:0]                  sweep_group_r;
  logic       [   PROFILE_W-1:0]                  sweep_profile;
  tn_pg_cfg_t                                     sweep_cfg;
  logic       [      PORT_W-1:0]                  load_port_r;
  logic       [     CLASS_W-1:0]                  load_group_r;
  logic       [NUM_PROFILES-1:0]                  load_profile_r;
  tn_pg_cfg_t                                     load_cfg_r;
  logic                                           load_all_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the assertions only
  logic                                           swept_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_r <= '0;
      free_r   <= '0;
    end else begin
      charge_r <= i_charge;
      free_r   <= i_free;
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_LANES; k++) begin
      free_cell[k].valid = free_r[k].valid;
      free_cell[k].port  = free_r[k].port;
      free_cell[k].pg    = free_r[k].pg;
    end
  end

  // profile sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_port_r  <= '0;
      sweep_group_r <= '0;
    end else if (sweep_group_r == CLASS_IDX_W'(NUM_CLASSES - 1)) begin
      sweep_group_r <= '0;
      sweep_port_r  <= sweep_port_r == PORT_IDX_W'(NUM_PORTS - 1) ? '0 : sweep_port_r + 1'b1;
    end else begin
      sweep_group_r <= sweep_group_r + 1'b1;
    end
  end

  // The index and the profile are read in the same cycle, so a group never pairs an old index
  // with new held fields. The thresholds that follow the free count are not held.
  always_comb begin
    sweep_profile = i_pg_profile[sweep_port_r][sweep_group_r];
    sweep_cfg = i_pg_cfg[sweep_profile];
    sweep_cfg.xoff = '0;
    sweep_cfg.alpha = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_port_r    <= '0;
      load_group_r   <= '0;
      load_profile_r <= '0;
      load_cfg_r     <= IDLE_CFG;
    end else begin
      load_port_r    <= PORT_W'(sweep_port_r);
      load_group_r   <= CLASS_W'(sweep_group_r);
      load_profile_r <= NUM_PROFILES'(1) << sweep_profile;
      load_cfg_r     <= sweep_cfg;
    end
  end

  // Every group takes the idle record in the first cycle after reset, so none holds an
  // unknown field before the sweep reaches it.
  always_ff @(posedge i_clk) begin
    load_all_r <= !i_rst_n;
  end

  // ingress counters, one block per port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    tn_adm_ing_port #(
        .NUM_CLASSES(NUM_CLASSES)
    ) u_port (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_port           (PORT_W'(p)),
        .i_load_all       (load_all_r),
        .i_load_port      (load_port_r),
        .i_load_group     (load_group_r),
        .i_load_profile   (load_profile_r),
        .i_load_cfg       (load_cfg_r),
        .i_charge         (charge_r),
        .i_free           (free_cell),
        .i_doom_thr       (pg_doom_thr_r),
        .i_xoff_thr       (pg_xoff_thr_r),
        .i_desc           (i_desc[p]),
        .i_pend           (i_pend[p]),
        .i_wrapped        (wrapped),
        .o_xoff           (o_xoff[p]),
        .o_doom           (o_doom[p]),
        .o_cells          (o_cells[p]),
        .o_charge_shared  (charge_shared_hit[p]),
        .o_charge_headroom(charge_headroom_hit[p]),
        .o_free_shared    (free_shared_hit[p]),
        .o_free_headroom  (free_headroom_hit[p]),
        .o_wrap           (ing_wrap[p])
    );
  end

  always_comb begin
    charge_shared_nxt   = '0;
    charge_headroom_nxt = '0;
    free_shared_nxt     = '0;
    free_headroom_nxt   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      charge_shared_nxt |= charge_shared_hit[p];
      charge_headroom_nxt |= charge_headroom_hit[p];
      free_shared_nxt |= free_shared_hit[p];
      free_headroom_nxt |= free_headroom_hit[p];
    end
  end

  always_comb begin
    {pool_wrap[0], shared_nxt} = tn_count_step(shared_r, COUNT_STEP_W'($countones(charge_shared_r)),
                                               COUNT_STEP_W'($countones(free_shared_r)));
    {pool_wrap[1], headroom_nxt} = tn_count_step(
      headroom_r,
      COUNT_STEP_W'($countones(
          charge_headroom_r
      )),
      COUNT_STEP_W'($countones(
          free_headroom_r))
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shared_r          <= '0;
      headroom_r        <= '0;
      charge_shared_r   <= '0;
      charge_headroom_r <= '0;
      free_shared_r     <= '0;
      free_headroom_r   <= '0;
      pool_wrap_r       <= 1'b0;
      wrapped_r         <= 1'b0;
    end else begin
      shared_r          <= shared_nxt;
      headroom_r        <= headroom_nxt;
      charge_shared_r   <= charge_shared_nxt;
      charge_headroom_r <= charge_headroom_nxt;
      free_shared_r     <= free_shared_nxt;
      free_headroom_r   <= free_headroom_nxt;
      pool_wrap_r       <= pool_wrap != '0;
      wrapped_r         <= wrapped;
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
        .o_value(pg_alpha[i])
    );
  end

  // The doom threshold here is that of a lossy group. A lossless group holds its headroom.
  // An alpha term past the count range is held just above it, where no count
  // reaches it.
  always_comb begin
    for (int i = 0; i < NUM_PROFILES; i++) begin
      pg_xoff_thr_nxt[i] = pg_alpha[i] < ALPHA_VAL_W'(i_pg_cfg[i].xoff) ?
          COUNT_W'(pg_alpha[i]) : i_pg_cfg[i].xoff;
      if (pg_alpha[i] > ALPHA_VAL_W'({COUNT_W{1'b1}})) begin
        pg_doom_thr_nxt[i] = (COUNT_W + 1)'(1) << COUNT_W;
      end else begin
        pg_doom_thr_nxt[i] = (COUNT_W + 1)'(pg_alpha[i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_cells_r  <= '0;
      pg_doom_thr_r <= '0;
      pg_xoff_thr_r <= '0;
    end else begin
      free_cells_r  <= free_cells_nxt;
      pg_doom_thr_r <= pg_doom_thr_nxt;
      pg_xoff_thr_r <= pg_xoff_thr_nxt;
    end
  end

  assign o_free_cells = free_cells_r;
  assign o_shared_used = shared_r;
  assign o_headroom_used = headroom_r;

  assign o_wrap = ing_wrap != '0 || pool_wrap_r;

  // The wrap flags are registered, so they are high in the first cycle after a wrap, in which
  // the port checks must already stop.
  assign wrapped = wrapped_r || o_wrap;

  // set once the sweep has written the last group since reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swept_r <= 1'b0;
    end else if (load_port_r == PORT_W'(NUM_PORTS - 1)
        && load_group_r == CLASS_W'(NUM_CLASSES - 1)) begin
      swept_r <= 1'b1;
    end
  end

  // no group is charged or freed before the sweep has written its profile
  a_swept_before_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    swept_r || (!charge_r[0].valid && !charge_r[1].valid && !free_r[0].valid && !free_r[1].valid));
endmodule
