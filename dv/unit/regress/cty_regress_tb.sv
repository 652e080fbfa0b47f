// Regression unit harness

module cty_regress_tb
  import cty_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Local counter control
    input logic   local_load,
    input local_t local_value,

    // Configuration
    input logic [    AGE_W-1:0] cfg_age_limit,
    input logic [OUTLIER_W-1:0] cfg_outlier_limit,

    // Point and epoch
    input logic                  point_valid,
    input logic [   EPOCH_W-1:0] point_epoch,
    input logic [POINT_ID_W-1:0] point_id,
    input logic [   STAMP_W-1:0] point_x,
    input logic [AIR_TIME_W-1:0] point_time,
    input logic [   EPOCH_W-1:0] epoch,

    // Live outputs
    output local_t                local_time,
    output logic                  fit_valid,
    output logic                  event_applied,
    output logic                  event_dropped,
    output logic   [POINTS_W-1:0] table_points,

    // Captures
    output logic   [          15:0] fit_count,
    output logic   [   EPOCH_W-1:0] fit_epoch,
    output logic   [POINT_ID_W-1:0] fit_id,
    output logic   [  POINTS_W-1:0] fit_points,
    output logic   [    RATE_W-1:0] fit_rate,
    output local_t                  fit_apply_at,
    output logic   [AIR_TIME_W-1:0] fit_target,
    output local_t                  fit_local,
    output logic   [          15:0] drop_count,
    output logic   [   EPOCH_W-1:0] drop_epoch,
    output logic   [POINT_ID_W-1:0] drop_id,
    output local_t                  drop_local,
    output logic   [          15:0] applied_count,
    output local_t                  point_local
);

  regress_cfg_t cfg;
  point_t       point;
  fit_t         fit;
  fit_event_t   fit_event;

  // Pack the inputs
  always_comb begin
    cfg.age_limit     = cfg_age_limit;
    cfg.outlier_limit = cfg_outlier_limit;
    point.valid       = point_valid;
    point.epoch       = point_epoch;
    point.id          = point_id;
    point.x           = point_x;
    point.t           = point_time;
  end

  // Count local time, with loads from the test
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_time <= '0;
    end else if (local_load) begin
      local_time <= local_value;
    end else begin
      local_time <= local_time + 1'b1;
    end
  end

  cty_regress u_regress (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_regress_cfg      (cfg),
      .timebase_regress_local(local_time),
      .flood_regress_point   (point),
      .flood_regress_epoch   (epoch),
      .regress_timebase_fit  (fit),
      .regress_all_fit       (fit_event),
      .regress_regs_points   (table_points)
  );

  assign fit_valid     = fit.valid;
  assign event_applied = fit_event.applied;
  assign event_dropped = fit_event.dropped;

  // Capture the last fit, drop and point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_count     <= '0;
      fit_epoch     <= '0;
      fit_id        <= '0;
      fit_points    <= '0;
      fit_rate      <= '0;
      fit_apply_at  <= '0;
      fit_target    <= '0;
      fit_local     <= '0;
      drop_count    <= '0;
      drop_epoch    <= '0;
      drop_id       <= '0;
      drop_local    <= '0;
      applied_count <= '0;
      point_local   <= '0;
    end else begin
      if (fit.valid) begin
        fit_count    <= fit_count + 1'b1;
        fit_epoch    <= fit.epoch;
        fit_id       <= fit.id;
        fit_points   <= fit.points;
        fit_rate     <= fit.rate;
        fit_apply_at <= fit.apply_at;
        fit_target   <= fit.target;
        fit_local    <= local_time;
      end
      if (fit_event.dropped) begin
        drop_count <= drop_count + 1'b1;
        drop_epoch <= fit_event.epoch;
        drop_id    <= fit_event.id;
        drop_local <= local_time;
      end
      if (fit_event.applied) begin
        applied_count <= applied_count + 1'b1;
      end
      if (point_valid) begin
        point_local <= local_time;
      end
    end
  end

endmodule
