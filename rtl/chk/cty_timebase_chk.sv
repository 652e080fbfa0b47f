// Timebase checker

module cty_timebase_chk
  import cty_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input local_t               local_time,
    input local_t               network_tick,
    input logic                 locked,
    input logic                 apply,
    input logic                 step,
    input logic                 pend_valid,
    input logic   [EPOCH_W-1:0] pend_epoch,
    input logic   [EPOCH_W-1:0] epoch,
    input logic                 fit_valid,
    input local_t               fit_apply_at,
    input logic   [PULSE_W-1:0] pulse_width,
    input logic                 locked_out,
    input logic                 in_sync,
    input logic                 fit_applied,
    input logic                 fit_dropped,
    input logic                 event_lock,
    input logic                 event_alarm,
    input logic                 event_step,
    input logic   [NUM_CMP-1:0] event_fire,
    input logic                 pulse
);

  // Qualify the properties with a sampled reset
  bit reset_seen;

  cty_chk_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  local_t               fit_lead;
  local_t               nt_advance;
  local_t               network_tick_q;
  local_t               apply_at_q;
  logic   [PULSE_W-1:0] pulse_width_q;

  assign fit_lead   = fit_apply_at - local_time;
  assign nt_advance = network_tick - network_tick_q;

  // Track the previous tick and the newest apply instant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      network_tick_q <= '0;
      apply_at_q     <= '0;
      pulse_width_q  <= '0;
    end else begin
      network_tick_q <= network_tick;
      pulse_width_q  <= pulse_width;
      if (fit_valid) begin
        apply_at_q <= fit_apply_at;
      end
    end
  end

  // Fit timing
  a_fit_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fit_valid |-> fit_lead >= LOCAL_W'(FIT_MARGIN) && fit_lead <= LOCAL_W'(APPLY_DELAY));

  a_apply_instant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) apply |-> local_time == apply_at_q);

  // Network time monotonic, steps only while unlocked
  a_no_step_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) locked |-> !step);

  a_nt_advance :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !step |=> nt_advance <= LOCAL_W'(2));

  // Lock and fit outcome
  a_in_sync_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_sync |-> locked_out);

  a_fit_outcome :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) apply |=> fit_applied);

  a_fit_outcome_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fit_applied |-> $past(apply));

  a_fit_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !fit_dropped);

  // Pulse follows a channel 0 fire
  a_pulse_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      event_fire[0] |-> pulse == (pulse_width_q != '0));

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !event_lock && !event_alarm && !event_step
      && event_fire == '0 && !fit_applied && !fit_dropped && !pulse);

  // Apply only a fit of the current epoch
  a_apply_current_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      apply |-> pend_valid && pend_epoch == epoch);

  // Drop a pending fit in the first cycle of a new epoch
  a_stale_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pend_valid && pend_epoch != epoch |=> !pend_valid || $past(
      fit_valid
  ));

endmodule

bind cty_timebase cty_timebase_chk u_timebase_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .local_time  (local_q),
    .network_tick(nt_q.tick),
    .locked      (locked_q),
    .apply       (apply),
    .step        (step),
    .pend_valid  (pend_valid_q),
    .pend_epoch  (pend_q.epoch),
    .epoch       (flood_timebase_epoch),
    .fit_valid   (regress_timebase_fit.valid),
    .fit_apply_at(regress_timebase_fit.apply_at),
    .pulse_width (regs_timebase_cfg.pulse_width),
    .locked_out  (timebase_flood_state.locked),
    .in_sync     (timebase_flood_state.in_sync),
    .fit_applied (timebase_flood_fit.applied),
    .fit_dropped (timebase_flood_fit.dropped),
    .event_lock  (timebase_regs_events.lock),
    .event_alarm (timebase_regs_events.phase_alarm),
    .event_step  (timebase_regs_events.step),
    .event_fire  (timebase_regs_events.cmp_fire),
    .pulse       (timebase_pin_pulse)
);
