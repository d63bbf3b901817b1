module tn_wd
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic             [WD_PRESCALE_W-1:0]                  i_wd_prescale,
    input  tn_wd_class_cfg_t [  NUM_CLASSES-1:0]                  i_wd_cfg,
    input  logic             [    NUM_PORTS-1:0][NUM_CLASSES-1:0] i_pause,
    input  logic             [   NUM_QUEUES-1:0]                  i_q_backlog,
    input  logic             [    NUM_PORTS-1:0]                  i_flush,
    output logic             [   NUM_QUEUES-1:0]                  o_wd_drop,
    output logic             [   NUM_QUEUES-1:0]                  o_wd_fwd,
    output logic             [   NUM_QUEUES-1:0]                  o_wd_storm_evt,
    output logic             [   NUM_QUEUES-1:0]                  o_wd_restore_evt
);
  localparam int unsigned INDEX_W = $clog2(NUM_QUEUES);
  localparam int unsigned SEL_W = $clog2(NUM_CLASSES);
  // a sweep lasts NUM_QUEUES cycles, so at most NUM_QUEUES ticks pass between visits
  localparam int unsigned STAMP_W = $clog2(NUM_QUEUES + 1);
  localparam int unsigned ENTRY_W = 2 * WD_TIME_W + STAMP_W;

  typedef logic [WD_TIME_W-1:0] time_t;

  logic  [WD_PRESCALE_W-1:0] prescale_r;
  logic                      tick;
  logic  [      STAMP_W-1:0] ticks_r;

  logic  [      INDEX_W-1:0] sweep_r;
  logic  [      INDEX_W-1:0] visit_r;
  logic                      visit_valid_r;
  logic  [   NUM_QUEUES-1:0] visit_hit;

  logic  [   NUM_QUEUES-1:0] drop_r;
  logic  [   NUM_QUEUES-1:0] drop_nxt;
  logic  [   NUM_QUEUES-1:0] fwd_r;
  logic  [   NUM_QUEUES-1:0] fwd_nxt;
  logic  [   NUM_QUEUES-1:0] storm_evt_r;
  logic  [   NUM_QUEUES-1:0] restore_evt_r;
  logic  [   NUM_QUEUES-1:0] broken_r;
  logic  [   NUM_QUEUES-1:0] broken_nxt;
  logic  [   NUM_QUEUES-1:0] storm;
  logic  [   NUM_QUEUES-1:0] stuck;
  logic  [   NUM_QUEUES-1:0] released;
  logic  [   NUM_QUEUES-1:0] counting;
  logic  [   NUM_QUEUES-1:0] enter;
  logic  [   NUM_QUEUES-1:0] leave;

  logic  [      ENTRY_W-1:0] entry_rdata;
  logic  [      ENTRY_W-1:0] entry_wdata;
  time_t                     timer_old;
  time_t                     calm_old;
  logic  [      STAMP_W-1:0] stamp_old;
  logic  [      STAMP_W-1:0] elapsed;
  logic  [    WD_TIME_W-1:0] base;
  logic  [      WD_TIME_W:0] sum;
  time_t                     count;
  time_t                     timer_new;
  time_t                     calm_new;
  logic                      visit_drop;
  time_t                     visit_limit;
  time_t                     visit_recovery;
  logic                      visit_storm;
  logic                      visit_stuck;
  logic                      visit_released;
  logic                      held;
  logic                      visit_enter;
  logic                      visit_leave;

  // prescaler and tick count
  assign tick = (prescale_r >= i_wd_prescale);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prescale_r <= '0;
      ticks_r    <= '0;
    end else begin
      prescale_r <= tick ? '0 : prescale_r + 1'b1;
      if (tick) ticks_r <= ticks_r + 1'b1;
    end
  end

  // sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r       <= '0;
      visit_r       <= '0;
      visit_valid_r <= 1'b0;
    end else begin
      sweep_r       <= (sweep_r == INDEX_W'(NUM_QUEUES - 1)) ? '0 : sweep_r + 1'b1;
      visit_r       <= sweep_r;
      visit_valid_r <= 1'b1;
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) visit_hit[q] = visit_valid_r && (visit_r == INDEX_W'(q));
  end

  // timer, recovery count and tick stamp of every queue
  tn_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (NUM_QUEUES),
      .MASK_W(1)
  ) u_entry (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (1'b1),
      .i_raddr(sweep_r),
      .o_rdata(entry_rdata),
      .i_we   (visit_valid_r),
      .i_waddr(visit_r),
      .i_wmask(1'b1),
      .i_wdata(entry_wdata)
  );

  assign {stamp_old, calm_old, timer_old} = entry_rdata;

  // queue conditions
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      localparam int unsigned Q = p * NUM_CLASSES + c;

      assign storm[Q] = drop_r[Q] || fwd_r[Q];
      assign stuck[Q] = i_wd_cfg[c].enable && i_pause[p][c] && i_q_backlog[Q] && !i_flush[p];
      assign released[Q] = storm[Q] && !i_pause[p][c];
      assign counting[Q] = storm[Q] ? released[Q] : stuck[Q];

      assign enter[Q] = visit_hit[Q] && visit_enter;
      assign leave[Q] = storm[Q] && (!i_wd_cfg[c].enable || (visit_hit[Q] && visit_leave));

      // the action is latched so that a configuration change cannot turn a drained queue
      // into a forwarded one in mid-storm
      assign drop_nxt[Q] = enter[Q] ? visit_drop : (drop_r[Q] && !leave[Q]);
      assign fwd_nxt[Q] = enter[Q] ? !visit_drop : (fwd_r[Q] && !leave[Q]);

      // a change of state restarts the count at the next visit
      assign broken_nxt[Q] = (broken_r[Q] && !visit_hit[Q]) || !counting[Q] || enter[Q] || leave[Q];
    end
  end

  // visited queue
  // The count of a queue is only extended when its condition held in every cycle
  // since the last visit, otherwise it restarts from zero at this visit.
  assign visit_drop = i_wd_cfg[visit_r[SEL_W-1:0]].drop;
  assign visit_limit = i_wd_cfg[visit_r[SEL_W-1:0]].time_limit;
  assign visit_recovery = i_wd_cfg[visit_r[SEL_W-1:0]].recovery;
  assign visit_storm = storm[visit_r];
  assign visit_stuck = stuck[visit_r];
  assign visit_released = released[visit_r];
  assign held = !broken_r[visit_r] && counting[visit_r];

  assign elapsed = ticks_r - stamp_old;
  assign base = visit_storm ? calm_old : timer_old;
  assign sum = {1'b0, base} + {{(WD_TIME_W + 1 - STAMP_W) {1'b0}}, elapsed};

  always_comb begin
    if (!held) count = '0;
    else if (sum[WD_TIME_W]) count = '1;
    else count = sum[WD_TIME_W-1:0];
  end

  assign visit_enter = visit_valid_r && !visit_storm && visit_stuck && (count >= visit_limit);
  assign visit_leave = visit_valid_r && visit_released && (count >= visit_recovery);

  assign timer_new = visit_storm ? '0 : count;
  assign calm_new = visit_storm ? count : '0;
  assign entry_wdata = {ticks_r, calm_new, timer_new};

  // storm state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r        <= '0;
      fwd_r         <= '0;
      storm_evt_r   <= '0;
      restore_evt_r <= '0;
      broken_r      <= '1;
    end else begin
      drop_r        <= drop_nxt;
      fwd_r         <= fwd_nxt;
      storm_evt_r   <= enter;
      restore_evt_r <= leave;
      broken_r      <= broken_nxt;
    end
  end

  assign o_wd_drop        = drop_r;
  assign o_wd_fwd         = fwd_r;
  assign o_wd_storm_evt   = storm_evt_r;
  assign o_wd_restore_evt = restore_evt_r;

  // the class of a queue is taken from the low bits of its index
  if (NUM_QUEUES < 2 || (1 << SEL_W) != NUM_CLASSES) begin : g_bad_size
    $error("tn_wd needs two queues or more and a power-of-two number of classes");
  end

  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !visit_valid_r || (sweep_r != visit_r));

  a_sweep_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !visit_valid_r || (sweep_r == ((visit_r == INDEX_W'(NUM_QUEUES - 1)) ? '0 : visit_r + 1'b1)));

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_check
    a_one_action :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(drop_r[q] && fwd_r[q]));

    a_storm_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !storm_evt_r[q] || (drop_r[q] || fwd_r[q]));

    a_restore_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !restore_evt_r[q] || !(drop_r[q] || fwd_r[q]));
  end
endmodule
