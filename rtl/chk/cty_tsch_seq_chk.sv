// TSCH slot sequencer checks

module cty_tsch_seq_chk
  import cty_tsch_pkg::*;
#(
    parameter int unsigned SFD_W = 27,
    parameter int unsigned ACK_FIELDS_W = DSN_W + 1 + EXT_ADDR_W + 1 + PHR_LEN_W
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            scan_active,
    input logic                            slot_seq_fire,
    input nt_t                             slot_seq_instant,
    // Only the strobes of the transfers and the frame bit of a plan are
    // checked
    /* verilator lint_off UNUSEDSIGNAL */
    input instant_req_t                    seq_slot_instant,
    input plan_t                           txq_seq_plan,
    input tx_req_t                         seq_tx_req,
    input outcome_t                        seq_txq_outcome,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            txq_seq_plan_valid,
    input logic                            txq_seq_tsu_abort,
    input logic                            seq_tx_abort,
    input logic         [       SFD_W-1:0] sfd_time,
    input logic         [ACK_FIELDS_W-1:0] event_fields,
    input logic         [ACK_FIELDS_W-1:0] ack_fields,
    input logic                            tsch_tsu_tx_start,
    input logic                            tsch_tsu_cca_abort,
    input logic                            radio_tsch_tx_start,
    input logic                            radio_tsch_cca_abort,
    input logic                            tsch_radio_rx_on,
    input logic                            tsch_radio_tx_cca,
    input logic                            next_valid,
    input logic                            owner_busy,
    input logic                            owner_tsu,
    input logic                            started,
    input logic                            ack_taken,
    input logic                            ack_held,
    input logic                            sfd_frozen,
    input logic                            correcting,
    input logic                            arming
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

  // Keep the ACK of the cell's frame as it was at the frame end
  // The DSN, destination and NACK that the TX source reads, and the PHR
  // length of the ACK instant, stay those of the cell's frame until its ACK
  // is sent or dropped, whatever frames come after it.
  a_ack_fields_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ack_taken |=> ack_fields == $past(
      event_fields
  ));

  a_ack_fields_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ack_held |=> !ack_held || $stable(
      ack_fields
  ));

  // Keep the SFD time of the cell's frame from its sfd event
  // The correction turns it once around and keeps the instant it reads.
  a_sfd_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sfd_frozen |=> $stable(
      sfd_time
  ));

  a_correction_inputs_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      correcting |=> (sfd_time == {$past(
      sfd_time[0]
  ), $past(
      sfd_time[SFD_W-1:1]
  )}) && (!correcting || $stable(
      slot_seq_instant
  )));

  // Note the SFD time before the correction turns it
  logic [SFD_W-1:0] sfd_before_q;

  always_ff @(posedge clk) begin
    if (!correcting) sfd_before_q <= sfd_time;
  end

  a_correction_restored :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $fell(
      correcting
  ) && arming |-> sfd_time == sfd_before_q);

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
    .sfd_time(sfd_q),
    .event_fields({
      rx_seq_event.ack.dsn,
      rx_seq_event.ack.dst_ext,
      rx_seq_event.ack.dst,
      rx_seq_event.ack.nack,
      rx_seq_event.phr_len
    }),
    .ack_fields({
      seq_tx_req.ack.dsn,
      seq_tx_req.ack.dst_ext,
      seq_tx_req.ack.dst,
      seq_tx_req.ack.nack,
      rx_seq_event.phr_len
    }),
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
    .ack_taken(ack_hold && !hold_q),
    .ack_held(hold_q),
    .sfd_frozen(((state_q == SEQ_RX_WINDOW) && rx_seq_event.sfd) || (state_q == SEQ_RX_FRAME) ||
                (state_q == SEQ_RX_ARM) || (state_q == SEQ_RX_LIMIT)),
    .correcting(state_q == SEQ_RX_CORR),
    .arming(state_q == SEQ_RX_ARM)
);
