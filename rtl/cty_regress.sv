// Clarity-TSU least-squares regression

module cty_regress
  import cty_pkg::*;
  import cty_regress_pkg::*;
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

  // Table bookkeeping
  logic      [TABLE_DEPTH-1:0] valid_q;
  logic      [TABLE_DEPTH-1:0] valid_d;
  logic      [     SLOT_W-1:0] write_slot_q;
  logic                        suspect_q;
  logic                        suspect_d;
  logic      [     SLOT_W-1:0] suspect_slot_q;
  entry_t                      entry;
  entry_t                      entry_new;
  logic                        included;

  // Newest point
  logic      [    EPOCH_W-1:0] ref_epoch_q;
  logic      [ POINT_ID_W-1:0] ref_id_q;
  logic      [     SLOT_W-1:0] ref_slot_q;

  // Epoch tracking
  logic      [    EPOCH_W-1:0] epoch_q;
  logic                        epoch_change;
  logic                        point_write;
  logic                        cancel;

  // Sequencer
  alu_ctrl_t                   alu_ctrl;
  logic      [     SLOT_W-1:0] slot;
  logic      [   POINTS_W-1:0] points;
  logic                        entry_drop;
  logic                        offset_flush;
  logic                        suspect_drop;
  logic                        worst_drop;
  logic                        pair_keep;
  logic                        suspect_hold;
  logic                        deliver;
  logic                        drop;

  // Datapath
  logic                        sum_negative;
  logic                        no_spread;
  logic                        dx_wide;
  logic                        dy_wide;
  logic                        offset_far;
  logic                        rate_fits;
  logic                        residual_worse;
  logic                        outlier;
  logic                        outlier_newest;
  logic      [     SLOT_W-1:0] worst_slot;
  logic                        sign_n;
  logic                        sign_a;
  logic      [     OMOD_W-1:0] point_offset;
  rate_t                       fit_rate;
  local_t                      fit_apply_at;
  air_time_t                   fit_target;

  // Epoch check at the table write
  assign epoch_change = flood_regress_epoch != epoch_q;
  assign point_write = flood_regress_point.valid && (flood_regress_point.epoch == flood_regress_epoch);
  assign cancel = point_write || epoch_change;

  cty_gated_reg #(
      .WIDTH(EPOCH_W)
  ) u_epoch (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (epoch_change),
      .d    (flood_regress_epoch),
      .q    (epoch_q)
  );

  // Point table
  assign entry_new.x = flood_regress_point.x.tick[X_DROP_W+:XMOD_W];
  assign entry_new.o = point_offset;

  cty_rf #(
      .WIDTH($bits(entry_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_en  (point_write),
      .write_addr(write_slot_q),
      .write_data(entry_new),
      .read_addr (slot),
      .read_data (entry)
  );

  assign included = valid_q[slot] && !(suspect_q && (suspect_slot_q == slot));
  assign outlier_newest = worst_slot == ref_slot_q;

  // Newest point registers
  cty_gated_reg #(
      .WIDTH(EPOCH_W + POINT_ID_W + 2 * SLOT_W)
  ) u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .en(point_write),
      .d({flood_regress_point.epoch, flood_regress_point.id, write_slot_q, write_slot_q + 1'b1}),
      .q({ref_epoch_q, ref_id_q, ref_slot_q, write_slot_q})
  );

  // Flush, write and prune the table
  always_comb begin
    valid_d   = valid_q;
    suspect_d = suspect_q;

    // Keep only the newest point after an offset jump. This flush and the
    // entry drop act on a check of the step before, so they go ahead of an
    // epoch change or a write in the same cycle.
    if (offset_flush) begin
      valid_d             = '0;
      valid_d[ref_slot_q] = 1'b1;
      suspect_d           = 1'b0;
    end
    if (entry_drop) valid_d[slot] = 1'b0;

    if (epoch_change) begin
      valid_d   = '0;
      suspect_d = 1'b0;
    end
    if (point_write) begin
      valid_d[write_slot_q] = 1'b1;
      if (write_slot_q == suspect_slot_q) suspect_d = 1'b0;
    end

    if (worst_drop) valid_d[worst_slot] = 1'b0;
    if (suspect_drop) begin
      valid_d[suspect_slot_q] = 1'b0;
      suspect_d               = 1'b0;
    end
    if (suspect_hold) suspect_d = 1'b1;

    // Keep only the suspect and the newest point for the next pass
    if (pair_keep) begin
      valid_d                 = '0;
      valid_d[suspect_slot_q] = 1'b1;
      valid_d[ref_slot_q]     = 1'b1;
      suspect_d               = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= '0;
      suspect_q <= 1'b0;
    end else begin
      valid_q   <= valid_d;
      suspect_q <= suspect_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) suspect_slot_q <= '0;
    else if (suspect_hold) suspect_slot_q <= ref_slot_q;
  end

  cty_regress_seq u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .cancel        (cancel),
      .point_write   (point_write),
      .included      (included),
      .suspect       (suspect_q),
      .outlier       (outlier),
      .outlier_newest(outlier_newest),
      .sum_negative  (sum_negative),
      .no_spread     (no_spread),
      .dx_wide       (dx_wide),
      .dy_wide       (dy_wide),
      .offset_far    (offset_far),
      .rate_fits     (rate_fits),
      .residual_worse(residual_worse),
      .sign_n        (sign_n),
      .sign_a        (sign_a),
      .ctrl          (alu_ctrl),
      .slot          (slot),
      .points        (points),
      .entry_drop    (entry_drop),
      .offset_flush  (offset_flush),
      .suspect_drop  (suspect_drop),
      .worst_drop    (worst_drop),
      .pair_keep     (pair_keep),
      .suspect_hold  (suspect_hold),
      .deliver       (deliver),
      .drop          (drop)
  );

  cty_regress_alu u_alu (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl          (alu_ctrl),
      .cfg           (regs_regress_cfg),
      .point_stamp   (flood_regress_point.x),
      .point_time    (flood_regress_point.t),
      .point_write   (point_write),
      .local_time    (timebase_regress_local),
      .entry         (entry),
      .points        (points),
      .slot          (slot),
      .sum_negative  (sum_negative),
      .no_spread     (no_spread),
      .dx_wide       (dx_wide),
      .dy_wide       (dy_wide),
      .offset_far    (offset_far),
      .rate_fits     (rate_fits),
      .residual_worse(residual_worse),
      .outlier       (outlier),
      .worst_slot    (worst_slot),
      .sign_n        (sign_n),
      .sign_a        (sign_a),
      .point_offset  (point_offset),
      .rate          (fit_rate),
      .apply_at      (fit_apply_at),
      .target        (fit_target)
  );

  // Fit and outcome
  always_comb begin
    regress_timebase_fit.valid    = deliver;
    regress_timebase_fit.epoch    = ref_epoch_q;
    regress_timebase_fit.id       = ref_id_q;
    regress_timebase_fit.points   = points;
    regress_timebase_fit.rate     = fit_rate;
    regress_timebase_fit.apply_at = fit_apply_at;
    regress_timebase_fit.target   = fit_target;

    regress_all_fit.applied       = 1'b0;
    regress_all_fit.dropped       = drop;
    regress_all_fit.epoch         = ref_epoch_q;
    regress_all_fit.id            = ref_id_q;
  end

  assign regress_regs_points = POINTS_W'($countones(valid_q));

endmodule
