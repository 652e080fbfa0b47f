// TSCH slot sequencer checks

module cty_tsch_seq_chk
  import cty_tsch_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              scan_active,
    input logic                              slot_seq_fire,
    input nt_t                               slot_seq_instant,
    // Only the strobes of the transfers and the frame bit of a plan are
    // checked
    /* verilator lint_off UNUSEDSIGNAL */
    input instant_req_t                      seq_slot_instant,
    input plan_t                             txq_seq_plan,
    input tx_req_t                           seq_tx_req,
    input outcome_t                          seq_txq_outcome,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              txq_seq_plan_valid,
    input logic                              txq_seq_tsu_abort,
    input logic                              seq_tx_abort,
    input nt_t                               sfd_time,
    input logic         [DSN_W+EXT_ADDR_W:0] ack_fields,
    input logic                              tsch_tsu_tx_start,
    input logic                              tsch_tsu_cca_abort,
    input logic                              radio_tsch_tx_start,
    input logic                              radio_tsch_cca_abort,
    input logic                              tsch_radio_rx_on,
    input logic                              tsch_radio_tx_cca,
    input logic                              next_valid,
    input logic                              owner_busy,
    input logic                              owner_tsu,
    input logic                              started,
    input logic                              ack_prepared,
    input logic                              correcting
);

  // Qualify the properties with a sampled reset
  bit reset_seen;

  cty_chk_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // Count the planned host frames still owed an outcome
  // A granted TSU frame gets no outcome, so it is left out of the count.
  logic [1:0] open_q;
  logic       plan_in;

  assign plan_in = txq_seq_plan_valid && txq_seq_plan.frame && !txq_seq_plan.tsu;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= '0;
    else open_q <= open_q + {1'b0, plan_in} - {1'b0, seq_txq_outcome.valid};
  end

  // The reset properties sample the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // Stay quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |->
      !tsch_radio_rx_on && !seq_txq_outcome.valid && !seq_slot_instant.valid &&
      !seq_tx_req.valid && !seq_tx_req.send);

  // Give one outcome per planned frame
  a_outcome_planned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_txq_outcome.valid |-> (open_q != '0) || plan_in);

  a_outcome_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) open_q <= 2'd2);

  a_outcome_host :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_txq_outcome.valid |-> !seq_txq_outcome.tsu);

  a_plan_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      txq_seq_plan_valid |-> !next_valid);

  // Start frames only at a fired instant
  a_send_fire :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_tx_req.send |-> $past(
      slot_seq_fire
  ) && !seq_tx_req.valid);

  a_abort_not_on_air :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_tx_abort |-> !started);

  // Keep CCA stable and RX off while the TX port is owned
  a_cca_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      owner_busy |=> !owner_busy || $stable(
      tsch_radio_tx_cca
  ));

  a_rx_off_tx :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tsch_radio_rx_on |-> !owner_busy);

  a_scan_rx :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      scan_active && !owner_busy |-> tsch_radio_rx_on);

  // Route the radio strobes only to the TSU when it owns the port
  a_tsu_start_routed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tsch_tsu_tx_start |-> radio_tsch_tx_start && owner_tsu);

  a_tsu_abort_routed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (radio_tsch_cca_abort && owner_tsu) || txq_seq_tsu_abort |-> tsch_tsu_cca_abort);

  // Expect the RX event and the instant to hold while they are read
  a_ack_fields_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ack_prepared |=> !ack_prepared || $stable(
      ack_fields
  ));

  a_correction_inputs_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      correcting |=> !correcting || ($stable(
      sfd_time
  ) && $stable(
      slot_seq_instant
  )));

endmodule

bind cty_tsch_seq cty_tsch_seq_chk u_cty_tsch_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .scan_active(scan_active),
    .slot_seq_fire(slot_seq_fire),
    .slot_seq_instant(slot_seq_instant),
    .seq_slot_instant(seq_slot_instant),
    .txq_seq_plan(txq_seq_plan),
    .seq_tx_req(seq_tx_req),
    .txq_seq_plan_valid(txq_seq_plan_valid),
    .txq_seq_tsu_abort(txq_seq_tsu_abort),
    .seq_txq_outcome(seq_txq_outcome),
    .seq_tx_abort(seq_tx_abort),
    .sfd_time(rx_seq_event.sfd_time),
    .ack_fields({rx_seq_event.ack.dsn, rx_seq_event.ack.dst_ext, rx_seq_event.ack.dst}),
    .tsch_tsu_tx_start(tsch_tsu_tx_start),
    .tsch_tsu_cca_abort(tsch_tsu_cca_abort),
    .radio_tsch_tx_start(radio_tsch_tx_start),
    .radio_tsch_cca_abort(radio_tsch_cca_abort),
    .tsch_radio_rx_on(tsch_radio_rx_on),
    .tsch_radio_tx_cca(tsch_radio_tx_cca),
    .next_valid(next_valid_q),
    .owner_busy(owner_q != OWNER_NONE),
    .owner_tsu(owner_q == OWNER_TSU),
    .started(started_q),
    .ack_prepared((state_q == SEQ_ACK_WAIT) || (state_q == SEQ_ACK_SEND)),
    .correcting(state_q == SEQ_RX_CORR)
);
