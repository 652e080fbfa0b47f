[options]
mode prove

[engines]
abc pdr

[script]
read_slang {gold}/rtl/cty_pkg.sv {gold}/rtl/cty_gated_reg.sv {gold}/rtl/cty_stamp.sv masked.sv --top cty_stamp_masked
hierarchy -top cty_stamp_masked
flatten
design -stash gold
read_slang {gate}/rtl/cty_pkg.sv {gate}/rtl/cty_gated_reg.sv {gate}/rtl/cty_stamp.sv masked.sv --top cty_stamp_masked
hierarchy -top cty_stamp_masked
flatten
design -stash gate
design -copy-from gold -as gold cty_stamp_masked
design -copy-from gate -as gate cty_stamp_masked
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[file masked.sv]
// Stamp unit as flood sees it
module cty_stamp_masked
  import cty_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       regs_stamp_enable,
    input stamp_cfg_t regs_stamp_cfg,

    input logic               radio_stamp_sfd,
    input logic [PHASE_W-1:0] radio_stamp_phase,
    input logic               radio_stamp_tx_start,
    input logic               radio_stamp_cca_abort,

    input local_t    timebase_stamp_local,
    input air_time_t timebase_stamp_network_time,

    output rx_start_t stamp_rxparse_start,
    input  verdict_t  rxparse_stamp_verdict,
    output sync_rx_t  stamp_flood_sync,

    input  tx_state_t txins_stamp_state,
    output tx_stamp_t stamp_txins_event,

    input  logic          regs_stamp_pop,
    output queue_head_t   stamp_regs_head,
    output stamp_events_t stamp_regs_events
);

  sync_rx_t stamp_sync;

  cty_stamp u_stamp (
      .*,
      .stamp_flood_sync(stamp_sync)
  );

  // Mask the found flag while no sync is offered
  // Flood reads stamp_found only under sync_in, which requires valid.
  always_comb begin
    stamp_flood_sync = stamp_sync;
    stamp_flood_sync.stamp_found = stamp_sync.stamp_found && stamp_sync.valid;
  end

  // Reset in the first cycle
  bit started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_n);
endmodule
