// Clarity-TSU regression sequencer

module cty_regress_seq
  import cty_pkg::*;
  import cty_regress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Table events and state
    input logic cancel,
    input logic point_write,
    input logic included,
    input logic suspect,
    input logic outlier,
    input logic outlier_newest,

    // Datapath flags
    input logic sum_negative,
    input logic no_spread,
    input logic dx_wide,
    input logic dy_wide,
    input logic offset_far,
    input logic rate_fits,
    input logic residual_worse,
    input logic sign_n,
    input logic sign_a,

    output alu_ctrl_t                ctrl,
    output logic      [  SLOT_W-1:0] slot,
    output logic      [POINTS_W-1:0] points,

    // Table updates
    output logic entry_drop,
    output logic offset_flush,
    output logic suspect_drop,
    output logic worst_drop,
    output logic pair_keep,
    output logic suspect_hold,

    // Outcome
    output logic deliver,
    output logic drop
);

  state_e                state_q;
  state_e                state_d;
  logic   [ COUNT_W-1:0] count_q;
  logic                  count_clear;
  logic                  count_hold;
  logic   [  SLOT_W-1:0] slot_q;
  logic                  slot_clear;
  logic                  slot_inc;
  logic   [POINTS_W-1:0] points_q;
  logic                  points_clear;
  logic                  points_inc;
  logic                  refit_q;
  logic                  refit_d;
  logic                  check_failed_q;
  logic                  check_failed_d;
  logic                  fit_drop;

  // Range checks on the adder result
  logic                  check_dx;
  logic                  check_age;
  logic                  check_dy;
  logic                  check_far;
  logic                  check_divisor;
  logic                  check_rate;

  // Multiply step
  logic                  step_neg;
  logic                  step_signed;
  logic                  step_last;

  typedef struct packed {
    p_sel_e p_sel;
    q_sel_e q_sel;
  } operands_t;

  operands_t operands_q;

  // Adder operands of each step, multiply steps included
  function automatic operands_t operands_of(state_e state);
    operands_t operands;
    operands = '{p_sel: P_ZERO, q_sel: Q_ZERO};
    case (state)
      START:         operands = '{p_sel: P_X, q_sel: Q_REF_O};
      SUM_DX:        operands = '{p_sel: P_ENTRY_X, q_sel: Q_REF_XMOD};
      SUM_AGE:       operands = '{p_sel: P_MP, q_sel: Q_AGE};
      SUM_DY:        operands = '{p_sel: P_ENTRY_O, q_sel: Q_REF_O};
      SUM_ADD_Y:     operands = '{p_sel: P_SY, q_sel: Q_MC};
      SUM_ADD_X:     operands = '{p_sel: P_MP, q_sel: Q_S1};
      SUM_MUL_XY:    operands = '{p_sel: P_Y, q_sel: Q_MC};
      SUM_RELOAD:    operands = '{p_sel: P_ENTRY_X, q_sel: Q_REF_XMOD};
      SUM_MUL_XX:    operands = '{p_sel: P_X, q_sel: Q_MC};
      SXX_COPY:      operands = '{p_sel: P_X, q_sel: Q_ZERO};
      SXX_MUL:       operands = '{p_sel: P_X, q_sel: Q_MC};
      S1_LOAD:       operands = '{p_sel: P_ZERO, q_sel: Q_S1};
      S1_MUL:        operands = '{p_sel: P_X, q_sel: Q_MC};
      SXY_COPY:      operands = '{p_sel: P_Y, q_sel: Q_ZERO};
      SXY_MUL:       operands = '{p_sel: P_Y, q_sel: Q_MC};
      SY_LOAD:       operands = '{p_sel: P_SY, q_sel: Q_ZERO};
      SY_LOAD_S1:    operands = '{p_sel: P_ZERO, q_sel: Q_S1};
      SY_MUL:        operands = '{p_sel: P_Y, q_sel: Q_MC};
      DIV_COPY:      operands = '{p_sel: P_Y, q_sel: Q_ZERO};
      DIV_ABS:       operands = '{p_sel: P_Y, q_sel: Q_MC};
      DIV_LOAD:      operands = '{p_sel: P_X, q_sel: Q_ZERO};
      DIV_PRESHIFT:  operands = '{p_sel: P_X, q_sel: Q_MC};
      DIV_CHECK:     operands = '{p_sel: P_Y, q_sel: Q_MC};
      DIV_SUB:       operands = '{p_sel: P_Y, q_sel: Q_MC};
      DIV_ROUND:     operands = '{p_sel: P_MP, q_sel: Q_ZERO};
      DIV_SIGN:      operands = '{p_sel: P_ZERO, q_sel: Q_RATE};
      INT_LOAD:      operands = '{p_sel: P_SY, q_sel: Q_ZERO};
      INT_MUL_SY:    operands = '{p_sel: P_Y, q_sel: Q_MC};
      INT_LOAD_RATE: operands = '{p_sel: P_ZERO, q_sel: Q_RATE};
      INT_LOAD_S1:   operands = '{p_sel: P_ZERO, q_sel: Q_S1};
      INT_MUL:       operands = '{p_sel: P_Y, q_sel: Q_MC};
      INT_COPY:      operands = '{p_sel: P_Y, q_sel: Q_ZERO};
      INT_ABS:       operands = '{p_sel: P_Y, q_sel: Q_MC};
      RES_COPY:      operands = '{p_sel: P_Y, q_sel: Q_ZERO};
      RES_OFFSET:    operands = '{p_sel: P_X, q_sel: Q_MC};
      RES_DY:        operands = '{p_sel: P_ENTRY_O, q_sel: Q_REF_O};
      RES_MUL_DY:    operands = '{p_sel: P_X, q_sel: Q_MC};
      RES_COPY_X:    operands = '{p_sel: P_X, q_sel: Q_ZERO};
      RES_SCALE:     operands = '{p_sel: P_X, q_sel: Q_MC};
      RES_LOAD_RATE: operands = '{p_sel: P_ZERO, q_sel: Q_RATE};
      RES_DX:        operands = '{p_sel: P_ENTRY_X, q_sel: Q_REF_XMOD};
      RES_MUL_DX:    operands = '{p_sel: P_X, q_sel: Q_MC};
      TGT_APPLY:     operands = '{p_sel: P_APPLY, q_sel: Q_DELAY};
      TGT_LOAD_RATE: operands = '{p_sel: P_ZERO, q_sel: Q_RATE};
      TGT_DELTA:     operands = '{p_sel: P_APPLY, q_sel: Q_REF_X};
      TGT_MUL:       operands = '{p_sel: P_X, q_sel: Q_MC};
      TGT_ADD_DELTA: operands = '{p_sel: P_X, q_sel: Q_MC};
      TGT_ADD_TIME:  operands = '{p_sel: P_X, q_sel: Q_REF_T};
      TGT_COPY_A:    operands = '{p_sel: P_Y, q_sel: Q_ZERO};
      TGT_ADD_A:     operands = '{p_sel: P_X, q_sel: Q_MC};
      default:       ;
    endcase
    return operands;
  endfunction

  // Steps and controls
  always_comb begin
    state_d       = state_q;
    count_clear   = 1'b1;
    count_hold    = 1'b0;
    slot_clear    = 1'b0;
    slot_inc      = 1'b0;
    points_clear  = 1'b0;
    points_inc    = 1'b0;
    refit_d       = refit_q;
    check_dx      = 1'b0;
    check_age     = 1'b0;
    check_dy      = 1'b0;
    check_far     = 1'b0;
    check_divisor = 1'b0;
    check_rate    = 1'b0;
    suspect_drop  = 1'b0;
    worst_drop    = 1'b0;
    pair_keep     = 1'b0;
    suspect_hold  = 1'b0;
    step_neg      = 1'b0;
    step_signed   = 1'b0;
    step_last     = 1'b0;
    ctrl          = '0;

    // Take over the newest offset, unless a refit starts
    ctrl.ref_load = (state_q == START) && !refit_q;

    if (cancel) begin
      // Restart on a written point. The adder forms its table offset in the same cycle.
      if (point_write) begin
        refit_d = 1'b0;
        ctrl.x_load = 1'b1;
        ctrl.add_sub = 1'b1;
        state_d = START;
      end else begin
        state_d = IDLE;
      end
    end else begin
      case (state_q)
        IDLE: ;

        // Compare the new offset with the previous newest one
        START: begin
          ctrl.add_sub  = 1'b1;
          check_far     = !refit_q;
          ctrl.x_clear  = 1'b1;
          ctrl.y_clear  = 1'b1;
          ctrl.s1_clear = 1'b1;
          ctrl.sy_clear = 1'b1;
          points_clear  = 1'b1;
          slot_clear    = 1'b1;
          state_d       = SUM_DX;
        end

        // Check one point and add it to the sums. After an offset jump the
        // first step waits a cycle, so that slot 0 is read after the flush.
        SUM_DX: begin
          ctrl.add_sub       = 1'b1;
          ctrl.mp_load_delta = 1'b1;
          if (offset_flush) begin
            state_d = SUM_DX;
          end else if (!included) begin
            slot_inc = 1'b1;
            state_d  = (slot_q == SLOT_W'(TABLE_DEPTH - 1)) ? SUM_DONE : SUM_DX;
          end else begin
            check_dx = 1'b1;
            state_d  = SUM_AGE;
          end
        end

        SUM_AGE: begin
          check_age = 1'b1;
          state_d   = SUM_DY;
        end

        SUM_DY: begin
          ctrl.add_sub        = 1'b1;
          ctrl.mc_load_offset = 1'b1;
          check_dy            = 1'b1;
          state_d             = SUM_ADD_Y;
        end

        SUM_ADD_Y: begin
          ctrl.sy_load = !entry_drop;
          points_inc   = !entry_drop;
          state_d      = SUM_ADD_X;
        end

        SUM_ADD_X: begin
          ctrl.s1_load = 1'b1;
          state_d      = SUM_MUL_XY;
        end

        SUM_MUL_XY: begin
          ctrl.step_y = 1'b1;
          step_signed = 1'b1;
          step_last   = count_q == COUNT_W'(DX_W - 1);
          if (step_last) state_d = SUM_RELOAD;
        end

        SUM_RELOAD: begin
          ctrl.add_sub       = 1'b1;
          ctrl.mc_load_delta = 1'b1;
          ctrl.mp_load_delta = 1'b1;
          state_d            = SUM_MUL_XX;
        end

        SUM_MUL_XX: begin
          ctrl.step_x = 1'b1;
          step_signed = 1'b1;
          step_last   = count_q == COUNT_W'(DX_W - 1);
          if (step_last) begin
            slot_inc = 1'b1;
            state_d  = (slot_q == SLOT_W'(TABLE_DEPTH - 1)) ? SUM_DONE : SUM_DX;
          end
        end

        // A suspect that cannot be judged against four points is let go, and
        // points without spread in x (a single point among them) keep the rate
        SUM_DONE: begin
          suspect_drop = !refit_q && suspect && (points_q < POINTS_W'(4));
          if (points_q == '0) state_d = DROP;
          else if (no_spread) state_d = RATE_KEEP;
          else state_d = SXX_COPY;
        end

        // Form n*Sxx - S1^2 in x
        SXX_COPY: begin
          ctrl.mc_load_full  = 1'b1;
          ctrl.mp_load_const = 1'b1;
          ctrl.mp_const      = MP_W'(points_q - 1'b1);
          state_d            = SXX_MUL;
        end

        SXX_MUL: begin
          ctrl.step_x = 1'b1;
          step_last   = count_q == COUNT_W'(COUNT_STEPS - 1);
          if (step_last) state_d = S1_LOAD;
        end

        S1_LOAD: begin
          ctrl.mc_load_full = 1'b1;
          ctrl.mp_load_full = 1'b1;
          state_d           = S1_MUL;
        end

        S1_MUL: begin
          ctrl.step_x = 1'b1;
          step_signed = 1'b1;
          step_neg    = 1'b1;
          step_last   = count_q == COUNT_W'(S1_W - 1);
          if (step_last) state_d = SXY_COPY;
        end

        // Form n*Sxy - S1*Sy in y
        SXY_COPY: begin
          ctrl.mc_load_full  = 1'b1;
          ctrl.mp_load_const = 1'b1;
          ctrl.mp_const      = MP_W'(points_q - 1'b1);
          state_d            = SXY_MUL;
        end

        SXY_MUL: begin
          ctrl.step_y = 1'b1;
          step_last   = count_q == COUNT_W'(COUNT_STEPS - 1);
          if (step_last) state_d = SY_LOAD;
        end

        SY_LOAD: begin
          ctrl.mc_load_full = 1'b1;
          state_d           = SY_LOAD_S1;
        end

        SY_LOAD_S1: begin
          ctrl.mp_load_full = 1'b1;
          state_d           = SY_MUL;
        end

        SY_MUL: begin
          ctrl.step_y = 1'b1;
          step_signed = 1'b1;
          step_neg    = 1'b1;
          step_last   = count_q == COUNT_W'(S1_W - 1);
          if (step_last) state_d = DIV_COPY;
        end

        // Divide |N| * 2^31 by D * 2^3 for the rate and one rounding bit
        DIV_COPY: begin
          ctrl.mc_load_full = 1'b1;
          ctrl.sign_n_load  = 1'b1;
          ctrl.y_clear      = 1'b1;
          state_d           = DIV_ABS;
        end

        DIV_ABS: begin
          ctrl.add_sub = sign_n;
          ctrl.y_load  = 1'b1;
          state_d      = DIV_LOAD;
        end

        DIV_LOAD: begin
          ctrl.mc_load_full  = 1'b1;
          ctrl.mp_load_const = 1'b1;
          state_d            = DIV_PRESHIFT;
        end

        // Double the divisor in x and mc together
        DIV_PRESHIFT: begin
          ctrl.x_load       = 1'b1;
          ctrl.mc_load_full = 1'b1;
          count_clear       = count_q == COUNT_W'(DIVISOR_SHIFT - 1);
          if (count_clear) state_d = DIV_CHECK;
        end

        DIV_CHECK: begin
          ctrl.add_sub    = 1'b1;
          ctrl.p_top_zero = 1'b1;
          ctrl.q_top_zero = 1'b1;
          check_divisor   = 1'b1;
          state_d         = DIV_SHIFT;
        end

        DIV_SHIFT: begin
          count_clear   = 1'b0;
          count_hold    = 1'b1;
          ctrl.top_load = 1'b1;
          ctrl.y_shift  = 1'b1;
          state_d       = DIV_SUB;
        end

        DIV_SUB: begin
          ctrl.add_sub     = 1'b1;
          ctrl.p_top_div   = 1'b1;
          ctrl.q_top_zero  = 1'b1;
          ctrl.y_commit    = 1'b1;
          ctrl.mp_quotient = 1'b1;
          count_clear      = count_q == COUNT_W'(QUOTIENT_W - 1);
          state_d          = count_clear ? DIV_ROUND : DIV_SHIFT;
        end

        DIV_ROUND: begin
          ctrl.add_round  = 1'b1;
          ctrl.rate_round = 1'b1;
          check_rate      = 1'b1;
          state_d         = DIV_SIGN;
        end

        DIV_SIGN: begin
          ctrl.add_sub   = sign_n;
          ctrl.rate_sign = 1'b1;
          state_d        = INT_LOAD;
        end

        RATE_KEEP: begin
          ctrl.rate_keep = 1'b1;
          state_d        = INT_LOAD;
        end

        // Intercept a = (Sy * 2^27 - b * S1) / n, kept as |a| in 2^-16 tick
        INT_LOAD: begin
          ctrl.mc_load_full  = 1'b1;
          ctrl.mp_load_const = 1'b1;
          ctrl.mp_const      = SY_SCALE;
          ctrl.y_clear       = 1'b1;
          state_d            = INT_MUL_SY;
        end

        INT_MUL_SY: begin
          ctrl.step_y = 1'b1;
          step_last   = count_q == COUNT_W'(RESIDUAL_LSB);
          if (step_last) state_d = INT_LOAD_RATE;
        end

        INT_LOAD_RATE: begin
          ctrl.mp_load_full = 1'b1;
          state_d           = INT_LOAD_S1;
        end

        INT_LOAD_S1: begin
          ctrl.mc_load_full = 1'b1;
          state_d           = INT_MUL;
        end

        INT_MUL: begin
          ctrl.step_y = 1'b1;
          step_signed = 1'b1;
          step_neg    = 1'b1;
          step_last   = count_q == COUNT_W'(RATE_W - 1);
          if (step_last) state_d = INT_COPY;
        end

        INT_COPY: begin
          ctrl.mc_load_full = 1'b1;
          ctrl.sign_a_load  = 1'b1;
          ctrl.y_clear      = 1'b1;
          state_d           = INT_ABS;
        end

        INT_ABS: begin
          ctrl.add_sub       = sign_a;
          ctrl.y_load_masked = 1'b1;
          ctrl.divide_clear  = 1'b1;
          state_d            = INT_DIV;
        end

        INT_DIV: begin
          ctrl.y_divide = 1'b1;
          count_clear   = count_q == COUNT_W'(DIVIDE_STEPS - 1);
          if (count_clear) begin
            if (!refit_q && (points_q >= POINTS_W'(4))) begin
              slot_clear       = 1'b1;
              ctrl.worst_clear = 1'b1;
              state_d          = RES_COPY;
            end else begin
              state_d = TGT_APPLY;
            end
          end
        end

        // Residual r = dy * 2^27 - a * 2^17 - b * dx in 2^-33 tick
        RES_COPY: begin
          ctrl.mc_load_full = 1'b1;
          ctrl.x_clear      = 1'b1;
          if (!included) begin
            slot_inc = 1'b1;
            state_d  = (slot_q == SLOT_W'(TABLE_DEPTH - 1)) ? RES_DECIDE : RES_COPY;
          end else begin
            state_d = RES_OFFSET;
          end
        end

        RES_OFFSET: begin
          ctrl.add_sub = !sign_a;
          ctrl.x_load  = 1'b1;
          state_d      = RES_DY;
        end

        RES_DY: begin
          ctrl.add_sub        = 1'b1;
          ctrl.mc_load_offset = 1'b1;
          ctrl.mp_load_const  = 1'b1;
          ctrl.mp_const       = OFFSET_SCALE;
          state_d             = RES_MUL_DY;
        end

        RES_MUL_DY: begin
          ctrl.step_x = 1'b1;
          step_last   = count_q == COUNT_W'(OFFSET_STEPS - 1);
          if (step_last) state_d = RES_COPY_X;
        end

        RES_COPY_X: begin
          ctrl.mc_load_full  = 1'b1;
          ctrl.x_clear       = 1'b1;
          ctrl.mp_load_const = 1'b1;
          ctrl.mp_const      = RESIDUAL_SCALE;
          state_d            = RES_SCALE;
        end

        RES_SCALE: begin
          ctrl.step_x = 1'b1;
          step_last   = count_q == COUNT_W'(SCALE_STEPS - 1);
          if (step_last) state_d = RES_LOAD_RATE;
        end

        RES_LOAD_RATE: begin
          ctrl.mp_load_full = 1'b1;
          state_d           = RES_DX;
        end

        RES_DX: begin
          ctrl.add_sub       = 1'b1;
          ctrl.mc_load_delta = 1'b1;
          state_d            = RES_MUL_DX;
        end

        RES_MUL_DX: begin
          ctrl.step_x = 1'b1;
          step_signed = 1'b1;
          step_neg    = 1'b1;
          step_last   = count_q == COUNT_W'(RATE_W - 1);
          if (step_last) state_d = RES_EVAL;
        end

        RES_EVAL: begin
          ctrl.worst_update = residual_worse;
          slot_inc          = 1'b1;
          state_d           = (slot_q == SLOT_W'(TABLE_DEPTH - 1)) ? RES_DECIDE : RES_COPY;
        end

        // Reject the worst point once, holding the newest aside as a suspect
        RES_DECIDE: begin
          state_d = TGT_APPLY;
          if (suspect && outlier && outlier_newest) begin
            pair_keep = 1'b1;
            refit_d   = 1'b1;
            state_d   = START;
          end else begin
            suspect_drop = suspect;
            if (outlier) begin
              suspect_hold = outlier_newest;
              worst_drop   = !outlier_newest;
              refit_d      = 1'b1;
              state_d      = START;
            end
          end
        end

        // Target = A + o_new + a + b * (A - x_new) in 2^-16 tick
        TGT_APPLY: begin
          ctrl.apply_load = 1'b1;
          state_d         = TGT_LOAD_RATE;
        end

        TGT_LOAD_RATE: begin
          ctrl.mp_load_full = 1'b1;
          state_d           = TGT_DELTA;
        end

        TGT_DELTA: begin
          ctrl.add_sub      = 1'b1;
          ctrl.mc_load_full = 1'b1;
          ctrl.x_clear      = 1'b1;
          state_d           = TGT_MUL;
        end

        TGT_MUL: begin
          ctrl.step_right = 1'b1;
          step_signed = 1'b1;
          step_last = count_q == COUNT_W'(RATE_STEPS - 1);
          if (step_last) state_d = TGT_ADD_DELTA;
        end

        TGT_ADD_DELTA: begin
          ctrl.x_load = 1'b1;
          state_d     = TGT_ADD_TIME;
        end

        TGT_ADD_TIME: begin
          ctrl.x_load = 1'b1;
          state_d     = TGT_COPY_A;
        end

        TGT_COPY_A: begin
          ctrl.mc_load_full = 1'b1;
          state_d           = TGT_ADD_A;
        end

        TGT_ADD_A: begin
          ctrl.add_sub = sign_a;
          ctrl.x_load  = 1'b1;
          state_d      = DELIVER;
        end

        DELIVER: begin
          ctrl.last_rate_load = points_q >= POINTS_W'(2);
          state_d             = IDLE;
        end

        DROP: state_d = IDLE;

        default: state_d = IDLE;
      endcase

      // Route a multiply step through the shared adder
      if (ctrl.step_x || ctrl.step_y || ctrl.step_right) begin
        ctrl.add_sub = step_neg ^ (step_signed && step_last);
        count_clear  = step_last;
      end

      // Leave the entry that failed its check in the step before
      if (entry_drop) begin
        slot_inc = 1'b1;
        state_d  = (slot_q == SLOT_W'(TABLE_DEPTH - 1)) ? SUM_DONE : SUM_DX;
      end
      if (fit_drop) state_d = DROP;
    end

    // Take the operands registered a step ahead, because the select decode
    // in front of the adder would not meet the clock. A written point
    // brings its own.
    ctrl.p_sel = point_write ? P_POINT_T : operands_q.p_sel;
    ctrl.q_sel = point_write ? Q_POINT_X : operands_q.q_sel;
  end

  // Register the range checks and act on them one step later, so that the
  // adder only ever reaches flops. The step that a failed check lands in
  // runs no check of its own.
  assign check_failed_d = !check_failed_q &&
      ((check_dx && dx_wide) || (check_age && sum_negative) || (check_dy && dy_wide) ||
       (check_far && offset_far) || (check_divisor && !sum_negative) ||
       (check_rate && !rate_fits));

  // Act on a failed check in the step after it
  assign offset_flush = check_failed_q && (state_q == SUM_DX);
  assign entry_drop = check_failed_q &&
      ((state_q == SUM_AGE) || (state_q == SUM_DY) || (state_q == SUM_ADD_Y));
  assign fit_drop = check_failed_q && ((state_q == DIV_SHIFT) || (state_q == DIV_SIGN));

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= IDLE;
      operands_q     <= '{p_sel: P_ZERO, q_sel: Q_ZERO};
      refit_q        <= 1'b0;
      check_failed_q <= 1'b0;
    end else begin
      state_q        <= state_d;
      operands_q     <= operands_of(state_d);
      refit_q        <= refit_d;
      check_failed_q <= check_failed_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else if (count_clear) count_q <= '0;
    else if (!count_hold) count_q <= count_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_q <= '0;
    else if (slot_clear) slot_q <= '0;
    else if (slot_inc) slot_q <= slot_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) points_q <= '0;
    else if (points_clear) points_q <= '0;
    else if (points_inc) points_q <= points_q + 1'b1;
  end

  assign slot    = slot_q;
  assign points  = points_q;
  assign deliver = state_q == DELIVER;
  assign drop    = state_q == DROP;

endmodule
