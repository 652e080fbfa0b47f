// Timebase formal harness

module cty_timebase_formal
  import cty_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        regs_timebase_enable,
    input timebase_cfg_t               regs_timebase_cfg,
    input timebase_cmd_t               regs_timebase_cmd,
    input fit_t                        regress_timebase_fit,
    input logic          [EPOCH_W-1:0] flood_timebase_epoch,
    input logic                        flood_timebase_new_epoch,
    input logic                        flood_timebase_root
);

  local_t           timebase_all_local;
  air_time_t        timebase_stamp_network_time;
  fit_event_t       timebase_flood_fit;
  sync_state_t      timebase_flood_state;
  timebase_status_t timebase_regs_status;
  timebase_events_t timebase_regs_events;
  logic             timebase_pin_pulse;

  cty_timebase u_timebase (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_timebase_enable       (regs_timebase_enable),
      .regs_timebase_cfg          (regs_timebase_cfg),
      .regs_timebase_cmd          (regs_timebase_cmd),
      .regress_timebase_fit       (regress_timebase_fit),
      .flood_timebase_epoch       (flood_timebase_epoch),
      .flood_timebase_new_epoch   (flood_timebase_new_epoch),
      .flood_timebase_root        (flood_timebase_root),
      .timebase_all_local         (timebase_all_local),
      .timebase_stamp_network_time(timebase_stamp_network_time),
      .timebase_flood_fit         (timebase_flood_fit),
      .timebase_flood_state       (timebase_flood_state),
      .timebase_regs_status       (timebase_regs_status),
      .timebase_regs_events       (timebase_regs_events),
      .timebase_pin_pulse         (timebase_pin_pulse)
  );

  localparam logic [NT_W-1:0] ADVANCE_MAX = NT_W'(2) << NT_FRAC_W;

  logic            init_q = 1'b1;
  logic            locked;
  logic            step;
  logic [NT_W-1:0] nt;
  logic [NT_W-1:0] nt_next;
  logic [NT_W-1:0] advance;
  logic            keep_lock_q;

  assign locked  = u_timebase.locked_q;
  assign step    = u_timebase.step;
  assign nt      = u_timebase.nt_q;
  assign nt_next = u_timebase.nt_d;
  assign advance = nt_next - nt;

  // Start in reset
  always_ff @(posedge clk) begin
    init_q      <= 1'b0;
    keep_lock_q <= rst_n && locked && !regs_timebase_cmd.relock;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Check lock, step and the advance of network time
  always_comb begin
    if (rst_n && !init_q) begin
      if (locked) assert (!step);
      if (!step) assert ((advance != '0) && (advance <= ADVANCE_MAX));
      if (keep_lock_q) assert (locked);
    end
  end

endmodule
