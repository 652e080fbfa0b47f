// Regression formal harness

module cty_regress_formal
  import cty_pkg::*;
  import cty_regress_pkg::*;
#(
    parameter int unsigned ELAPSED_W = 12,
    parameter int unsigned FIT_BOUND = APPLY_DELAY - FIT_MARGIN
) (
    input logic clk,
    input logic rst_n,

    input regress_cfg_t               regs_regress_cfg,
    input local_t                     timebase_regress_local,
    input point_t                     flood_regress_point,
    input logic         [EPOCH_W-1:0] flood_regress_epoch,
    input logic         [ SLOT_W-1:0] watch_slot
);

  fit_t                      regress_timebase_fit;
  fit_event_t                regress_all_fit;
  logic       [POINTS_W-1:0] regress_regs_points;

  cty_regress u_regress (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_regress_cfg      (regs_regress_cfg),
      .timebase_regress_local(timebase_regress_local),
      .flood_regress_point   (flood_regress_point),
      .flood_regress_epoch   (flood_regress_epoch),
      .regress_timebase_fit  (regress_timebase_fit),
      .regress_all_fit       (regress_all_fit),
      .regress_regs_points   (regress_regs_points)
  );

  logic                 init_q = 1'b1;
  logic                 point_write;
  logic                 epoch_change;
  logic                 outcome;
  logic [   SLOT_W-1:0] watch_slot_q;
  logic [  EPOCH_W-1:0] watch_epoch_q;
  logic                 pending_q;
  logic [ELAPSED_W-1:0] elapsed_q;
  logic [ELAPSED_W-1:0] worst;
  logic [ELAPSED_W-1:0] count_last;
  logic [ELAPSED_W-1:0] pass_base;
  logic [ELAPSED_W-1:0] count;
  logic [ELAPSED_W-1:0] slot;
  logic [ELAPSED_W-1:0] hold;
  logic                 check_failed;

  // Worst elapsed cycles at each step of the sequencer, one at START, with
  // one cycle held in SUM_DX after an offset jump
  localparam int unsigned SUM_SLOT = 6 + 2 * DX_W;
  localparam int unsigned SUM_END = 3 + SUM_SLOT * TABLE_DEPTH;
  localparam int unsigned DIV_START = SUM_END + 6 + 2 * COUNT_STEPS + 2 * S1_W;
  localparam int unsigned DIV_END = DIV_START + 4 + DIVISOR_SHIFT + 2 * QUOTIENT_W;
  localparam int unsigned INT_START = DIV_END + 2;
  localparam int unsigned RES_START = INT_START + 6 + RESIDUAL_LSB + RATE_W + DIVIDE_STEPS;
  localparam int unsigned RES_SLOT = 7 + OFFSET_STEPS + SCALE_STEPS + RATE_W;
  localparam int unsigned RES_END = RES_START + RES_SLOT * TABLE_DEPTH;
  localparam int unsigned TGT_START = RES_END + RES_START;
  localparam int unsigned FIT_END = TGT_START + 7 + RATE_STEPS;

  assign point_write  = u_regress.point_write;
  assign epoch_change = u_regress.epoch_change;
  assign outcome      = regress_timebase_fit.valid || regress_all_fit.dropped;

  // Start in reset and watch one slot throughout
  always_ff @(posedge clk) begin
    init_q       <= 1'b0;
    watch_slot_q <= watch_slot;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
    if (!init_q) assume (watch_slot == watch_slot_q);
  end

  // Shadow the epoch of the watched slot
  always_ff @(posedge clk) begin
    if (point_write && (u_regress.write_slot_q == watch_slot))
      watch_epoch_q <= flood_regress_point.epoch;
  end

  // Count the cycles since the newest point while it has no outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      elapsed_q <= '0;
    end else if (point_write) begin
      pending_q <= 1'b1;
      elapsed_q <= ELAPSED_W'(1);
    end else if (epoch_change || outcome) begin
      pending_q <= 1'b0;
      elapsed_q <= '0;
    end else if (pending_q && (elapsed_q != '1)) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  // Bound the elapsed cycles by the position of the sequencer
  assign pass_base    = u_regress.u_seq.refit_q ? ELAPSED_W'(RES_END) : '0;
  assign count        = ELAPSED_W'(u_regress.u_seq.count_q);
  assign slot         = ELAPSED_W'(u_regress.u_seq.slot_q);
  assign check_failed = u_regress.u_seq.check_failed_q;
  assign hold         = ELAPSED_W'(check_failed);

  always_comb begin
    case (u_regress.u_seq.state_q)
      START:         worst = pass_base + 1;
      SUM_DX:        worst = pass_base + 3 + SUM_SLOT * slot - hold;
      SUM_AGE:       worst = pass_base + 4 + SUM_SLOT * slot;
      SUM_DY:        worst = pass_base + 5 + SUM_SLOT * slot;
      SUM_ADD_Y:     worst = pass_base + 6 + SUM_SLOT * slot;
      SUM_ADD_X:     worst = pass_base + 7 + SUM_SLOT * slot;
      SUM_MUL_XY:    worst = pass_base + 8 + SUM_SLOT * slot + count;
      SUM_RELOAD:    worst = pass_base + 8 + DX_W + SUM_SLOT * slot;
      SUM_MUL_XX:    worst = pass_base + 9 + DX_W + SUM_SLOT * slot + count;
      SUM_DONE:      worst = pass_base + SUM_END;
      SXX_COPY:      worst = pass_base + SUM_END + 1;
      SXX_MUL:       worst = pass_base + SUM_END + 2 + count;
      S1_LOAD:       worst = pass_base + SUM_END + 2 + COUNT_STEPS;
      S1_MUL:        worst = pass_base + SUM_END + 3 + COUNT_STEPS + count;
      SXY_COPY:      worst = pass_base + SUM_END + 3 + COUNT_STEPS + S1_W;
      SXY_MUL:       worst = pass_base + SUM_END + 4 + COUNT_STEPS + S1_W + count;
      SY_LOAD:       worst = pass_base + SUM_END + 4 + 2 * COUNT_STEPS + S1_W;
      SY_LOAD_S1:    worst = pass_base + SUM_END + 5 + 2 * COUNT_STEPS + S1_W;
      SY_MUL:        worst = pass_base + SUM_END + 6 + 2 * COUNT_STEPS + S1_W + count;
      DIV_COPY:      worst = pass_base + DIV_START;
      DIV_ABS:       worst = pass_base + DIV_START + 1;
      DIV_LOAD:      worst = pass_base + DIV_START + 2;
      DIV_PRESHIFT:  worst = pass_base + DIV_START + 3 + count;
      DIV_CHECK:     worst = pass_base + DIV_START + 3 + DIVISOR_SHIFT;
      DIV_SHIFT:     worst = pass_base + DIV_START + 4 + DIVISOR_SHIFT + 2 * count;
      DIV_SUB:       worst = pass_base + DIV_START + 5 + DIVISOR_SHIFT + 2 * count;
      DIV_ROUND:     worst = pass_base + DIV_END;
      DIV_SIGN:      worst = pass_base + DIV_END + 1;
      RATE_KEEP:     worst = pass_base + DIV_END + 1;
      INT_LOAD:      worst = pass_base + INT_START;
      INT_MUL_SY:    worst = pass_base + INT_START + 1 + count;
      INT_LOAD_RATE: worst = pass_base + INT_START + 2 + RESIDUAL_LSB;
      INT_LOAD_S1:   worst = pass_base + INT_START + 3 + RESIDUAL_LSB;
      INT_MUL:       worst = pass_base + INT_START + 4 + RESIDUAL_LSB + count;
      INT_COPY:      worst = pass_base + INT_START + 4 + RESIDUAL_LSB + RATE_W;
      INT_ABS:       worst = pass_base + INT_START + 5 + RESIDUAL_LSB + RATE_W;
      INT_DIV:       worst = pass_base + INT_START + 6 + RESIDUAL_LSB + RATE_W + count;
      RES_COPY:      worst = RES_START + RES_SLOT * slot;
      RES_OFFSET:    worst = RES_START + 1 + RES_SLOT * slot;
      RES_DY:        worst = RES_START + 2 + RES_SLOT * slot;
      RES_MUL_DY:    worst = RES_START + 3 + RES_SLOT * slot + count;
      RES_COPY_X:    worst = RES_START + 3 + OFFSET_STEPS + RES_SLOT * slot;
      RES_SCALE:     worst = RES_START + 4 + OFFSET_STEPS + RES_SLOT * slot + count;
      RES_LOAD_RATE: worst = RES_START + 4 + OFFSET_STEPS + SCALE_STEPS + RES_SLOT * slot;
      RES_DX:        worst = RES_START + 5 + OFFSET_STEPS + SCALE_STEPS + RES_SLOT * slot;
      RES_MUL_DX:    worst = RES_START + 6 + OFFSET_STEPS + SCALE_STEPS + RES_SLOT * slot + count;
      RES_EVAL:      worst = RES_START + 6 + OFFSET_STEPS + SCALE_STEPS + RATE_W + RES_SLOT * slot;
      RES_DECIDE:    worst = RES_END;
      TGT_APPLY:     worst = TGT_START;
      TGT_LOAD_RATE: worst = TGT_START + 1;
      TGT_DELTA:     worst = TGT_START + 2;
      TGT_MUL:       worst = TGT_START + 3 + count;
      TGT_ADD_DELTA: worst = TGT_START + 3 + RATE_STEPS;
      TGT_ADD_TIME:  worst = TGT_START + 4 + RATE_STEPS;
      TGT_COPY_A:    worst = TGT_START + 5 + RATE_STEPS;
      TGT_ADD_A:     worst = TGT_START + 6 + RATE_STEPS;
      DELIVER:       worst = FIT_END;
      DROP:          worst = FIT_END;
      default:       worst = '0;
    endcase
  end

  // Bound the step counter of each loop
  always_comb begin
    case (u_regress.u_seq.state_q)
      SUM_MUL_XY, SUM_MUL_XX: count_last = ELAPSED_W'(DX_W - 1);
      SXX_MUL, SXY_MUL:       count_last = ELAPSED_W'(COUNT_STEPS - 1);
      S1_MUL, SY_MUL:         count_last = ELAPSED_W'(S1_W - 1);
      DIV_PRESHIFT:           count_last = ELAPSED_W'(DIVISOR_SHIFT - 1);
      DIV_SHIFT, DIV_SUB:     count_last = ELAPSED_W'(QUOTIENT_W - 1);
      INT_MUL_SY:             count_last = ELAPSED_W'(RESIDUAL_LSB);
      INT_MUL, RES_MUL_DX:    count_last = ELAPSED_W'(RATE_W - 1);
      INT_DIV:                count_last = ELAPSED_W'(DIVIDE_STEPS - 1);
      RES_MUL_DY:             count_last = ELAPSED_W'(OFFSET_STEPS - 1);
      RES_SCALE:              count_last = ELAPSED_W'(SCALE_STEPS - 1);
      TGT_MUL:                count_last = ELAPSED_W'(RATE_STEPS - 1);
      default:                count_last = '0;
    endcase
  end

  // Check the table and the outcome
  always_comb begin
    if (rst_n && !init_q) begin
      if (point_write) assert (flood_regress_point.epoch == flood_regress_epoch);
      if (u_regress.valid_q[watch_slot]) assert (watch_epoch_q == u_regress.epoch_q);
      if (outcome) assert (pending_q && !(regress_timebase_fit.valid && regress_all_fit.dropped));
      if (pending_q) assert ((elapsed_q <= worst) && (worst <= ELAPSED_W'(FIT_BOUND)));
      assert (!regress_all_fit.applied);
    end
  end

  // Hold the invariants that make the check inductive
  always_comb begin
    if (rst_n && !init_q) begin
      if (u_regress.suspect_q && (u_regress.suspect_slot_q == watch_slot))
        assert (watch_epoch_q == u_regress.epoch_q);
      if (pending_q && (u_regress.ref_slot_q == watch_slot))
        assert (watch_epoch_q == u_regress.epoch_q);
      assert (pending_q == (u_regress.u_seq.state_q != IDLE));
      assert (count <= count_last);
      if (check_failed)
        assert (((u_regress.u_seq.state_q == SUM_DX) && (slot == '0) && !u_regress.u_seq.refit_q) ||
                (u_regress.u_seq.state_q == SUM_AGE) || (u_regress.u_seq.state_q == SUM_DY) ||
                (u_regress.u_seq.state_q == SUM_ADD_Y) || (u_regress.u_seq.state_q == DIV_SIGN) ||
                ((u_regress.u_seq.state_q == DIV_SHIFT) && (count == '0)));
      if (pending_q) assert (elapsed_q != '0);
    end
  end

endmodule
