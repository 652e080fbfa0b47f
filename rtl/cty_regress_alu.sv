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
    output logic                   dx_wide,
    output logic                   dy_wide,
    output logic                   dividend_wide,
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
  logic   [            OMOD_W-1:0] ref_o_q;
  local_t                          apply_q;

  // Shared adder
  logic   [             ACC_W-1:0] p_operand;
  logic   [             ACC_W-1:0] q_operand;
  logic   [               ACC_W:0] sum;

  // Accumulators and sums
  logic   [             ACC_W-1:0] x_q;
  logic   [             ACC_W-1:0] y_q;
  logic   [              S1_W-1:0] s1_q;
  logic   [              SY_W-1:0] sy_q;
  rate_t                           rate_q;
  rate_t                           last_rate_q;
  logic                            top_q;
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
  logic   [           WORST_W-1:0] worst_q;
  logic   [            SLOT_W-1:0] worst_slot_q;
  logic                            worst_found_q;
  logic   [        QUOTIENT_W-1:0] rate_mag;

  // Newest point registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_x_q <= '0;
      ref_t_q <= '0;
      ref_o_q <= '0;
    end else if (point_write) begin
      ref_x_q <= point_stamp;
      ref_t_q <= point_time;
      ref_o_q <= sum[OMOD_W-1:0];
    end
  end

  assign point_offset = sum[OMOD_W-1:0];

  // Arrival time, then the apply instant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) apply_q <= '0;
    else if (point_write) apply_q <= local_time;
    else if (ctrl.apply_load) apply_q <= sum[ACC_W-1:FRAC_W];
  end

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
      P_POINT_T: p_operand = ACC_W'(point_time[OFFSET_LSB+:OMOD_W]);
      default:   p_operand = '0;
    endcase
  end

  always_comb begin
    case (ctrl.q_sel)
      Q_MC:       q_operand = mc;
      Q_REF_O:    q_operand = ACC_W'(ref_o_q);
      Q_REF_XMOD: q_operand = ACC_W'(ref_x_q[PHASE_W+:XMOD_W]);
      Q_AGE:      q_operand = ACC_W'({cfg.age_limit, AGE_UNIT_SHIFT'(0)});
      Q_S1:       q_operand = {{(ACC_W - S1_W) {s1_q[S1_W-1]}}, s1_q};
      Q_RATE:     q_operand = {{(ACC_W - RATE_W) {rate_q[RATE_W-1]}}, rate_q};
      Q_POINT_X:  q_operand = ACC_W'(point_stamp[OMOD_W-1:0]);
      Q_DELAY:    q_operand = {LOCAL_W'(APPLY_DELAY), FRAC_W'(0)};
      Q_REF_X:    q_operand = {ref_x_q, STAMP_SHIFT'(0)};
      Q_REF_T:    q_operand = {ref_t_q, TIME_SHIFT'(0)};
      default:    q_operand = '0;
    endcase
  end

  // Add or subtract with one bit of headroom
  always_comb begin
    logic p_top;
    logic q_top;
    p_top = ctrl.p_top_div ? top_q : (ctrl.p_top_zero ? 1'b0 : p_operand[ACC_W-1]);
    q_top = ctrl.q_top_zero ? 1'b0 : q_operand[ACC_W-1];
    sum = {p_top, p_operand} + ({q_top, q_operand} ^ {(ACC_W + 1) {ctrl.add_sub}}) +
        (ACC_W + 1)'(ctrl.add_sub | ctrl.add_round);
  end

  assign sum_negative = sum[ACC_W];

  // Rate magnitude after rounding
  assign rate_mag = sum[QUOTIENT_W:1];

  // Residual in 1/64 tick, folded to a magnitude and saturated
  assign residual = x_q[ACC_W-1:RESIDUAL_LSB];
  assign residual_mag = residual ^ {(ACC_W - RESIDUAL_LSB) {residual[ACC_W-RESIDUAL_LSB-1]}};
  assign residual_sat = (|residual_mag[ACC_W-RESIDUAL_LSB-1:WORST_W]) ? '1 :
      residual_mag[WORST_W-1:0];

  // Flags for the sequencer
  assign dx_wide = sum[XMOD_W-1] != sum[XMOD_W-2];
  assign dy_wide = sum[OMOD_W-1] != sum[OMOD_W-2];
  assign dividend_wide = |y_q[ACC_W-1:ACC_W-DIVIDEND_SHIFT];
  assign rate_fits = (rate_mag[QUOTIENT_W-1:QUOTIENT_W-2] == 2'b00) ||
        (sign_n_q && (rate_mag == (QUOTIENT_W'(1) << (RATE_W - 1))));
  assign residual_worse = !worst_found_q || (residual_sat > worst_q);
  assign outlier = worst_found_q && (worst_q >= WORST_W'(cfg.outlier_limit));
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) x_q <= '0;
    else if (ctrl.x_clear) x_q <= '0;
    else if (ctrl.x_load || (ctrl.step_x && mp[0])) x_q <= sum[ACC_W-1:0];
    else if (ctrl.step_right) x_q <= mp[0] ? sum[ACC_W:1] : {x_q[ACC_W-1], x_q[ACC_W-1:1]};
  end

  // Accumulator y, also the divider remainder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) y_q <= '0;
    else if (ctrl.y_clear) y_q <= '0;
    else if (ctrl.y_load || (ctrl.step_y && mp[0]) || (ctrl.y_commit && !sum_negative))
      y_q <= sum[ACC_W-1:0];
    else if (ctrl.y_load_masked) y_q <= {sum[ACC_W-1:INTERCEPT_SHIFT], INTERCEPT_SHIFT'(0)};
    else if (ctrl.y_shift) y_q <= {y_q[ACC_W-2:0], 1'b0};
    else if (ctrl.y_divide) y_q <= {y_q[ACC_W-2:0], divide_bit};
  end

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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_q <= '0;
    else if (ctrl.s1_clear) s1_q <= '0;
    else if (ctrl.s1_load) s1_q <= sum[S1_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sy_q <= '0;
    else if (ctrl.sy_clear) sy_q <= '0;
    else if (ctrl.sy_load) sy_q <= sum[SY_W-1:0];
  end

  // Rate of this fit and of the last delivered fit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rate_q <= '0;
    else if (ctrl.rate_round) rate_q <= sum[RATE_W:1];
    else if (ctrl.rate_sign) rate_q <= sum[RATE_W-1:0];
    else if (ctrl.rate_keep) rate_q <= last_rate_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_rate_q <= '0;
    else if (ctrl.last_rate_load) last_rate_q <= rate_q;
  end

  // Worst residual of the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      worst_q       <= '0;
      worst_slot_q  <= '0;
      worst_found_q <= 1'b0;
    end else if (ctrl.worst_clear) begin
      worst_q       <= '0;
      worst_slot_q  <= '0;
      worst_found_q <= 1'b0;
    end else if (ctrl.worst_update) begin
      worst_q       <= residual_sat;
      worst_slot_q  <= slot;
      worst_found_q <= 1'b1;
    end
  end

  // Worst slot and fit fields
  assign worst_slot = worst_slot_q;
  assign rate       = rate_q;
  assign apply_at   = apply_q;
  assign target     = x_q[ACC_W-1:TIME_SHIFT];

endmodule
