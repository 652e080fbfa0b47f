// TSCH RX checks

module cty_tsch_rx_chk
  import cty_tsch_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             radio_tsch_sfd,
    input logic                             tsu_tsch_sync_frame,
    input logic            [NUM_RX_BUF-1:0] regs_rx_release,
    // The checks read only some fields of the transfers
    /* verilator lint_off UNUSEDSIGNAL */
    input rx_event_t                        rx_seq_event,
    input dup_query_t                       rx_txq_dup_query,
    input dup_answer_t                      txq_rx_dup_answer,
    input dup_record_t                      rx_txq_dup_record,
    input ram_req_t                         rx_mem_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             mem_rx_grant,
    input logic            [NUM_RX_BUF-1:0] rx_regs_full,
    input rx_regs_events_t                  rx_regs_events
);

  localparam logic [RAM_ADDR_W-1:0] FIRST_WORD = RAM_ADDR_W'(RX_BUF_BASE);
  localparam logic [RAM_ADDR_W-1:0] LAST_WORD = RAM_ADDR_W'(RX_META_BASE + RX_META_WORDS * NUM_RX_BUF - 1);

  // Qualify the properties with a sampled reset
  bit reset_seen;

  cty_chk_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // Track the frame between its sfd and end_frame events
  logic frame_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frame_open_q <= 1'b0;
    else if (rx_seq_event.sfd) frame_open_q <= 1'b1;
    else if (rx_seq_event.end_frame) frame_open_q <= 1'b0;
  end

  // The reset properties sample the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // Stay quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |->
      !rx_mem_req.valid && !rx_seq_event.sfd && !rx_seq_event.end_frame &&
      !rx_txq_dup_query.valid && !rx_txq_dup_record.valid && (rx_regs_events == '0));

  a_reset_free :
  assert property (@(posedge clk) reset_seen && !rst_n |-> rx_regs_full == '0);

  // Space the SFDs as the radio contract allows
  a_sfd_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) radio_tsch_sfd |=> !radio_tsch_sfd);

  // Write the RX area only, granted in the cycle of the request
  a_ram_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_mem_req.valid |-> rx_mem_req.write && mem_rx_grant);

  a_ram_area :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_mem_req.valid |-> (rx_mem_req.addr >= FIRST_WORD) && (rx_mem_req.addr <= LAST_WORD));

  // Leave three idle cycles after each request
  a_ram_gap_1 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rx_mem_req.valid |=> !rx_mem_req.valid);

  a_ram_gap_2 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rx_mem_req.valid |-> ##2 !rx_mem_req.valid);

  a_ram_gap_3 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rx_mem_req.valid |-> ##3 !rx_mem_req.valid);

  // Pair every end_frame with an earlier sfd
  a_end_after_sfd :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rx_seq_event.end_frame |-> frame_open_q);

  a_sfd_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_seq_event.sfd && !rx_seq_event.end_frame |-> !frame_open_q);

  // Tie the ACK fields to a good frame end
  a_ack_needed_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_seq_event.ack_needed |-> rx_seq_event.end_frame && rx_seq_event.good && !rx_seq_event.ack_frame);

  a_ack_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_seq_event.ack_frame |-> rx_seq_event.end_frame && rx_seq_event.good);

  a_nack_needed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_seq_event.ack.nack |-> rx_seq_event.ack_needed);

  a_good_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_seq_event.good |-> rx_seq_event.end_frame);

  a_corr_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rx_seq_event.ack.corr_ticks == '0);

  // Query at most twice per frame and record only a known sender
  a_query_pair :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_txq_dup_query.valid ##1 rx_txq_dup_query.valid |=> !rx_txq_dup_query.valid);

  a_record_query :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_txq_dup_record.valid |->
      rx_txq_dup_query.valid && txq_rx_dup_answer.known && !tsu_tsch_sync_frame &&
      (rx_txq_dup_record.dsn == rx_txq_dup_query.dsn));

  a_record_not_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_txq_dup_record.valid |-> !txq_rx_dup_answer.duplicate);

  // Fill one buffer per ready event
  a_ready_fills :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_regs_events.rx_ready |-> $onehot(
      rx_regs_full & ~$past(rx_regs_full)
  ));

  a_fill_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (rx_regs_full & ~$past(
      rx_regs_full
  )) != '0 |-> rx_regs_events.rx_ready);

  // Free a buffer only on its release
  a_release_frees :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ($past(
      rx_regs_full
  ) & ~rx_regs_full) == $past(
      rx_regs_full & regs_rx_release
  ));

  // Count a dropped frame once
  a_drop_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(rx_regs_events.rx_drop && rx_regs_events.rx_overflow));

endmodule

bind cty_tsch_rx cty_tsch_rx_chk u_cty_tsch_rx_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .radio_tsch_sfd     (radio_tsch_sfd),
    .tsu_tsch_sync_frame(tsu_tsch_sync_frame),
    .regs_rx_release    (regs_rx_release),
    .rx_seq_event       (rx_seq_event),
    .rx_txq_dup_query   (rx_txq_dup_query),
    .txq_rx_dup_answer  (txq_rx_dup_answer),
    .rx_txq_dup_record  (rx_txq_dup_record),
    .rx_mem_req         (rx_mem_req),
    .mem_rx_grant       (mem_rx_grant),
    .rx_regs_full       (rx_regs_full),
    .rx_regs_events     (rx_regs_events)
);
