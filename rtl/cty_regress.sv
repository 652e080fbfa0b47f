// Clarity-TSU least-squares regression

module cty_regress
  import cty_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input regress_cfg_t               regs_regress_cfg,
    input local_t                     timebase_regress_local,
    input point_t                     flood_regress_point,
    input logic         [EPOCH_W-1:0] flood_regress_epoch,

    output fit_t                      regress_timebase_fit,
    output fit_event_t                regress_all_fit,
    output logic       [POINTS_W-1:0] regress_regs_points
);

  // Datapath widths
  localparam int unsigned ACC_W = 72;
  localparam int unsigned XMOD_W = 35;
  localparam int unsigned OMOD_W = 33;
  localparam int unsigned DX_W = 34;
  localparam int unsigned S1_W = 37;
  localparam int unsigned SY_W = 35;
  localparam int unsigned MP_W = 37;
  localparam int unsigned SLOT_W = $clog2(TABLE_DEPTH);
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned WORST_W = 32;

  // Fixed-point positions
  localparam int unsigned FRAC_W = 24;
  localparam int unsigned TIME_SHIFT = FRAC_W - AIR_FRAC_W;
  localparam int unsigned STAMP_SHIFT = FRAC_W - PHASE_W;
  localparam int unsigned OFFSET_LSB = AIR_FRAC_W - PHASE_W;
  localparam int unsigned RESIDUAL_LSB = NT_FRAC_W - PHASE_W;
  localparam int unsigned INTERCEPT_SHIFT = NT_FRAC_W - FRAC_W;
  localparam int unsigned QUOTIENT_W = RATE_W + 1;
  localparam int unsigned DIVIDEND_SHIFT = 4;
  localparam int unsigned RATE_STEPS = NT_FRAC_W;

  // Loop lengths
  localparam int unsigned COUNT_STEPS = POINTS_W;
  localparam int unsigned DIVIDE_STEPS = ACC_W - INTERCEPT_SHIFT;
  localparam int unsigned OFFSET_STEPS = RESIDUAL_LSB - INTERCEPT_SHIFT + 1;
  localparam int unsigned SCALE_STEPS = INTERCEPT_SHIFT + 1;

  localparam logic [MP_W-1:0] SY_SCALE = MP_W'(1) << RESIDUAL_LSB;
  localparam logic [MP_W-1:0] OFFSET_SCALE = MP_W'(1) << (RESIDUAL_LSB - INTERCEPT_SHIFT);
  localparam logic [MP_W-1:0] RESIDUAL_SCALE = MP_W'(1) << INTERCEPT_SHIFT;

  typedef struct packed {
    logic [XMOD_W-1:0] x;
    logic [OMOD_W-1:0] o;
  } entry_t;

  typedef enum logic [5:0] {
    IDLE,
    START,
    SUM_DX,
    SUM_AGE,
    SUM_DY,
    SUM_ADD_Y,
    SUM_ADD_X,
    SUM_MUL_XY,
    SUM_RELOAD,
    SUM_MUL_XX,
    SUM_DONE,
    SXX_COPY,
    SXX_MUL,
    S1_LOAD,
    S1_MUL,
    SXY_COPY,
    SXY_MUL,
    SY_LOAD,
    SY_LOAD_S1,
    SY_MUL,
    DIV_COPY,
    DIV_ABS,
    DIV_LOAD,
    DIV_PRESHIFT,
    DIV_CHECK,
    DIV_SHIFT,
    DIV_SUB,
    DIV_ROUND,
    DIV_SIGN,
    RATE_KEEP,
    INT_LOAD,
    INT_MUL_SY,
    INT_LOAD_RATE,
    INT_LOAD_S1,
    INT_MUL,
    INT_COPY,
    INT_ABS,
    INT_DIV,
    RES_COPY,
    RES_OFFSET,
    RES_DY,
    RES_MUL_DY,
    RES_COPY_X,
    RES_SCALE,
    RES_LOAD_RATE,
    RES_DX,
    RES_MUL_DX,
    RES_EVAL,
    RES_DECIDE,
    TGT_APPLY,
    TGT_LOAD_RATE,
    TGT_DELTA,
    TGT_MUL,
    TGT_ADD_DELTA,
    TGT_ADD_TIME,
    TGT_COPY_A,
    TGT_ADD_A,
    DELIVER,
    DROP
  } state_e;

  typedef enum logic [3:0] {
    P_ZERO,
    P_X,
    P_Y,
    P_ENTRY_O,
    P_ENTRY_X,
    P_MP,
    P_SY,
    P_APPLY,
    P_POINT_T
  } p_sel_e;

  typedef enum logic [3:0] {
    Q_ZERO,
    Q_MC,
    Q_REF_O,
    Q_REF_XMOD,
    Q_AGE,
    Q_S1,
    Q_RATE,
    Q_POINT_X,
    Q_DELAY,
    Q_REF_X,
    Q_REF_T
  } q_sel_e;

  state_e                          state_q;
  state_e                          state_d;
  logic   [           COUNT_W-1:0] count_q;
  logic                            count_clear;
  logic                            count_hold;
  logic   [            SLOT_W-1:0] slot_q;
  logic                            slot_clear;
  logic                            slot_inc;
  logic   [          POINTS_W-1:0] points_q;
  logic                            points_clear;
  logic                            points_inc;
  logic                            refit_q;
  logic                            refit_d;

  // Table bookkeeping
  logic   [       TABLE_DEPTH-1:0] valid_q;
  logic   [       TABLE_DEPTH-1:0] valid_d;
  logic   [            SLOT_W-1:0] write_slot_q;
  logic                            suspect_q;
  logic                            suspect_d;
  logic   [            SLOT_W-1:0] suspect_slot_q;
  logic                            suspect_slot_en;
  entry_t                          entry;
  entry_t                          entry_new;
  logic                            included;

  // Newest point
  logic   [           STAMP_W-1:0] ref_x_q;
  logic   [        AIR_TIME_W-1:0] ref_t_q;
  logic   [            OMOD_W-1:0] ref_o_q;
  local_t                          apply_q;
  logic   [           EPOCH_W-1:0] ref_epoch_q;
  logic   [        POINT_ID_W-1:0] ref_id_q;
  logic   [            SLOT_W-1:0] ref_slot_q;

  // Epoch tracking
  logic   [           EPOCH_W-1:0] epoch_q;
  logic                            epoch_change;
  logic                            point_write;
  logic                            cancel;

  // Shared adder
  p_sel_e                          p_sel;
  q_sel_e                          q_sel;
  logic                            add_sub;
  logic                            add_round;
  logic                            p_top_div;
  logic                            p_top_zero;
  logic                            q_top_zero;
  logic   [             ACC_W-1:0] p_operand;
  logic   [             ACC_W-1:0] q_operand;
  logic   [               ACC_W:0] sum;
  logic                            sum_negative;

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

  // Step control
  logic                            step_x;
  logic                            step_y;
  logic                            step_right;
  logic                            step_neg;
  logic                            step_signed;
  logic                            step_last;
  logic                            x_clear;
  logic                            x_load;
  logic                            y_clear;
  logic                            y_load;
  logic                            y_load_masked;
  logic                            y_shift;
  logic                            y_divide;
  logic                            y_commit;
  logic                            s1_clear;
  logic                            s1_load;
  logic                            sy_clear;
  logic                            sy_load;
  logic                            rate_round;
  logic                            rate_sign;
  logic                            rate_keep;
  logic                            last_rate_load;
  logic                            apply_load;
  logic                            top_load;
  logic                            sign_n_load;
  logic                            sign_a_load;

  // Multiplier operands
  logic   [             ACC_W-1:0] mc;
  logic   [              MP_W-1:0] mp;
  logic                            mc_load_full;
  logic                            mc_load_offset;
  logic                            mc_load_delta;
  logic                            mp_load_full;
  logic                            mp_load_delta;
  logic                            mp_load_const;
  logic   [              MP_W-1:0] mp_const;
  logic                            mp_quotient;
  logic                            step_any;

  // Divider by n
  logic                            divide_clear;
  logic                            divide_bit;

  // Residuals
  logic   [ACC_W-RESIDUAL_LSB-1:0] residual;
  logic   [ACC_W-RESIDUAL_LSB-1:0] residual_mag;
  logic   [           WORST_W-1:0] residual_sat;
  logic   [           WORST_W-1:0] worst_q;
  logic   [            SLOT_W-1:0] worst_slot_q;
  logic                            worst_found_q;
  logic                            worst_clear;
  logic                            worst_update;
  logic                            outlier;
  logic                            outlier_newest;

  // Rate range
  logic   [        QUOTIENT_W-1:0] rate_mag;
  logic                            rate_fits;

  // Epoch check at the table write
  assign epoch_change = flood_regress_epoch != epoch_q;
  assign point_write = flood_regress_point.valid && (flood_regress_point.epoch == flood_regress_epoch);
  assign cancel = point_write || epoch_change;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) epoch_q <= '0;
    else if (epoch_change) epoch_q <= flood_regress_epoch;
  end

  // Point table
  assign entry_new.x = flood_regress_point.x.tick[XMOD_W-1:0];
  assign entry_new.o = sum[OMOD_W-1:0];

  cty_rf #(
      .WIDTH($bits(entry_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_table (
      .clk       (clk),
      .write_en  (point_write),
      .write_addr(write_slot_q),
      .write_data(entry_new),
      .read_addr (slot_q),
      .read_data (entry)
  );

  assign included = valid_q[slot_q] && !(suspect_q && (suspect_slot_q == slot_q));

  // Newest point registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_x_q      <= '0;
      ref_t_q      <= '0;
      ref_o_q      <= '0;
      ref_epoch_q  <= '0;
      ref_id_q     <= '0;
      ref_slot_q   <= '0;
      write_slot_q <= '0;
    end else if (point_write) begin
      ref_x_q      <= flood_regress_point.x;
      ref_t_q      <= flood_regress_point.t;
      ref_o_q      <= sum[OMOD_W-1:0];
      ref_epoch_q  <= flood_regress_point.epoch;
      ref_id_q     <= flood_regress_point.id;
      ref_slot_q   <= write_slot_q;
      write_slot_q <= write_slot_q + 1'b1;
    end
  end

  // Arrival time, then the apply instant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) apply_q <= '0;
    else if (point_write) apply_q <= timebase_regress_local;
    else if (apply_load) apply_q <= sum[ACC_W-1:FRAC_W];
  end

  // Select adder operands
  always_comb begin
    case (p_sel)
      P_X:       p_operand = x_q;
      P_Y:       p_operand = y_q;
      P_ENTRY_O: p_operand = ACC_W'(entry.o);
      P_ENTRY_X: p_operand = ACC_W'(entry.x);
      P_MP:      p_operand = {{(ACC_W - MP_W) {mp[MP_W-1]}}, mp};
      P_SY:      p_operand = {{(ACC_W - SY_W) {sy_q[SY_W-1]}}, sy_q};
      P_APPLY:   p_operand = {apply_q, FRAC_W'(0)};
      P_POINT_T: p_operand = ACC_W'(flood_regress_point.t[OFFSET_LSB+:OMOD_W]);
      default:   p_operand = '0;
    endcase
  end

  always_comb begin
    case (q_sel)
      Q_MC:       q_operand = mc;
      Q_REF_O:    q_operand = ACC_W'(ref_o_q);
      Q_REF_XMOD: q_operand = ACC_W'(ref_x_q[PHASE_W+:XMOD_W]);
      Q_AGE:      q_operand = ACC_W'({regs_regress_cfg.age_limit, AGE_UNIT_SHIFT'(0)});
      Q_S1:       q_operand = {{(ACC_W - S1_W) {s1_q[S1_W-1]}}, s1_q};
      Q_RATE:     q_operand = {{(ACC_W - RATE_W) {rate_q[RATE_W-1]}}, rate_q};
      Q_POINT_X:  q_operand = ACC_W'(flood_regress_point.x[OMOD_W-1:0]);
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
    p_top = p_top_div ? top_q : (p_top_zero ? 1'b0 : p_operand[ACC_W-1]);
    q_top = q_top_zero ? 1'b0 : q_operand[ACC_W-1];
    sum = {p_top, p_operand} + ({q_top, q_operand} ^ {(ACC_W + 1) {add_sub}}) +
        (ACC_W + 1)'(add_sub | add_round);
  end

  assign sum_negative = sum[ACC_W];

  // Rate magnitude after rounding
  assign rate_mag = sum[QUOTIENT_W:1];
  assign rate_fits = (rate_mag[QUOTIENT_W-1:QUOTIENT_W-2] == 2'b00) ||
      (sign_n_q && (rate_mag == (QUOTIENT_W'(1) << (RATE_W - 1))));

  // Residual in 1/64 tick, folded to a magnitude and saturated
  assign residual = x_q[ACC_W-1:RESIDUAL_LSB];
  assign residual_mag = residual ^ {(ACC_W - RESIDUAL_LSB) {residual[ACC_W-RESIDUAL_LSB-1]}};
  assign residual_sat = (|residual_mag[ACC_W-RESIDUAL_LSB-1:WORST_W]) ? '1 :
      residual_mag[WORST_W-1:0];
  assign outlier = worst_found_q && (worst_q >= WORST_W'(regs_regress_cfg.outlier_limit));
  assign outlier_newest = worst_slot_q == ref_slot_q;

  // Sequencer
  always_comb begin
    state_d         = state_q;
    count_clear     = 1'b1;
    count_hold      = 1'b0;
    slot_clear      = 1'b0;
    slot_inc        = 1'b0;
    points_clear    = 1'b0;
    points_inc      = 1'b0;
    refit_d         = refit_q;
    valid_d         = valid_q;
    suspect_d       = suspect_q;
    suspect_slot_en = 1'b0;
    p_sel           = P_ZERO;
    q_sel           = Q_ZERO;
    add_sub         = 1'b0;
    add_round       = 1'b0;
    p_top_div       = 1'b0;
    p_top_zero      = 1'b0;
    q_top_zero      = 1'b0;
    step_x          = 1'b0;
    step_y          = 1'b0;
    step_right      = 1'b0;
    step_neg        = 1'b0;
    step_signed     = 1'b0;
    step_last       = 1'b0;
    x_clear         = 1'b0;
    x_load          = 1'b0;
    y_clear         = 1'b0;
    y_load          = 1'b0;
    y_load_masked   = 1'b0;
    y_shift         = 1'b0;
    y_divide        = 1'b0;
    y_commit        = 1'b0;
    s1_clear        = 1'b0;
    s1_load         = 1'b0;
    sy_clear        = 1'b0;
    sy_load         = 1'b0;
    rate_round      = 1'b0;
    rate_sign       = 1'b0;
    rate_keep       = 1'b0;
    last_rate_load  = 1'b0;
    apply_load      = 1'b0;
    top_load        = 1'b0;
    sign_n_load     = 1'b0;
    sign_a_load     = 1'b0;
    mc_load_full    = 1'b0;
    mc_load_offset  = 1'b0;
    mc_load_delta   = 1'b0;
    mp_load_full    = 1'b0;
    mp_load_delta   = 1'b0;
    mp_load_const   = 1'b0;
    mp_const        = '0;
    mp_quotient     = 1'b0;
    divide_clear    = 1'b0;
    worst_clear     = 1'b0;
    worst_update    = 1'b0;

    if (cancel) begin
      // Flush on a new epoch, then write the point and restart
      if (epoch_change) begin
        valid_d   = '0;
        suspect_d = 1'b0;
      end
      if (point_write) begin
        valid_d[write_slot_q] = 1'b1;
        if (write_slot_q == suspect_slot_q) suspect_d = 1'b0;
        refit_d = 1'b0;
        p_sel   = P_POINT_T;
        q_sel   = Q_POINT_X;
        add_sub = 1'b1;
        state_d = START;
      end else begin
        state_d = IDLE;
      end
    end else begin
      case (state_q)
        IDLE: ;

        START: begin
          x_clear      = 1'b1;
          y_clear      = 1'b1;
          s1_clear     = 1'b1;
          sy_clear     = 1'b1;
          points_clear = 1'b1;
          slot_clear   = 1'b1;
          state_d      = SUM_DX;
        end

        // Check one point and add it to the sums
        SUM_DX: begin
          p_sel         = P_ENTRY_X;
          q_sel         = Q_REF_XMOD;
          add_sub       = 1'b1;
          mp_load_delta = 1'b1;
          if (!included) begin
            slot_inc = 1'b1;
            state_d  = (slot_q == SLOT_W'(TABLE_DEPTH - 1)) ? SUM_DONE : SUM_DX;
          end else if (sum[XMOD_W-1] != sum[XMOD_W-2]) begin
            valid_d[slot_q] = 1'b0;
            slot_inc        = 1'b1;
            state_d         = (slot_q == SLOT_W'(TABLE_DEPTH - 1)) ? SUM_DONE : SUM_DX;
          end else begin
            state_d = SUM_AGE;
          end
        end

        SUM_AGE: begin
          p_sel = P_MP;
          q_sel = Q_AGE;
          if (sum_negative) begin
            valid_d[slot_q] = 1'b0;
            slot_inc        = 1'b1;
            state_d         = (slot_q == SLOT_W'(TABLE_DEPTH - 1)) ? SUM_DONE : SUM_DX;
          end else begin
            state_d = SUM_DY;
          end
        end

        SUM_DY: begin
          p_sel          = P_ENTRY_O;
          q_sel          = Q_REF_O;
          add_sub        = 1'b1;
          mc_load_offset = 1'b1;
          if (sum[OMOD_W-1] != sum[OMOD_W-2]) begin
            valid_d[slot_q] = 1'b0;
            slot_inc        = 1'b1;
            state_d         = (slot_q == SLOT_W'(TABLE_DEPTH - 1)) ? SUM_DONE : SUM_DX;
          end else begin
            state_d = SUM_ADD_Y;
          end
        end

        SUM_ADD_Y: begin
          p_sel      = P_SY;
          q_sel      = Q_MC;
          sy_load    = 1'b1;
          points_inc = 1'b1;
          state_d    = SUM_ADD_X;
        end

        SUM_ADD_X: begin
          p_sel   = P_MP;
          q_sel   = Q_S1;
          s1_load = 1'b1;
          state_d = SUM_MUL_XY;
        end

        SUM_MUL_XY: begin
          step_y      = 1'b1;
          step_signed = 1'b1;
          step_last   = count_q == COUNT_W'(DX_W - 1);
          if (step_last) state_d = SUM_RELOAD;
        end

        SUM_RELOAD: begin
          p_sel         = P_ENTRY_X;
          q_sel         = Q_REF_XMOD;
          add_sub       = 1'b1;
          mc_load_delta = 1'b1;
          mp_load_delta = 1'b1;
          state_d       = SUM_MUL_XX;
        end

        SUM_MUL_XX: begin
          step_x      = 1'b1;
          step_signed = 1'b1;
          step_last   = count_q == COUNT_W'(DX_W - 1);
          if (step_last) begin
            slot_inc = 1'b1;
            state_d  = (slot_q == SLOT_W'(TABLE_DEPTH - 1)) ? SUM_DONE : SUM_DX;
          end
        end

        // A suspect that cannot be judged against four points is let go
        SUM_DONE: begin
          if (!refit_q && suspect_q && (points_q < POINTS_W'(4))) begin
            valid_d[suspect_slot_q] = 1'b0;
            suspect_d               = 1'b0;
          end
          if (points_q == '0) state_d = DROP;
          else if (points_q == POINTS_W'(1)) state_d = RATE_KEEP;
          else state_d = SXX_COPY;
        end

        // Form n*Sxx - S1^2 in x
        SXX_COPY: begin
          p_sel         = P_X;
          mc_load_full  = 1'b1;
          mp_load_const = 1'b1;
          mp_const      = MP_W'(points_q - 1'b1);
          state_d       = SXX_MUL;
        end

        SXX_MUL: begin
          step_x    = 1'b1;
          step_last = count_q == COUNT_W'(COUNT_STEPS - 1);
          if (step_last) state_d = S1_LOAD;
        end

        S1_LOAD: begin
          q_sel        = Q_S1;
          mc_load_full = 1'b1;
          mp_load_full = 1'b1;
          state_d      = S1_MUL;
        end

        S1_MUL: begin
          step_x      = 1'b1;
          step_signed = 1'b1;
          step_neg    = 1'b1;
          step_last   = count_q == COUNT_W'(S1_W - 1);
          if (step_last) state_d = SXY_COPY;
        end

        // Form n*Sxy - S1*Sy in y
        SXY_COPY: begin
          p_sel         = P_Y;
          mc_load_full  = 1'b1;
          mp_load_const = 1'b1;
          mp_const      = MP_W'(points_q - 1'b1);
          state_d       = SXY_MUL;
        end

        SXY_MUL: begin
          step_y    = 1'b1;
          step_last = count_q == COUNT_W'(COUNT_STEPS - 1);
          if (step_last) state_d = SY_LOAD;
        end

        SY_LOAD: begin
          p_sel        = P_SY;
          mc_load_full = 1'b1;
          state_d      = SY_LOAD_S1;
        end

        SY_LOAD_S1: begin
          q_sel        = Q_S1;
          mp_load_full = 1'b1;
          state_d      = SY_MUL;
        end

        SY_MUL: begin
          step_y      = 1'b1;
          step_signed = 1'b1;
          step_neg    = 1'b1;
          step_last   = count_q == COUNT_W'(S1_W - 1);
          if (step_last) state_d = DIV_COPY;
        end

        // Divide |N| * 2^35 by D for the rate and one rounding bit
        DIV_COPY: begin
          p_sel        = P_Y;
          mc_load_full = 1'b1;
          sign_n_load  = 1'b1;
          y_clear      = 1'b1;
          state_d      = DIV_ABS;
        end

        DIV_ABS: begin
          p_sel   = P_Y;
          q_sel   = Q_MC;
          add_sub = sign_n_q;
          y_load  = 1'b1;
          state_d = DIV_LOAD;
        end

        DIV_LOAD: begin
          p_sel         = P_X;
          mc_load_full  = 1'b1;
          mp_load_const = 1'b1;
          if (|y_q[ACC_W-1:ACC_W-DIVIDEND_SHIFT]) state_d = DROP;
          else state_d = DIV_PRESHIFT;
        end

        DIV_PRESHIFT: begin
          y_shift     = 1'b1;
          count_clear = count_q == COUNT_W'(DIVIDEND_SHIFT - 1);
          if (count_clear) state_d = DIV_CHECK;
        end

        DIV_CHECK: begin
          p_sel      = P_Y;
          q_sel      = Q_MC;
          add_sub    = 1'b1;
          p_top_zero = 1'b1;
          q_top_zero = 1'b1;
          if (!sum_negative) state_d = DROP;
          else state_d = DIV_SHIFT;
        end

        DIV_SHIFT: begin
          count_clear = 1'b0;
          count_hold  = 1'b1;
          top_load    = 1'b1;
          y_shift     = 1'b1;
          state_d     = DIV_SUB;
        end

        DIV_SUB: begin
          p_sel       = P_Y;
          q_sel       = Q_MC;
          add_sub     = 1'b1;
          p_top_div   = 1'b1;
          q_top_zero  = 1'b1;
          y_commit    = 1'b1;
          mp_quotient = 1'b1;
          count_clear = count_q == COUNT_W'(QUOTIENT_W - 1);
          state_d     = count_clear ? DIV_ROUND : DIV_SHIFT;
        end

        DIV_ROUND: begin
          p_sel      = P_MP;
          add_round  = 1'b1;
          rate_round = 1'b1;
          state_d    = rate_fits ? DIV_SIGN : DROP;
        end

        DIV_SIGN: begin
          q_sel     = Q_RATE;
          add_sub   = sign_n_q;
          rate_sign = 1'b1;
          state_d   = INT_LOAD;
        end

        RATE_KEEP: begin
          rate_keep = 1'b1;
          state_d   = INT_LOAD;
        end

        // Intercept a = (Sy * 2^34 - b * S1) / n, kept as |a| in 2^-24 tick
        INT_LOAD: begin
          p_sel         = P_SY;
          mc_load_full  = 1'b1;
          mp_load_const = 1'b1;
          mp_const      = SY_SCALE;
          y_clear       = 1'b1;
          state_d       = INT_MUL_SY;
        end

        INT_MUL_SY: begin
          step_y    = 1'b1;
          step_last = count_q == COUNT_W'(RESIDUAL_LSB);
          if (step_last) state_d = INT_LOAD_RATE;
        end

        INT_LOAD_RATE: begin
          q_sel        = Q_RATE;
          mp_load_full = 1'b1;
          state_d      = INT_LOAD_S1;
        end

        INT_LOAD_S1: begin
          q_sel        = Q_S1;
          mc_load_full = 1'b1;
          state_d      = INT_MUL;
        end

        INT_MUL: begin
          step_y      = 1'b1;
          step_signed = 1'b1;
          step_neg    = 1'b1;
          step_last   = count_q == COUNT_W'(RATE_W - 1);
          if (step_last) state_d = INT_COPY;
        end

        INT_COPY: begin
          p_sel        = P_Y;
          mc_load_full = 1'b1;
          sign_a_load  = 1'b1;
          y_clear      = 1'b1;
          state_d      = INT_ABS;
        end

        INT_ABS: begin
          p_sel         = P_Y;
          q_sel         = Q_MC;
          add_sub       = sign_a_q;
          y_load_masked = 1'b1;
          divide_clear  = 1'b1;
          state_d       = INT_DIV;
        end

        INT_DIV: begin
          y_divide    = 1'b1;
          count_clear = count_q == COUNT_W'(DIVIDE_STEPS - 1);
          if (count_clear) begin
            if (!refit_q && (points_q >= POINTS_W'(4))) begin
              slot_clear  = 1'b1;
              worst_clear = 1'b1;
              state_d     = RES_COPY;
            end else begin
              state_d = TGT_APPLY;
            end
          end
        end

        // Residual r = dy * 2^34 - a * 2^16 - b * dx in 2^-40 tick
        RES_COPY: begin
          p_sel        = P_Y;
          mc_load_full = 1'b1;
          x_clear      = 1'b1;
          if (!included) begin
            slot_inc = 1'b1;
            state_d  = (slot_q == SLOT_W'(TABLE_DEPTH - 1)) ? RES_DECIDE : RES_COPY;
          end else begin
            state_d = RES_OFFSET;
          end
        end

        RES_OFFSET: begin
          p_sel   = P_X;
          q_sel   = Q_MC;
          add_sub = !sign_a_q;
          x_load  = 1'b1;
          state_d = RES_DY;
        end

        RES_DY: begin
          p_sel          = P_ENTRY_O;
          q_sel          = Q_REF_O;
          add_sub        = 1'b1;
          mc_load_offset = 1'b1;
          mp_load_const  = 1'b1;
          mp_const       = OFFSET_SCALE;
          state_d        = RES_MUL_DY;
        end

        RES_MUL_DY: begin
          step_x    = 1'b1;
          step_last = count_q == COUNT_W'(OFFSET_STEPS - 1);
          if (step_last) state_d = RES_COPY_X;
        end

        RES_COPY_X: begin
          p_sel         = P_X;
          mc_load_full  = 1'b1;
          x_clear       = 1'b1;
          mp_load_const = 1'b1;
          mp_const      = RESIDUAL_SCALE;
          state_d       = RES_SCALE;
        end

        RES_SCALE: begin
          step_x    = 1'b1;
          step_last = count_q == COUNT_W'(SCALE_STEPS - 1);
          if (step_last) state_d = RES_LOAD_RATE;
        end

        RES_LOAD_RATE: begin
          q_sel        = Q_RATE;
          mp_load_full = 1'b1;
          state_d      = RES_DX;
        end

        RES_DX: begin
          p_sel         = P_ENTRY_X;
          q_sel         = Q_REF_XMOD;
          add_sub       = 1'b1;
          mc_load_delta = 1'b1;
          state_d       = RES_MUL_DX;
        end

        RES_MUL_DX: begin
          step_x      = 1'b1;
          step_signed = 1'b1;
          step_neg    = 1'b1;
          step_last   = count_q == COUNT_W'(RATE_W - 1);
          if (step_last) state_d = RES_EVAL;
        end

        RES_EVAL: begin
          worst_update = !worst_found_q || (residual_sat > worst_q);
          slot_inc     = 1'b1;
          state_d      = (slot_q == SLOT_W'(TABLE_DEPTH - 1)) ? RES_DECIDE : RES_COPY;
        end

        // Reject the worst point once, holding the newest aside as a suspect
        RES_DECIDE: begin
          state_d = TGT_APPLY;
          if (suspect_q && outlier && outlier_newest) begin
            valid_d = '0;
            valid_d[suspect_slot_q] = 1'b1;
            valid_d[ref_slot_q] = 1'b1;
            suspect_d = 1'b0;
            refit_d = 1'b1;
            state_d = START;
          end else begin
            if (suspect_q) begin
              valid_d[suspect_slot_q] = 1'b0;
              suspect_d               = 1'b0;
            end
            if (outlier) begin
              if (outlier_newest) begin
                suspect_d       = 1'b1;
                suspect_slot_en = 1'b1;
              end else begin
                valid_d[worst_slot_q] = 1'b0;
              end
              refit_d = 1'b1;
              state_d = START;
            end
          end
        end

        // Target = A + o_new + a + b * (A - x_new) in 2^-24 tick
        TGT_APPLY: begin
          p_sel      = P_APPLY;
          q_sel      = Q_DELAY;
          apply_load = 1'b1;
          state_d    = TGT_LOAD_RATE;
        end

        TGT_LOAD_RATE: begin
          q_sel        = Q_RATE;
          mp_load_full = 1'b1;
          state_d      = TGT_DELTA;
        end

        TGT_DELTA: begin
          p_sel        = P_APPLY;
          q_sel        = Q_REF_X;
          add_sub      = 1'b1;
          mc_load_full = 1'b1;
          x_clear      = 1'b1;
          state_d      = TGT_MUL;
        end

        TGT_MUL: begin
          step_right  = 1'b1;
          step_signed = 1'b1;
          step_last   = count_q == COUNT_W'(RATE_STEPS - 1);
          if (step_last) state_d = TGT_ADD_DELTA;
        end

        TGT_ADD_DELTA: begin
          p_sel   = P_X;
          q_sel   = Q_MC;
          x_load  = 1'b1;
          state_d = TGT_ADD_TIME;
        end

        TGT_ADD_TIME: begin
          p_sel   = P_X;
          q_sel   = Q_REF_T;
          x_load  = 1'b1;
          state_d = TGT_COPY_A;
        end

        TGT_COPY_A: begin
          p_sel        = P_Y;
          mc_load_full = 1'b1;
          state_d      = TGT_ADD_A;
        end

        TGT_ADD_A: begin
          p_sel   = P_X;
          q_sel   = Q_MC;
          add_sub = sign_a_q;
          x_load  = 1'b1;
          state_d = DELIVER;
        end

        DELIVER: begin
          last_rate_load = points_q >= POINTS_W'(2);
          state_d        = IDLE;
        end

        DROP: state_d = IDLE;

        default: state_d = IDLE;
      endcase

      // Route a multiply step through the shared adder
      if (step_x || step_y || step_right) begin
        p_sel       = step_y ? P_Y : P_X;
        q_sel       = Q_MC;
        add_sub     = step_neg ^ (step_signed && step_last);
        count_clear = step_last;
      end
    end
  end

  assign step_any = step_x || step_y || step_right;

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
      .mc_load_full  (mc_load_full),
      .mc_load_offset(mc_load_offset),
      .mc_load_delta (mc_load_delta),
      .mc_shift      (step_x || step_y),
      .mp_load_full  (mp_load_full),
      .mp_load_delta (mp_load_delta),
      .mp_load_const (mp_load_const),
      .mp_const      (mp_const),
      .mp_shift      (step_any),
      .mp_quotient   (mp_quotient),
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
      .clear       (divide_clear),
      .step        (y_divide),
      .divisor     (points_q),
      .dividend_bit(y_q[ACC_W-1]),
      .quotient_bit(divide_bit)
  );

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= IDLE;
      refit_q   <= 1'b0;
      valid_q   <= '0;
      suspect_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      refit_q   <= refit_d;
      valid_q   <= valid_d;
      suspect_q <= suspect_d;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) suspect_slot_q <= '0;
    else if (suspect_slot_en) suspect_slot_q <= ref_slot_q;
  end

  // Accumulator x
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) x_q <= '0;
    else if (x_clear) x_q <= '0;
    else if (x_load || (step_x && mp[0])) x_q <= sum[ACC_W-1:0];
    else if (step_right) x_q <= mp[0] ? sum[ACC_W:1] : {x_q[ACC_W-1], x_q[ACC_W-1:1]};
  end

  // Accumulator y, also the divider remainder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) y_q <= '0;
    else if (y_clear) y_q <= '0;
    else if (y_load || (step_y && mp[0]) || (y_commit && !sum_negative)) y_q <= sum[ACC_W-1:0];
    else if (y_load_masked) y_q <= {sum[ACC_W-1:INTERCEPT_SHIFT], INTERCEPT_SHIFT'(0)};
    else if (y_shift) y_q <= {y_q[ACC_W-2:0], 1'b0};
    else if (y_divide) y_q <= {y_q[ACC_W-2:0], divide_bit};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) top_q <= 1'b0;
    else if (top_load) top_q <= y_q[ACC_W-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sign_n_q <= 1'b0;
      sign_a_q <= 1'b0;
    end else begin
      if (sign_n_load) sign_n_q <= y_q[ACC_W-1];
      if (sign_a_load) sign_a_q <= y_q[ACC_W-1];
    end
  end

  // First-order sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_q <= '0;
    else if (s1_clear) s1_q <= '0;
    else if (s1_load) s1_q <= sum[S1_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sy_q <= '0;
    else if (sy_clear) sy_q <= '0;
    else if (sy_load) sy_q <= sum[SY_W-1:0];
  end

  // Rate of this fit and of the last delivered fit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rate_q <= '0;
    else if (rate_round) rate_q <= sum[RATE_W:1];
    else if (rate_sign) rate_q <= sum[RATE_W-1:0];
    else if (rate_keep) rate_q <= last_rate_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_rate_q <= '0;
    else if (last_rate_load) last_rate_q <= rate_q;
  end

  // Worst residual of the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      worst_q       <= '0;
      worst_slot_q  <= '0;
      worst_found_q <= 1'b0;
    end else if (worst_clear) begin
      worst_q       <= '0;
      worst_slot_q  <= '0;
      worst_found_q <= 1'b0;
    end else if (worst_update) begin
      worst_q       <= residual_sat;
      worst_slot_q  <= slot_q;
      worst_found_q <= 1'b1;
    end
  end

  // Fit and outcome
  always_comb begin
    regress_timebase_fit.valid    = state_q == DELIVER;
    regress_timebase_fit.epoch    = ref_epoch_q;
    regress_timebase_fit.id       = ref_id_q;
    regress_timebase_fit.points   = points_q;
    regress_timebase_fit.rate     = rate_q;
    regress_timebase_fit.apply_at = apply_q;
    regress_timebase_fit.target   = x_q[ACC_W-1:TIME_SHIFT];

    regress_all_fit.applied       = 1'b0;
    regress_all_fit.dropped       = state_q == DROP;
    regress_all_fit.epoch         = ref_epoch_q;
    regress_all_fit.id            = ref_id_q;
  end

  assign regress_regs_points = POINTS_W'($countones(valid_q));

endmodule
