// Local counter and network time

module cty_timebase
  import cty_pkg::*;
(
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The bound checker samples rst_n on the clock to check outputs in reset.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic                        regs_timebase_enable,
    input timebase_cfg_t               regs_timebase_cfg,
    input timebase_cmd_t               regs_timebase_cmd,
    input fit_t                        regress_timebase_fit,
    input logic          [EPOCH_W-1:0] flood_timebase_epoch,
    input logic                        flood_timebase_root,
    input logic                        flood_timebase_new_epoch,

    output local_t           timebase_all_local,
    output air_time_t        timebase_stamp_network_time,
    output fit_event_t       timebase_flood_fit,
    output sync_state_t      timebase_flood_state,
    output timebase_status_t timebase_regs_status,
    output timebase_events_t timebase_regs_events,
    output logic             timebase_pin_pulse,
    output time_port_t       timebase_tsch_time
);

  // Slew term in 2^-40 tick: SLEW_MAX * 2^-24 needs 16 more bits and a sign
  localparam int unsigned SLEW_POS = NT_FRAC_W - SLEW_MAX_SHIFT;
  localparam int unsigned SLEW_TERM_W = SLEW_MAX_W + SLEW_POS + 1;

  // Phase error kept for the slew; anything wider clamps at every shift
  localparam int unsigned SHIFT_MAX = (1 << SLEW_SHIFT_W) - 1;
  localparam int unsigned ERROR_W = SLEW_TERM_W + SHIFT_MAX;
  localparam int unsigned WINDOW_W = SHIFT_MAX;

  // Integer part of e that can still be within PHASE_ALARM
  localparam int unsigned ALARM_MAG_W = ALARM_W + 1;
  localparam int unsigned ALARM_POS = NT_FRAC_W + ALARM_MAG_W - 1;

  // The countdown to the apply instant only covers the fixed fit delay
  localparam int unsigned DELAY_W = $clog2(APPLY_DELAY + 1);

  // Field positions in 2^-40 tick
  localparam int unsigned PHASE_POS = NT_FRAC_W - PHASE_W;
  localparam int unsigned TARGET_PAD = NT_FRAC_W - AIR_FRAC_W;
  localparam int unsigned FRAC_SUM_W = NT_FRAC_W + 2;

  typedef struct packed {
    logic [EPOCH_W-1:0]    epoch;
    logic [POINT_ID_W-1:0] id;
    logic                  lockable;
    rate_t                 rate;
    air_time_t             target;
  } pend_fit_t;

  typedef struct packed {
    logic [SLEW_TERM_W-1:0] term;
    logic                   carry;
  } slew_t;

  typedef struct packed {
    logic [EPOCH_W-1:0]    epoch;
    logic [POINT_ID_W-1:0] id;
  } fit_ref_t;

  typedef struct packed {
    logic phase;
    logic shift;
    logic alarm;
  } error_range_t;

  typedef struct packed {
    logic                          saturate;
    logic signed [PHASE_ERR_W-1:0] value;
  } phase_err_t;

  typedef enum logic [1:0] {
    SLEW_IDLE,
    SLEW_SHIFT,
    SLEW_ACTIVE
  } slew_state_e;

  local_t                                                local_q;
  local_t                                                local_d;
  nt_t                                                   nt_q;
  nt_t                                                   nt_d;

  logic                                                  pend_valid_q;
  logic                                                  pend_valid_d;
  pend_fit_t                                             pend_q;
  pend_fit_t                                             pend_d;
  logic             [     DELAY_W-1:0]                   pend_delay_q;
  logic             [     DELAY_W-1:0]                   pend_delay_d;
  logic                                                  pend_due_q;
  logic                                                  apply;
  logic                                                  step;

  rate_t                                                 rate_q;
  rate_t                                                 rate_d;
  slew_t                                                 slew_q;
  slew_t                                                 slew_d;
  logic                                                  slew_load;
  logic             [ SLEW_TERM_W-1:0]                   slew_now;
  logic                                                  slew_carry_now;
  nt_t                                                   base;
  logic             [  FRAC_SUM_W-1:0]                   frac_rate;
  logic             [  FRAC_SUM_W-1:0]                   frac_slew;
  logic             [  FRAC_SUM_W-1:0]                   frac_sum;
  local_t                                                tick_plus_two;

  logic signed      [        NT_W-1:0]                   error;
  logic             [  TARGET_PAD-1:0]                   error_low;
  // The low bit only brings the borrow in
  // verilator lint_off UNUSEDSIGNAL
  logic             [    AIR_TIME_W:0]                   error_high;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                  nt_low_nonzero_q;
  error_range_t                                          high_ones;
  error_range_t                                          high_zeros;
  logic                                                  error_big;
  logic             [ ALARM_MAG_W-1:0]                   alarm_limit;
  logic             [ ALARM_MAG_W-1:0]                   alarm_limit_inverted;
  logic             [ ALARM_MAG_W-1:0]                   error_field_inverted;
  logic             [   ALARM_MAG_W:0]                   alarm_positive;
  logic             [   ALARM_MAG_W:0]                   alarm_negative;
  logic                                                  error_ok;
  phase_err_t                                            phase_err_d;
  phase_err_t                                            phase_err_q;
  logic signed      [ PHASE_ERR_W-1:0]                   phase_err_out;
  logic                                                  phase_ok_q;

  slew_state_e                                           slew_state_q;
  slew_state_e                                           slew_state_d;
  logic signed      [     ERROR_W-1:0]                   shift_q;
  logic                                                  shift_big_q;
  logic             [SLEW_SHIFT_W-1:0]                   slew_shift_q;
  logic             [    WINDOW_W-1:0]                   count_q;
  logic                                                  capture;
  logic             [    WINDOW_W-1:0]                   window_mask;
  logic                                                  window_end;
  logic             [     ERROR_W-2:0]                   shift_magnitude;
  logic             [  SLEW_MAX_W-1:0]                   shift_upper;
  logic             [  SLEW_MAX_W-1:0]                   slew_max_inverted;
  logic             [    SLEW_MAX_W:0]                   clamp_margin;
  logic                                                  slew_clamp;
  logic             [ SLEW_TERM_W-1:0]                   slew_term;

  logic                                                  locked_q;
  logic                                                  locked_d;

  logic             [     NUM_CMP-1:0]                   cmp_fire;
  logic             [     NUM_CMP-1:0]                   cmp_armed;
  logic             [     NUM_CMP-1:0][     LOCAL_W-1:0] cmp_value;
  logic             [     NUM_CMP-1:0][CMP_PERIOD_W-1:0] cmp_period;
  logic             [     PULSE_W-1:0]                   pulse_count_q;
  logic             [     PULSE_W-1:0]                   pulse_count_d;
  logic                                                  pulse_q;

  timebase_events_t                                      events_q;
  logic                                                  applied_q;
  logic                                                  tsch_sync_q;
  fit_ref_t                                              applied_fit;
  fit_ref_t                                              applied_fit_q;

  // Advance or preset the local counter
  always_comb begin
    local_d = local_t'(ripple_add(AIR_TIME_W'(local_q), '0, 1'b1));
    if (regs_timebase_cmd.preset && !regs_timebase_enable) begin
      local_d = regs_timebase_cmd.preset_value;
    end
  end

  // Pending fit
  // Compare the epoch when the fit arrives and drop the fit at the epoch
  // step, so the apply cycle sees flops only and the epoch compare stays off
  // the network-time adder.
  assign apply = pend_due_q && !flood_timebase_new_epoch;
  assign step  = apply && !locked_q;

  always_comb begin
    pend_valid_d = pend_valid_q && !apply && !flood_timebase_new_epoch;
    if (regress_timebase_fit.valid) begin
      pend_valid_d = regress_timebase_fit.epoch == flood_timebase_epoch;
    end
  end

  // Count down to the apply instant, starting from apply_at - local - 1.
  // The due flag is registered ahead to keep the zero test off the network-time adder.
  always_comb begin
    pend_delay_d = DELAY_W'(ripple_add(AIR_TIME_W'(pend_delay_q), '1, 1'b0));
    if (regress_timebase_fit.valid) begin
      pend_delay_d = DELAY_W'(ripple_add(
        AIR_TIME_W'(regress_timebase_fit.apply_at[DELAY_W-1:0]),
        AIR_TIME_W'(~local_q[DELAY_W-1:0]),
        1'b0
      ));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pend_delay_q <= '0;
      pend_due_q   <= 1'b0;
    end else begin
      pend_valid_q <= pend_valid_d;
      pend_delay_q <= pend_delay_d;
      pend_due_q   <= pend_valid_d && pend_delay_d == '0;
    end
  end

  // Hold the pending fit
  assign pend_d.epoch = regress_timebase_fit.epoch;
  assign pend_d.id = regress_timebase_fit.id;
  assign pend_d.lockable = |regress_timebase_fit.points[POINTS_W-1:1];
  assign pend_d.rate = regress_timebase_fit.rate;
  assign pend_d.target = regress_timebase_fit.target;

  cty_gated_reg #(
      .WIDTH($bits(pend_fit_t))
  ) u_pend (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (regress_timebase_fit.valid),
      .d    (pend_d),
      .q    (pend_q)
  );

  // Phase error of the apply cycle
  // The target has no bits below the air format, so the borrow out of those
  // bits is whether NT has any set. It is registered from the next network
  // time, which keeps the low bits off the lookahead subtraction of the rest.
  assign error_low = TARGET_PAD'(ripple_add(AIR_TIME_W'(~nt_q.frac[TARGET_PAD-1:0]), '0, 1'b1));
  assign error_high = {pend_q.target, 1'b1} + {~nt_q[NT_W-1:TARGET_PAD], !nt_low_nonzero_q};
  assign error = {error_high[AIR_TIME_W:1], error_low};

  // Find the upper bits that are all ones or all zeros, nested for the three range tests.
  // The sign comes last out of the borrow chain, so the tests avoid fanning it out.
  assign high_ones.phase = &error[NT_W-1:PHASE_POS+PHASE_ERR_W-1];
  assign high_ones.shift = high_ones.phase && &error[PHASE_POS+PHASE_ERR_W-2:ERROR_W-1];
  assign high_ones.alarm = high_ones.shift && &error[ERROR_W-2:ALARM_POS];
  assign high_zeros.phase = !(|error[NT_W-1:PHASE_POS+PHASE_ERR_W-1]);
  assign high_zeros.shift = high_zeros.phase && !(|error[PHASE_POS+PHASE_ERR_W-2:ERROR_W-1]);
  assign high_zeros.alarm = high_zeros.shift && !(|error[ERROR_W-2:ALARM_POS]);
  assign error_big = !high_ones.shift && !high_zeros.shift;

  // Compare |e| with the alarm limit on both signs; ~e_int < PHASE_ALARM covers the negative side exactly
  assign alarm_limit = ALARM_MAG_W'(regs_timebase_cfg.phase_alarm);
  assign alarm_limit_inverted = ~alarm_limit;
  assign error_field_inverted = ~error[ALARM_POS-:ALARM_MAG_W];
  assign alarm_positive = (ALARM_MAG_W + 1)'(ripple_add(
      AIR_TIME_W'(error[ALARM_POS-:ALARM_MAG_W]), AIR_TIME_W'(alarm_limit_inverted), 1'b1
  ));
  assign alarm_negative = (ALARM_MAG_W + 1)'(ripple_add(
      AIR_TIME_W'(error_field_inverted), AIR_TIME_W'(alarm_limit_inverted), 1'b1
  ));
  assign error_ok = (high_zeros.alarm && (!alarm_positive[ALARM_MAG_W]
      || (error[ALARM_POS-:ALARM_MAG_W] == alarm_limit && error[NT_FRAC_W-1:0] == '0)))
      || (high_ones.alarm && !alarm_negative[ALARM_MAG_W]);

  // Keep e in 1/64 tick with its true sign and a saturation flag
  // The flag is applied where the register is read, to keep the range test
  // from fanning out to every bit at the end of the subtraction.
  assign phase_err_d = '{
          saturate: !high_ones.phase && !high_zeros.phase,
          value: {error[NT_W-1], error[PHASE_POS+:PHASE_ERR_W-1]}
      };
  assign phase_err_out = phase_err_q.saturate
      ? {phase_err_q.value[PHASE_ERR_W-1], {(PHASE_ERR_W - 1) {!phase_err_q.value[PHASE_ERR_W-1]}}}
      : phase_err_q.value;

  // Lock from a fit or from becoming root; relock wins
  assign locked_d = !regs_timebase_cmd.relock
      && (locked_q || flood_timebase_root || (apply && pend_q.lockable));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q   <= 1'b0;
      phase_ok_q <= 1'b1;
    end else begin
      locked_q <= locked_d;
      // Count a step as a zero phase error, since NT then equals the target
      if (apply) begin
        phase_ok_q <= error_ok || !locked_q;
      end
    end
  end

  // Keep the rate and the phase error of the applied fit
  cty_gated_reg #(
      .WIDTH(RATE_W)
  ) u_rate (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (apply),
      .d    (pend_q.rate),
      .q    (rate_q)
  );

  cty_gated_reg #(
      .WIDTH($bits(phase_err_t))
  ) u_phase_err (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (apply),
      .d    (phase_err_d),
      .q    (phase_err_q)
  );

  // Shift e right once per cycle until SLEW_SHIFT is reached
  assign capture = slew_state_q == SLEW_SHIFT && count_q[SLEW_SHIFT_W-1:0] == slew_shift_q;
  assign window_mask = ~({WINDOW_W{1'b1}} << slew_shift_q);
  assign window_end = slew_state_q == SLEW_ACTIVE && &(count_q | ~window_mask);

  // Clamp the shifted error to SLEW_MAX on its magnitude; ~v >= M is the same test as v < -M
  assign shift_magnitude = shift_q[ERROR_W-2:0] ^ {(ERROR_W - 1) {shift_q[ERROR_W-1]}};
  assign shift_upper = shift_magnitude[SLEW_POS+:SLEW_MAX_W];
  assign slew_max_inverted = ~regs_timebase_cfg.slew_max;
  assign clamp_margin = (SLEW_MAX_W + 1)'(ripple_add(
      AIR_TIME_W'(shift_upper), AIR_TIME_W'(slew_max_inverted), 1'b1
  ));
  assign slew_clamp = shift_big_q || |shift_magnitude[ERROR_W-2:SLEW_POS+SLEW_MAX_W]
      || (clamp_margin[SLEW_MAX_W] && (clamp_margin[SLEW_MAX_W-1:0] != '0
      || shift_q[ERROR_W-1] || |shift_magnitude[SLEW_POS-1:0]));

  // Form -SLEW_MAX as its complement plus the carry into the rate add
  always_comb begin
    slew_term = shift_q[SLEW_TERM_W-1:0];
    if (slew_clamp) begin
      slew_term = {1'b0, regs_timebase_cfg.slew_max, SLEW_POS'(0)} ^ {SLEW_TERM_W{shift_q[ERROR_W-1]}};
    end
  end

  // Slew state; an apply ends the window of the previous slew
  always_comb begin
    slew_state_d = slew_state_q;
    if (capture) begin
      slew_state_d = SLEW_ACTIVE;
    end
    if (window_end) begin
      slew_state_d = SLEW_IDLE;
    end
    if (apply) begin
      slew_state_d = locked_q ? SLEW_SHIFT : SLEW_IDLE;
    end
  end

  // Load the slew term at capture and clear it at the window end or an apply
  assign slew_load = capture || window_end || apply;
  assign slew_d.term = slew_term & {SLEW_TERM_W{capture && !apply}};
  assign slew_d.carry = slew_clamp && shift_q[ERROR_W-1] && capture && !apply;

  cty_gated_reg #(
      .WIDTH($bits(slew_t))
  ) u_slew (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (slew_load),
      .d    (slew_d),
      .q    (slew_q)
  );

  // The shift register runs freely outside the shift phase because nothing reads it there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_state_q <= SLEW_IDLE;
      shift_q      <= '0;
      shift_big_q  <= 1'b0;
      slew_shift_q <= '0;
      count_q      <= '0;
    end else begin
      slew_state_q <= slew_state_d;
      if (apply) begin
        shift_q      <= {error[NT_W-1], error[ERROR_W-2:0]};
        shift_big_q  <= error_big;
        slew_shift_q <= regs_timebase_cfg.slew_shift;
      end else begin
        shift_q <= shift_q >>> 1;
      end
      count_q <= (apply || capture) ? '0 : WINDOW_W'(ripple_add(AIR_TIME_W'(count_q), '0, 1'b1));
    end
  end

  // Network time; a step adds the tick of the apply edge to the target
  assign base = step ? {pend_q.target, TARGET_PAD'(0)} : nt_q;
  assign rate_d = apply ? pend_q.rate : rate_q;

  // Leave the old slew out of the apply cycle, because its window ends there
  assign slew_now = slew_q.term & {SLEW_TERM_W{!apply}};
  assign slew_carry_now = slew_q.carry && !apply;
  assign frac_rate = FRAC_SUM_W'(rate_d);
  assign frac_slew = FRAC_SUM_W'($signed(slew_now));

  // Reduce the three fraction terms with one carry-save row, then add with
  // lookahead, because its carry out selects the tick and a ripple misses the
  // cycle. The slew carry fills the free low bit of the carry row.
  always_comb begin
    logic [FRAC_SUM_W-1:0] save_sum;
    logic [FRAC_SUM_W-1:0] save_carry;
    save_sum = {2'b00, base.frac} ^ frac_rate ^ frac_slew;
    save_carry = {
      ({2'b00, base.frac} & frac_rate) | (({2'b00, base.frac} | frac_rate) & frac_slew)
    } << 1;
    save_carry[0] = slew_carry_now;
    frac_sum = save_sum + save_carry;
  end

  assign tick_plus_two = local_t'(ripple_add(AIR_TIME_W'(base.tick), AIR_TIME_W'(2), 1'b0));

  // Advance the integer part by 0, 1 or 2 from one incrementer on bits 47:1
  always_comb begin
    nt_d.frac = frac_sum[NT_FRAC_W-1:0];
    if (frac_sum[NT_FRAC_W+1]) begin
      nt_d.tick = base.tick;
    end else if (frac_sum[NT_FRAC_W]) begin
      nt_d.tick = tick_plus_two;
    end else if (base.tick[0]) begin
      nt_d.tick = {tick_plus_two[LOCAL_W-1:1], 1'b0};
    end else begin
      nt_d.tick = {base.tick[LOCAL_W-1:1], 1'b1};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_q          <= '0;
      nt_q             <= '0;
      nt_low_nonzero_q <= 1'b0;
    end else begin
      local_q          <= local_d;
      nt_q             <= nt_d;
      nt_low_nonzero_q <= nt_d.frac[TARGET_PAD-1:0] != '0;
    end
  end

  // Compare channels on NT rounded to the nearest tick
  for (genvar channel = 0; channel < NUM_CMP; channel++) begin : g_cmp
    cty_timebase_cmp u_cmp (
        .clk         (clk),
        .rst_n       (rst_n),
        .nt_tick     (nt_q.tick),
        .nt_round    (nt_q.frac[NT_FRAC_W-1]),
        .step        (step),
        .lo_write    (regs_timebase_cmd.cmp_lo_write[channel]),
        .hi_write    (regs_timebase_cmd.cmp_hi_write[channel]),
        .period_write(regs_timebase_cmd.cmp_period_write[channel]),
        .arm_write   (regs_timebase_cmd.arm_write[channel]),
        .arm_value   (regs_timebase_cmd.arm_value[channel]),
        .wdata       (regs_timebase_cmd.wdata),
        .fire        (cmp_fire[channel]),
        .value       (cmp_value[channel]),
        .period      (cmp_period[channel]),
        .armed       (cmp_armed[channel])
    );
  end

  // Pulse of channel 0, restarted by every fire
  always_comb begin
    pulse_count_d = pulse_count_q;
    if (pulse_count_q != '0) begin
      pulse_count_d = PULSE_W'(ripple_add(AIR_TIME_W'(pulse_count_q), '1, 1'b0));
    end
    if (cmp_fire[0]) begin
      pulse_count_d = regs_timebase_cfg.pulse_width;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_count_q <= '0;
      pulse_q       <= 1'b0;
    end else begin
      pulse_count_q <= pulse_count_d;
      // Decide on the fire last, because it comes late out of the compare
      pulse_q <= cmp_fire[0] ? regs_timebase_cfg.pulse_width != '0 : |pulse_count_q[PULSE_W-1:1];
    end
  end

  // Register events and the fit outcome
  // The step event is also the time-port strobe, so it lines up with the
  // first stepped value of nt_q.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q    <= '0;
      applied_q   <= 1'b0;
      tsch_sync_q <= 1'b0;
    end else begin
      events_q.lock        <= locked_d && !locked_q;
      events_q.phase_alarm <= apply && locked_q && !error_ok;
      events_q.step        <= step;
      events_q.cmp_fire    <= cmp_fire;
      applied_q            <= apply;
      tsch_sync_q          <= (locked_q && phase_ok_q) || flood_timebase_root;
    end
  end

  // Keep the epoch and point of the last applied fit; flood reads them with applied only
  assign applied_fit.epoch = pend_q.epoch;
  assign applied_fit.id = pend_q.id;

  cty_gated_reg #(
      .WIDTH($bits(fit_ref_t))
  ) u_applied_fit (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (apply),
      .d    (applied_fit),
      .q    (applied_fit_q)
  );

  // Outputs
  assign timebase_all_local = local_q;
  assign timebase_stamp_network_time = nt_q[NT_W-1-:AIR_TIME_W];
  assign timebase_flood_fit.applied = applied_q;
  assign timebase_flood_fit.dropped = 1'b0;
  assign timebase_flood_fit.epoch = applied_fit_q.epoch;
  assign timebase_flood_fit.id = applied_fit_q.id;
  assign timebase_flood_state.locked = locked_q;
  assign timebase_flood_state.in_sync = locked_q && phase_ok_q;
  assign timebase_regs_events = events_q;
  assign timebase_pin_pulse = pulse_q;

  assign timebase_tsch_time.network_time = nt_q.tick;
  assign timebase_tsch_time.sync = tsch_sync_q;
  assign timebase_tsch_time.step = events_q.step;

  assign timebase_regs_status.locked = locked_q;
  assign timebase_regs_status.in_sync = locked_q && phase_ok_q;
  assign timebase_regs_status.rate = rate_q;
  assign timebase_regs_status.phase_err = phase_err_out;
  assign timebase_regs_status.local_time = local_q;
  assign timebase_regs_status.network_time = nt_q[NT_W-1-:AIR_TIME_W];
  assign timebase_regs_status.cmp_value = cmp_value;
  assign timebase_regs_status.cmp_period = cmp_period;
  assign timebase_regs_status.cmp_armed = cmp_armed;

endmodule
