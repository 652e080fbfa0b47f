// Slot clock checks

module cty_tsch_slot_chk
  import cty_tsch_pkg::*;
#(
    parameter int unsigned SEQ_CMP_W = 27
) (
    input logic              clk,
    input logic              rst_n,
    input nt_t               tsu_tsch_network_time,
    input logic              tsu_tsch_sync,
    input logic              tsu_tsch_step,
    // Only the lengths that instants use and the start command are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_cfg_t         regs_slot_cfg,
    input slot_regs_events_t slot_regs_events,
    input slot_cmd_t         regs_slot_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input instant_req_t      seq_slot_instant,
    input logic              slot_seq_fire,
    input nt_t               slot_seq_instant,
    input mod_req_t          sched_slot_mod,
    input mod_ans_t          slot_sched_mod,
    input slot_state_t       slot_all_state,
    input slot_events_t      slot_all_events,
    input nt_t               event_q,
    input logic              prefetch_fire
);

  // Qualify the properties with a sampled reset
  bit reset_seen;

  cty_chk_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // Recompute the instant and the remainder of the latest requests
  nt_t                  instant_model_q;
  logic                 instant_known_q;
  asn_t                 dividend_q;
  logic [SF_SIZE_W-1:0] divisor_q;
  nt_t                  time_past_q;
  logic [          5:0] since_request_q;
  nt_t                  start_diff;
  nt_t                  start_diff_past;
  nt_t                  fire_diff;
  nt_t                  slot_length;
  logic                 live;
  logic                 live_q;
  logic [         31:0] lead_diff;
  logic                 lead_checked;
  logic                 lead_short;

  always_comb begin
    start_diff = tsu_tsch_network_time - event_q;
    start_diff_past = time_past_q - event_q;
    fire_diff = tsu_tsch_network_time - slot_seq_instant;
    slot_length = NT_W'(regs_slot_cfg.us_ticks) * NT_W'(regs_slot_cfg.template.length);
    live = slot_all_state.running || slot_all_state.pending;
    lead_diff = regs_slot_cfg.start_time[31:0] - tsu_tsch_network_time[31:0];
    lead_checked = regs_slot_cmd.run && !live && !live_q && tsu_tsch_sync && !tsu_tsch_step &&
        (lead_diff != 32'h8000_0000);
    lead_short = $signed(lead_diff) < int'(START_LEAD);
  end

  always_ff @(posedge clk) begin
    if (seq_slot_instant.valid) begin
      us_t us;
      nt_t lead;
      case (seq_slot_instant.offset)
        TS_CCA_OFFSET:   us = regs_slot_cfg.template.cca_offset;
        TS_TX_OFFSET:    us = regs_slot_cfg.template.tx_offset;
        TS_RX_OFFSET:    us = regs_slot_cfg.template.rx_offset;
        TS_RX_ACK_DELAY: us = regs_slot_cfg.template.rx_ack_delay;
        TS_TX_ACK_DELAY: us = regs_slot_cfg.template.tx_ack_delay;
        TS_RX_END:       us = regs_slot_cfg.template.rx_wait;
        TS_ACK_WAIT:     us = regs_slot_cfg.template.ack_wait;
        TS_MAX_ACK:      us = regs_slot_cfg.template.max_ack;
        TS_MAX_TX:       us = regs_slot_cfg.template.max_tx;
        TS_LENGTH:       us = regs_slot_cfg.template.length;
        default:         us = '0;
      endcase
      case (seq_slot_instant.lead)
        LEAD_TX:  lead = NT_W'(regs_slot_cfg.tx_lead);
        LEAD_CCA: lead = NT_W'(regs_slot_cfg.tx_lead_cca);
        default:  lead = '0;
      endcase
      instant_model_q <= seq_slot_instant.base + NT_W'(regs_slot_cfg.us_ticks) * NT_W'(us) +
          NT_W'(regs_slot_cfg.byte_ticks) * NT_W'(seq_slot_instant.bytes) - lead;
    end
    time_past_q <= tsu_tsch_network_time;
    if (sched_slot_mod.valid) since_request_q <= 6'd1;
    else if (since_request_q != '1) since_request_q <= since_request_q + 1'b1;
    if (sched_slot_mod.valid) begin
      dividend_q <= slot_all_state.asn + ASN_W'(sched_slot_mod.next);
      divisor_q  <= sched_slot_mod.divisor;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      instant_known_q <= 1'b0;
      live_q          <= 1'b0;
    end else begin
      if (seq_slot_instant.valid) instant_known_q <= 1'b1;
      live_q <= live;
    end
  end

  // The reset properties sample the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // Stay quiet in reset
  a_reset_events :
  assert property (@(posedge clk) reset_seen && !rst_n |->
      !slot_all_events.slot_start && !slot_all_events.prefetch && !slot_seq_fire &&
      !slot_sched_mod.valid && !slot_all_state.running && !slot_all_state.pending);

  // Keep the modes apart and the events consistent
  a_mode_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(slot_all_state.running && slot_all_state.pending));

  a_events_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_all_events.slot_start || slot_all_events.prefetch || slot_all_events.stopped |->
      slot_all_state.running || slot_all_state.pending);

  a_events_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(slot_all_events.slot_start && slot_all_events.prefetch) &&
      !(slot_all_events.slot_start && slot_all_events.stopped));

  a_lost_stops :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_all_events.time_lost |-> slot_all_events.stopped);

  a_stopped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_all_events.stopped |=> !slot_all_state.running && !slot_all_state.pending);

  a_step_stops :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tsu_tsch_step && (slot_all_state.running || slot_all_state.pending) |->
      slot_all_events.time_lost && !slot_all_events.slot_start && !slot_all_events.prefetch);

  // Start a slot in the first cycle in which its instant is reached
  a_start_reached :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_all_events.slot_start |-> !start_diff[NT_W-1] && start_diff_past[NT_W-1]);

  a_start_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_all_events.slot_start |=> slot_all_state.slot_start == $past(
      event_q
  ));

  a_start_next :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_all_events.slot_start && slot_all_state.running |=>
      (slot_all_state.asn == $past(
      slot_all_state.asn
  ) + 1'b1) && (slot_all_state.slot_start == $past(
      slot_all_state.slot_start
  ) + $past(
      slot_length
  )));

  // Prefetch in the cycle after the one that first finds its instant reached
  a_prefetch_reached :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      prefetch_fire |-> !start_diff[NT_W-1]);

  a_prefetch_next :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_all_events.prefetch |-> $past(
      prefetch_fire
  ) && !start_diff_past[NT_W-1]);

  a_started :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_regs_events.started |-> slot_all_events.slot_start && slot_all_state.pending);

  // Refuse a start command written while running or pending, and check the
  // others against START_TIME and the network time of their cycle
  a_start_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_slot_cmd.run && (live || live_q) |-> slot_regs_events.run_refused);

  a_start_lead :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lead_checked |-> slot_regs_events.start_late == lead_short);

  a_start_late_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_regs_events.start_late |=> !slot_all_state.running && !slot_all_state.pending);

  // Fire the instant of the sequencer once it is reached, with its value
  // Reached is judged in the comparator's own window, because an instant
  // based on an SFD carries the low bits of that SFD time only.
  a_fire_reached :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_seq_fire |-> !fire_diff[SEQ_CMP_W-1] && !tsu_tsch_step);

  a_fire_value :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_seq_fire |-> instant_known_q && (slot_seq_instant == instant_model_q));

  a_fire_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_seq_fire |=> !slot_seq_fire);

  // Answer a modulo request after 41 cycles with the remainder
  a_mod_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_sched_mod.valid |-> since_request_q == 6'd41);

  a_mod_value :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_sched_mod.valid && (divisor_q != '0) |->
      slot_sched_mod.remainder == SF_SIZE_W'(dividend_q % ASN_W'(divisor_q)));

endmodule

bind cty_tsch_slot cty_tsch_slot_chk #(
    .SEQ_CMP_W(SEQ_CMP_W)
) u_cty_tsch_slot_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tsu_tsch_network_time(tsu_tsch_network_time),
    .tsu_tsch_sync        (tsu_tsch_sync),
    .tsu_tsch_step        (tsu_tsch_step),
    .regs_slot_cmd        (regs_slot_cmd),
    .regs_slot_cfg        (regs_slot_cfg),
    .seq_slot_instant     (seq_slot_instant),
    .slot_seq_fire        (slot_seq_fire),
    .slot_seq_instant     (slot_seq_instant),
    .sched_slot_mod       (sched_slot_mod),
    .slot_sched_mod       (slot_sched_mod),
    .slot_all_state       (slot_all_state),
    .slot_all_events      (slot_all_events),
    .slot_regs_events     (slot_regs_events),
    .event_q              (event_q),
    .prefetch_fire        (prefetch_fire)
);
