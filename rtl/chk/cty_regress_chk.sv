// Regression checker

module cty_regress_chk
  import cty_pkg::*;
#(
    parameter int unsigned SLOT_W    = $clog2(TABLE_DEPTH),
    parameter int unsigned ELAPSED_W = 12,
    parameter int unsigned FIT_BOUND = APPLY_DELAY - FIT_MARGIN
) (
    input logic clk,
    input logic rst_n,

    // Whole structs are bound, and only a few fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input point_t                   flood_regress_point,
    input logic       [EPOCH_W-1:0] flood_regress_epoch,
    input local_t                   timebase_regress_local,
    input fit_t                     regress_timebase_fit,
    input fit_event_t               regress_all_fit,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                   point_write,
    input logic [     SLOT_W-1:0] write_slot_q,
    input logic [TABLE_DEPTH-1:0] valid_q,
    input logic [    EPOCH_W-1:0] epoch_q
);

  // Qualify the properties with a sampled reset
  bit reset_seen;

  cty_chk_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  logic                          outcome;
  logic                          outcome_given_q;
  logic        [    EPOCH_W-1:0] slot_epoch_q    [TABLE_DEPTH];
  logic        [TABLE_DEPTH-1:0] stale;
  logic signed [    LOCAL_W-1:0] lead;
  logic                          pending_q;
  logic        [  ELAPSED_W-1:0] elapsed_q;

  assign outcome = regress_timebase_fit.valid || regress_all_fit.dropped;
  assign lead    = $signed(regress_timebase_fit.apply_at - timebase_regress_local);

  // Track whether the newest point already had its outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outcome_given_q <= 1'b0;
    else if (point_write) outcome_given_q <= 1'b0;
    else if (outcome) outcome_given_q <= 1'b1;
  end

  // Count the cycles of the newest point until its outcome or a new epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      elapsed_q <= '0;
    end else if (point_write) begin
      pending_q <= 1'b1;
      elapsed_q <= ELAPSED_W'(1);
    end else if (outcome || (flood_regress_epoch != epoch_q)) begin
      pending_q <= 1'b0;
      elapsed_q <= '0;
    end else if (pending_q && (elapsed_q != '1)) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  // Shadow the epoch of every table slot
  always_ff @(posedge clk) begin
    if (point_write) slot_epoch_q[write_slot_q] <= flood_regress_point.epoch;
  end

  always_comb begin
    for (int i = 0; i < TABLE_DEPTH; i++) begin
      stale[i] = valid_q[i] && (slot_epoch_q[i] != epoch_q);
    end
  end

  // Invariants, disabled during reset; the reset net is also the unit's asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  stale_write_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    point_write |-> flood_regress_point.epoch == flood_regress_epoch);

  stale_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stale == '0);

  fit_margin_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    regress_timebase_fit.valid |-> lead >= $signed(
      LOCAL_W'(FIT_MARGIN)
  ));

  one_outcome_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    outcome |-> !outcome_given_q && !(regress_timebase_fit.valid && regress_all_fit.dropped));

  outcome_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) outcome |-> pending_q);

  outcome_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pending_q |-> elapsed_q <= ELAPSED_W'(FIT_BOUND));

  no_applied_a :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !regress_all_fit.applied);

  /* verilator lint_on SYNCASYNCNET */

  reset_quiet_a :
  assert property (@(posedge clk) reset_seen && !rst_n |->
      !regress_timebase_fit.valid && !regress_all_fit.dropped);

endmodule

bind cty_regress cty_regress_chk u_regress_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .flood_regress_point   (flood_regress_point),
    .flood_regress_epoch   (flood_regress_epoch),
    .timebase_regress_local(timebase_regress_local),
    .regress_timebase_fit  (regress_timebase_fit),
    .regress_all_fit       (regress_all_fit),
    .point_write           (point_write),
    .write_slot_q          (write_slot_q),
    .valid_q               (valid_q),
    .epoch_q               (epoch_q)
);
