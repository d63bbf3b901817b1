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
  typedef logic [WD_TIME_W-1:0] time_t;

  logic  [WD_PRESCALE_W-1:0] prescale_r;
  logic                      tick;

  logic  [   NUM_QUEUES-1:0] drop_r;
  logic  [   NUM_QUEUES-1:0] drop_nxt;
  logic  [   NUM_QUEUES-1:0] fwd_r;
  logic  [   NUM_QUEUES-1:0] fwd_nxt;
  logic  [   NUM_QUEUES-1:0] storm_evt_r;
  logic  [   NUM_QUEUES-1:0] restore_evt_r;
  time_t [   NUM_QUEUES-1:0] timer_r;
  time_t [   NUM_QUEUES-1:0] timer_nxt;
  time_t [   NUM_QUEUES-1:0] calm_r;
  time_t [   NUM_QUEUES-1:0] calm_nxt;
  logic  [   NUM_QUEUES-1:0] enter;
  logic  [   NUM_QUEUES-1:0] leave;

  // prescaler
  assign tick = (prescale_r >= i_wd_prescale);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) prescale_r <= '0;
    else prescale_r <= tick ? '0 : prescale_r + 1'b1;
  end

  // timers and storm state
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int   q;
        logic storm;
        logic stuck;
        logic released;
        q = p * NUM_CLASSES + c;
        storm = drop_r[q] || fwd_r[q];
        stuck = i_wd_cfg[c].enable && i_pause[p][c] && i_q_backlog[q] && !i_flush[p];
        released = storm && !i_pause[p][c];

        enter[q] = !storm && stuck && (timer_r[q] >= i_wd_cfg[c].time_limit);
        leave[q] = storm
            && (!i_wd_cfg[c].enable || (released && (calm_r[q] >= i_wd_cfg[c].recovery)));

        if (!stuck || storm) timer_nxt[q] = '0;
        else if (tick && (timer_r[q] != '1)) timer_nxt[q] = timer_r[q] + 1'b1;
        else timer_nxt[q] = timer_r[q];

        if (!released) calm_nxt[q] = '0;
        else if (tick && (calm_r[q] != '1)) calm_nxt[q] = calm_r[q] + 1'b1;
        else calm_nxt[q] = calm_r[q];

        // the action is latched so that a configuration change cannot turn a drained queue
        // into a forwarded one in mid-storm
        drop_nxt[q] = enter[q] ? i_wd_cfg[c].drop : (drop_r[q] && !leave[q]);
        fwd_nxt[q]  = enter[q] ? !i_wd_cfg[c].drop : (fwd_r[q] && !leave[q]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r        <= '0;
      fwd_r         <= '0;
      storm_evt_r   <= '0;
      restore_evt_r <= '0;
      timer_r       <= '0;
      calm_r        <= '0;
    end else begin
      drop_r        <= drop_nxt;
      fwd_r         <= fwd_nxt;
      storm_evt_r   <= enter;
      restore_evt_r <= leave;
      timer_r       <= timer_nxt;
      calm_r        <= calm_nxt;
    end
  end

  assign o_wd_drop        = drop_r;
  assign o_wd_fwd         = fwd_r;
  assign o_wd_storm_evt   = storm_evt_r;
  assign o_wd_restore_evt = restore_evt_r;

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
