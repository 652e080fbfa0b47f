// Clarity-TSU regression definitions

package cty_regress_pkg;

  import cty_pkg::*;

  // Datapath widths
  localparam int unsigned ACC_W = 64;
  localparam int unsigned X_DROP_W = 7;
  localparam int unsigned XMOD_W = 35 - X_DROP_W;
  localparam int unsigned OMOD_W = 33;
  localparam int unsigned DX_W = XMOD_W - 1;
  localparam int unsigned S1_W = DX_W + POINTS_W - 1;
  localparam int unsigned SY_W = OMOD_W + POINTS_W - 2;
  localparam int unsigned MP_W = RATE_W + 1;
  localparam int unsigned SLOT_W = $clog2(TABLE_DEPTH);
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned WORST_W = 32;

  // Fixed-point positions
  localparam int unsigned FRAC_W = AIR_FRAC_W;
  localparam int unsigned STAMP_SHIFT = FRAC_W - PHASE_W;
  localparam int unsigned OFFSET_LSB = AIR_FRAC_W - PHASE_W;
  localparam int unsigned UNIT_FRAC_W = NT_FRAC_W - X_DROP_W;
  localparam int unsigned RESIDUAL_LSB = UNIT_FRAC_W - PHASE_W;
  localparam int unsigned INTERCEPT_SHIFT = UNIT_FRAC_W - FRAC_W;
  localparam int unsigned QUOTIENT_W = RATE_W + 1;
  localparam int unsigned DIVISOR_SHIFT = PHASE_W + X_DROP_W + QUOTIENT_W - NT_FRAC_W - 1;
  localparam int unsigned RATE_STEPS = NT_FRAC_W;

  // Loop lengths
  localparam int unsigned COUNT_STEPS = POINTS_W;
  localparam int unsigned DIVIDE_STEPS = ACC_W - INTERCEPT_SHIFT;
  localparam int unsigned OFFSET_STEPS = FRAC_W - PHASE_W + 1;
  localparam int unsigned SCALE_STEPS = INTERCEPT_SHIFT + 1;

  // Multiplier constants
  localparam logic [MP_W-1:0] SY_SCALE = MP_W'(1) << RESIDUAL_LSB;
  localparam logic [MP_W-1:0] OFFSET_SCALE = MP_W'(1) << (FRAC_W - PHASE_W);
  localparam logic [MP_W-1:0] RESIDUAL_SCALE = MP_W'(1) << INTERCEPT_SHIFT;

  // Table entry
  typedef struct packed {
    logic [XMOD_W-1:0] x;
    logic [OMOD_W-1:0] o;
  } entry_t;

  // Worst residual of a pass
  typedef struct packed {
    logic               found;
    logic [SLOT_W-1:0]  slot;
    logic [WORST_W-1:0] value;
  } worst_t;

  // Sequencer states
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

  // Adder operand selects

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

  // Datapath controls from the sequencer
  typedef struct packed {
    p_sel_e          p_sel;
    q_sel_e          q_sel;
    logic            add_sub;
    logic            add_round;
    logic            p_top_div;
    logic            p_top_zero;
    logic            q_top_zero;
    logic            step_x;
    logic            step_y;
    logic            step_right;
    logic            x_clear;
    logic            x_load;
    logic            y_clear;
    logic            y_load;
    logic            y_load_masked;
    logic            y_shift;
    logic            y_divide;
    logic            y_commit;
    logic            s1_clear;
    logic            s1_load;
    logic            sy_clear;
    logic            sy_load;
    logic            rate_round;
    logic            rate_sign;
    logic            rate_keep;
    logic            last_rate_load;
    logic            apply_load;
    logic            top_load;
    logic            sign_n_load;
    logic            sign_a_load;
    logic            mc_load_full;
    logic            mc_load_offset;
    logic            mc_load_delta;
    logic            mp_load_full;
    logic            mp_load_delta;
    logic            mp_load_const;
    logic [MP_W-1:0] mp_const;
    logic            mp_quotient;
    logic            divide_clear;
    logic            worst_clear;
    logic            worst_update;
  } alu_ctrl_t;

endpackage
