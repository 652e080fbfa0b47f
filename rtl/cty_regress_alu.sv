// Clarity-TSU regression datapath

module cty_regress_alu
  import cty_pkg::*;
  import cty_regress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input alu_ctrl_t                   ctrl,
    input regress_cfg_t                cfg,
    input stamp_t                      point_stamp,
    input air_time_t                   point_time,
    input logic                        point_write,
    input local_t                      local_time,
    input entry_t                      entry,
    input logic         [POINTS_W-1:0] points,
    input logic         [  SLOT_W-1:0] slot,

    output logic                   sum_negative,
    output logic                   no_spread,
    output logic                   dx_wide,
    output logic                   dy_wide,
    output logic                   offset_far,
    output logic                   rate_fits,
    output logic                   residual_worse,
    output logic                   outlier,
    output logic      [SLOT_W-1:0] worst_slot,
    output logic                   sign_n,
    output logic                   sign_a,
    output logic      [OMOD_W-1:0] point_offset,
    output rate_t                  rate,
    output local_t                 apply_at,
    output air_time_t              target
);

  // Newest point
  logic   [           STAMP_W-1:0] ref_x_q;
  logic   [        AIR_TIME_W-1:0] ref_t_q;
  logic   [           STAMP_W-1:0] ref_o_q;
  local_t                          apply_q;
  local_t                          apply_d;
  logic                            apply_en;

  // Shared adder
  logic   [             ACC_W-1:0] p_operand;
  logic   [             ACC_W-1:0] q_operand;
  logic                            add_sub;
  logic   [               ACC_W:0] sum;

  // Accumulators and sums
  logic   [             ACC_W-1:0] x_q;
  logic   [             ACC_W-1:0] x_d;
  logic                            x_en;
  logic   [             ACC_W-1:0] y_q;
  logic   [             ACC_W-1:0] y_d;
  logic                            y_en;
  logic   [              S1_W-1:0] s1_q;
  logic   [              SY_W-1:0] sy_q;
  rate_t                           rate_q;
  rate_t                           rate_d;
  rate_t                           last_rate_q;
  logic                            top_q;
  logic                            spread_q;
  logic                            sign_n_q;
  logic                            sign_a_q;

  // Multiplier operands and divider
  logic   [             ACC_W-1:0] mc;
  logic   [              MP_W-1:0] mp;
  logic                            step_any;
  logic                            divide_bit;

  // Residual and rate checks
  logic   [ACC_W-RESIDUAL_LSB-1:0] residual;
  logic   [ACC_W-RESIDUAL_LSB-1:0] residual_mag;
  logic   [           WORST_W-1:0] residual_sat;
  worst_t                          worst_q;
  worst_t                          worst_d;
  logic   [        QUOTIENT_W-1:0] rate_mag;

  // Newest point registers
  cty_gated_reg #(
      .WIDTH(STAMP_W + AIR_TIME_W)
  ) u_ref (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (point_write),
      .d    ({point_stamp, point_time}),
      .q    ({ref_x_q, ref_t_q})
  );

  // Take the full offset over from x one cycle after the write. It is still
  // the previous point's offset in that cycle, for the distance check.
  cty_gated_reg #(
      .WIDTH(STAMP_W)
  ) u_ref_o (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ctrl.ref_load),
      .d    (x_q[STAMP_W-1:0]),
      .q    (ref_o_q)
  );

  assign point_offset = sum[OMOD_W-1:0];

  // Arrival time, then the apply instant
  assign apply_en = point_write || ctrl.apply_load;
  assign apply_d = point_write ? local_time : sum[ACC_W-1:FRAC_W];

  cty_gated_reg #(
      .WIDTH(LOCAL_W)
  ) u_apply (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (apply_en),
      .d    (apply_d),
      .q    (apply_q)
  );

  // Select adder operands
  always_comb begin
    case (ctrl.p_sel)
      P_X:       p_operand = x_q;
      P_Y:       p_operand = y_q;
      P_ENTRY_O: p_operand = ACC_W'(entry.o);
      P_ENTRY_X: p_operand = ACC_W'(entry.x);
      P_MP:      p_operand = {{(ACC_W - MP_W) {mp[MP_W-1]}}, mp};
      P_SY:      p_operand = {{(ACC_W - SY_W) {sy_q[SY_W-1]}}, sy_q};
      P_APPLY:   p_operand = {apply_q, FRAC_W'(0)};
      P_POINT_T: p_operand = ACC_W'(point_time[OFFSET_LSB+:STAMP_W]);
      default:   p_operand = '0;
    endcase
  end

  always_comb begin
    case (ctrl.q_sel)
      Q_MC:       q_operand = mc;
      Q_REF_O:    q_operand = ACC_W'(ref_o_q);
      Q_REF_XMOD: q_operand = ACC_W'(ref_x_q[PHASE_W+X_DROP_W+:XMOD_W]);
      Q_AGE:      q_operand = ACC_W'({cfg.age_limit, (AGE_UNIT_SHIFT - X_DROP_W)'(0)});
      Q_S1:       q_operand = {{(ACC_W - S1_W) {s1_q[S1_W-1]}}, s1_q};
      Q_RATE:     q_operand = {{(ACC_W - RATE_W) {rate_q[RATE_W-1]}}, rate_q};
      Q_POINT_X:  q_operand = ACC_W'(point_stamp);
      Q_DELAY:    q_operand = {LOCAL_W'(APPLY_DELAY), FRAC_W'(0)};
      Q_REF_X:    q_operand = {ref_x_q, STAMP_SHIFT'(0)};
      Q_REF_T:    q_operand = ref_t_q;
      default:    q_operand = '0;
    endcase
  end

  // Divide without restoring: a negative remainder adds the divisor back in
  // the next step instead of reloading y, so the adder never reaches y's
  // clock gate. The remainder stays within the divisor, below 2^61.
  assign add_sub = ctrl.add_sub && !(ctrl.p_top_div && top_q);

  // Add or subtract with one bit of headroom
  always_comb begin
    logic p_top;
    logic q_top;
    p_top = ctrl.p_top_div ? top_q : (ctrl.p_top_zero ? 1'b0 : p_operand[ACC_W-1]);
    q_top = ctrl.q_top_zero ? 1'b0 : q_operand[ACC_W-1];
    sum = {p_top, p_operand} + ({q_top, q_operand} ^ {(ACC_W + 1) {add_sub}}) +
        (ACC_W + 1)'(add_sub | ctrl.add_round);
  end

  assign sum_negative = sum[ACC_W];


  // Rate magnitude after rounding
  assign rate_mag = sum[QUOTIENT_W:1];

  // Residual in 1/64 tick, folded to a magnitude and saturated
  assign residual = x_q[ACC_W-1:RESIDUAL_LSB];
  assign residual_mag = residual ^ {(ACC_W - RESIDUAL_LSB) {residual[ACC_W-RESIDUAL_LSB-1]}};
  assign residual_sat = (|residual_mag[ACC_W-RESIDUAL_LSB-1:WORST_W]) ? '1 :
      residual_mag[WORST_W-1:0];

  // Flags for the sequencer. Dropping a dx that does not fit also makes
  // every AGE_LIMIT above 0x2_0000 act as 0x2_0000, so the limit needs no clamp.
  assign dx_wide = sum[XMOD_W-1] != sum[XMOD_W-2];
  assign dy_wide = (sum[OMOD_W-1] != sum[OMOD_W-2]) || (sum[OMOD_W-2] && !(|sum[OMOD_W-3:0]));
  assign offset_far = sum[STAMP_W-1] ? !((&sum[STAMP_W-2:OFAR_W]) && (|sum[OFAR_W-1:0])) :
      (|sum[STAMP_W-2:OFAR_W]);
  assign rate_fits = (rate_mag[QUOTIENT_W-1:QUOTIENT_W-2] == 2'b00) ||
        (sign_n_q && (rate_mag == (QUOTIENT_W'(1) << (RATE_W - 1))));
  assign residual_worse = !worst_q.found || (residual_sat > worst_q.value);
  assign outlier = worst_q.found && (worst_q.value >= WORST_W'(cfg.outlier_limit));
  assign sign_n = sign_n_q;
  assign sign_a = sign_a_q;

  assign step_any = ctrl.step_x || ctrl.step_y || ctrl.step_right;

  // Multiplier operands
  cty_regress_mul #(
      .ACC_W       (ACC_W),
      .MULTIPLIER_W(MP_W),
      .OFFSET_W    (OMOD_W),
      .DELTA_W     (DX_W)
  ) u_mul (
      .clk           (clk),
      .rst_n         (rst_n),
      .sum           (sum[ACC_W-1:0]),
      .mc_load_full  (ctrl.mc_load_full),
      .mc_load_offset(ctrl.mc_load_offset),
      .mc_load_delta (ctrl.mc_load_delta),
      .mc_shift      (ctrl.step_x || ctrl.step_y),
      .mp_load_full  (ctrl.mp_load_full),
      .mp_load_delta (ctrl.mp_load_delta),
      .mp_load_const (ctrl.mp_load_const),
      .mp_const      (ctrl.mp_const),
      .mp_shift      (step_any),
      .mp_quotient   (ctrl.mp_quotient),
      .quotient_bit  (!sum_negative),
      .mc            (mc),
      .mp            (mp)
  );

  // Divider by the point count
  cty_regress_div #(
      .COUNT_W(POINTS_W)
  ) u_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctrl.divide_clear),
      .step        (ctrl.y_divide),
      .divisor     (points),
      .dividend_bit(y_q[ACC_W-1]),
      .quotient_bit(divide_bit)
  );

  // Accumulator x
  always_comb begin
    x_en = ctrl.x_clear || ctrl.x_load || (ctrl.step_x && mp[0]) || ctrl.step_right;
    x_d  = sum[ACC_W-1:0];
    if (ctrl.x_clear) x_d = '0;
    else if (ctrl.step_right) x_d = mp[0] ? sum[ACC_W:1] : {x_q[ACC_W-1], x_q[ACC_W-1:1]};
  end

  cty_gated_reg #(
      .WIDTH(ACC_W)
  ) u_x (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (x_en),
      .d    (x_d),
      .q    (x_q)
  );

  // Accumulator y, also the divider remainder
  always_comb begin
    y_en = ctrl.y_clear || ctrl.y_load || ctrl.y_load_masked || (ctrl.step_y && mp[0]) ||
        ctrl.y_commit || ctrl.y_shift || ctrl.y_divide;
    y_d = {
      sum[ACC_W-1:INTERCEPT_SHIFT],
      sum[INTERCEPT_SHIFT-1:0] & {INTERCEPT_SHIFT{!ctrl.y_load_masked}}
    };
    if (ctrl.y_clear) y_d = '0;
    else if (ctrl.y_shift || ctrl.y_divide) y_d = {y_q[ACC_W-2:0], ctrl.y_divide && divide_bit};
  end

  cty_gated_reg #(
      .WIDTH(ACC_W)
  ) u_y (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (y_en),
      .d    (y_d),
      .q    (y_q)
  );

  // Flag a nonzero dx in the sum of squares, which avoids a wide zero test on D
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) spread_q <= 1'b0;
    else if (ctrl.s1_clear) spread_q <= 1'b0;
    else if (ctrl.step_x && mp[0]) spread_q <= 1'b1;
  end

  assign no_spread = !spread_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) top_q <= 1'b0;
    else if (ctrl.top_load) top_q <= y_q[ACC_W-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sign_n_q <= 1'b0;
      sign_a_q <= 1'b0;
    end else begin
      if (ctrl.sign_n_load) sign_n_q <= y_q[ACC_W-1];
      if (ctrl.sign_a_load) sign_a_q <= y_q[ACC_W-1];
    end
  end

  // First-order sums
  cty_gated_reg #(
      .WIDTH(S1_W)
  ) u_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ctrl.s1_clear || ctrl.s1_load),
      .d    (sum[S1_W-1:0] & {S1_W{!ctrl.s1_clear}}),
      .q    (s1_q)
  );

  cty_gated_reg #(
      .WIDTH(SY_W)
  ) u_sy (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ctrl.sy_clear || ctrl.sy_load),
      .d    (sum[SY_W-1:0] & {SY_W{!ctrl.sy_clear}}),
      .q    (sy_q)
  );

  // Rate of this fit and of the last delivered fit
  always_comb begin
    rate_d = sum[RATE_W-1:0];
    if (ctrl.rate_round) rate_d = sum[RATE_W:1];
    else if (ctrl.rate_keep) rate_d = last_rate_q;
  end

  cty_gated_reg #(
      .WIDTH(RATE_W)
  ) u_rate (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ctrl.rate_round || ctrl.rate_sign || ctrl.rate_keep),
      .d    (rate_d),
      .q    (rate_q)
  );

  cty_gated_reg #(
      .WIDTH(RATE_W)
  ) u_last_rate (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ctrl.last_rate_load),
      .d    (rate_q),
      .q    (last_rate_q)
  );

  // Worst residual of the pass
  always_comb begin
    worst_d.found = !ctrl.worst_clear;
    worst_d.slot  = ctrl.worst_clear ? '0 : slot;
    worst_d.value = ctrl.worst_clear ? '0 : residual_sat;
  end

  cty_gated_reg #(
      .WIDTH($bits(worst_t))
  ) u_worst (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ctrl.worst_clear || ctrl.worst_update),
      .d    (worst_d),
      .q    (worst_q)
  );

  // Worst slot and fit fields
  assign worst_slot = worst_q.slot;
  assign rate       = rate_q;
  assign apply_at   = apply_q;
  assign target     = x_q;

endmodule
