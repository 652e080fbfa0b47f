// Time port checker

module cty_tsu_chk
  import cty_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input local_t network_time,
    input logic   sync,
    input logic   step,
    input logic   sync_frame,
    input local_t register_tick,
    input logic   locked,
    input logic   in_sync,
    input role_e  role,
    input logic   verdict_valid,
    input logic   verdict_fcs_ok,
    input logic   verdict_sync
);

  // Qualify the properties with a sampled reset
  bit reset_seen;

  cty_chk_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  local_t network_time_q;
  local_t advance;
  logic   sync_expected_q;
  logic   sync_frame_expected_q;

  assign advance = network_time - network_time_q;

  // Track the previous port time and the status the port follows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      network_time_q        <= '0;
      sync_expected_q       <= 1'b0;
      sync_frame_expected_q <= 1'b0;
    end else begin
      network_time_q        <= network_time;
      sync_expected_q       <= in_sync || role == ROLE_ROOT;
      sync_frame_expected_q <= verdict_valid && verdict_fcs_ok && verdict_sync;
    end
  end

  // The reset property samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // Quiet in reset
  a_time_port_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> network_time == '0 && !sync && !step
      && !sync_frame);

  // Carry the integer part of the network-time register of the same cycle
  a_time_port_register :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      network_time == register_tick);

  // Advance by 0, 1 or 2 ticks except in the first cycle after a step
  a_time_port_advance :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !step |-> advance <= LOCAL_W'(2));

  // Step only from an unlocked cycle, one cycle at a time
  a_time_port_step_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) step |-> !$past(locked));

  a_time_port_step_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) step |=> !step);

  // Follow IN_SYNC or the root role one cycle later
  a_time_port_sync :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sync == sync_expected_q);

  // Strobe one cycle after a good sync verdict, never twice in a row
  a_time_port_sync_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sync_frame == sync_frame_expected_q);

  a_time_port_sync_frame_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sync_frame |=> !sync_frame);

endmodule

bind cty_tsu cty_tsu_chk u_tsu_chk (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .network_time  (tsu_tsch_network_time),
    .sync          (tsu_tsch_sync),
    .step          (tsu_tsch_step),
    .sync_frame    (tsu_tsch_sync_frame),
    .register_tick (timebase_regs_status.network_time.tick),
    .locked        (timebase_regs_status.locked),
    .in_sync       (timebase_regs_status.in_sync),
    .role          (flood_regs_status.role),
    .verdict_valid (rxparse_stamp_verdict.valid),
    .verdict_fcs_ok(rxparse_stamp_verdict.fcs_ok),
    .verdict_sync  (rxparse_stamp_verdict.is_sync)
);
