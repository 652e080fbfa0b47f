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
expose -dff cty_tsch_slot_sched/w:* cty_tsch_slot_sched/w:u_sched.hop_q %d
design -stash gold
read_slang {gate}/rtl/cty_tsch_pkg.sv {gate}/rtl/cty_gated_reg.sv {gate}/rtl/cty_tsch_slot.sv {gate}/rtl/cty_tsch_sched.sv pair.sv --top cty_tsch_slot_sched
hierarchy -top cty_tsch_slot_sched
proc
flatten
expose -dff cty_tsch_slot_sched/w:* cty_tsch_slot_sched/w:u_sched.hop_q %d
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

    output logic [HOP_IDX_W-1:0] sched_hop_kept
);

  mod_req_t sched_slot_mod;
  mod_ans_t slot_sched_mod;
  logic     sched_slot_ready;

  cty_tsch_slot u_slot (.*);

  cty_tsch_sched u_sched (.*);

  // Encodings of the walk and slot phase states
  localparam int unsigned HOP_SOURCE = NUM_SLOTFRAMES;
  localparam logic [3:0] WALK_IDLE = 4'd0;
  localparam logic [3:0] WALK_APPLY = 4'd1;
  localparam logic [3:0] WALK_DRAIN = 4'd8;
  localparam logic [2:0] PHASE_IDLE = 3'd0;
  localparam logic [2:0] PHASE_PRE = 3'd1;
  localparam logic [2:0] PHASE_PREFETCH = 3'd2;

  logic setup_q;
  logic live_q;
  logic setup_wait;
  logic hop_known;

  // Compare the hopping index except from a stop to the setup walk's apply
  always_comb begin
    setup_q = u_sched.setup_q;
    live_q = u_sched.live_q;
    setup_wait = setup_q && ((u_sched.walk_q == WALK_IDLE) ||
        (u_sched.walk_q == WALK_APPLY) || (u_sched.walk_q == WALK_DRAIN));
    hop_known = live_q && !setup_wait;
    sched_hop_kept = hop_known ? u_sched.hop_q : '0;
  end

  // Hold the invariants of the setup walk
  always_comb begin
    assert (!setup_q || (live_q && !u_sched.ready_q && !slot_all_state.running));
    assert (!setup_q || (u_slot.phase_q == PHASE_PRE) ||
        (u_slot.phase_q == PHASE_PREFETCH) || (u_slot.phase_q == PHASE_IDLE));
    assert (!u_sched.ready_q || live_q);
    assert (!slot_all_state.running || live_q);
    assert (slot_all_state.running || slot_all_state.pending || (u_slot.phase_q == PHASE_IDLE));
    assert (!(slot_all_state.pending && !live_q) || (u_slot.phase_q == PHASE_PRE));
    assert (live_q || (!u_sched.walk_due_q && ((u_sched.walk_q == WALK_IDLE) ||
        (u_sched.walk_q == WALK_DRAIN))));
    // Keep the modulo source in range, because it indexes the change records
    assert (u_sched.mod_source_q <= HOP_SOURCE);
    for (int s = 0; s <= HOP_SOURCE; s++) begin
      assert (!setup_q || (u_sched.left_q[s] == '0));
      assert (!(setup_wait && !u_sched.want_q[s] && !u_sched.in_flight[s]) || u_sched.have_q[s]);
    end
  end

  // Reset in the first cycle
  bit started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_n);
endmodule
