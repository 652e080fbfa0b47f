[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang {gold}/rtl/cty_tsch_pkg.sv {gold}/rtl/cty_gated_reg.sv {gold}/rtl/cty_tsch_slot.sv {gold}/rtl/cty_tsch_sched.sv pair.sv --top cty_tsch_slot_sched
hierarchy -top cty_tsch_slot_sched
proc
flatten
expose -dff cty_tsch_slot_sched/w:* cty_tsch_slot_sched/w:u_sched.have_q %d
design -stash gold
read_slang {gate}/rtl/cty_tsch_pkg.sv {gate}/rtl/cty_gated_reg.sv {gate}/rtl/cty_tsch_slot.sv {gate}/rtl/cty_tsch_sched.sv pair.sv --top cty_tsch_slot_sched
hierarchy -top cty_tsch_slot_sched
proc
flatten
expose -dff cty_tsch_slot_sched/w:* cty_tsch_slot_sched/w:u_sched.have_q %d
design -stash gate
design -copy-from gold -as gold cty_tsch_slot_sched
design -copy-from gate -as gate cty_tsch_slot_sched
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[file pair.sv]
// Scheduler as the slot clock drives it
module cty_tsch_slot_sched
  import cty_tsch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input nt_t  tsu_tsch_network_time,
    input logic tsu_tsch_sync,
    input logic tsu_tsch_step,

    input slot_cfg_t  regs_slot_cfg,
    input slot_cmd_t  regs_slot_cmd,
    input sched_cfg_t regs_sched_cfg,
    input sched_cmd_t regs_sched_cmd,

    input  instant_req_t      seq_slot_instant,
    output logic              slot_seq_fire,
    output nt_t               slot_seq_instant,
    output slot_state_t       slot_all_state,
    output slot_events_t      slot_all_events,
    output slot_regs_events_t slot_regs_events,

    input  txq_offer_t    txq_sched_offer,
    output cell_t         sched_txq_cell,
    output ram_req_t      sched_mem_req,
    input  logic          mem_sched_grant,
    input  ram_data_t     mem_all_rdata,
    output sched_status_t sched_regs_status,
    output logic [NUM_SLOTFRAMES-1:0] sched_regs_error,

    output logic [NUM_SLOTFRAMES:0] sched_have_live
);

  mod_req_t sched_slot_mod;
  mod_ans_t slot_sched_mod;
  logic     sched_slot_ready;

  cty_tsch_slot u_slot (.*);

  cty_tsch_sched u_sched (.*);

  // Compare the change records only while the schedule was live
  assign sched_have_live = u_sched.live_q ? u_sched.have_q : '0;

  // Keep the modulo source in range
  // The source picks a change record by index, so an unreachable source
  // would read an undefined record in the induction step.
  always_comb assert (u_sched.mod_source_q <= NUM_SLOTFRAMES);

  // Reset in the first cycle
  bit started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_n);
endmodule
