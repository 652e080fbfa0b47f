// Stamp queue checks

module cty_stamp_chk
  import cty_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         regs_stamp_enable,
    input logic                         rx_take,
    input logic                         tx_allocate,
    input logic                         abort_take,
    input logic                         verdict_take,
    input logic                         txins_done,
    input logic                         tx_deferred,
    input logic       [QUEUE_DEPTH-1:0] pending_mask,
    input logic       [QUEUE_DEPTH-1:0] pending_tx_mask,
    input logic       [QUEUE_DEPTH-1:0] verdict_hit,
    input logic       [QUEUE_DEPTH-1:0] head_select,
    input logic       [QUEUE_DEPTH-1:0] rx_select,
    input logic       [QUEUE_DEPTH-1:0] tx_select,
    input logic       [QUEUE_DEPTH-1:0] rx_write_select,
    input logic       [QUEUE_DEPTH-1:0] stamp_write,
    input logic       [      TAG_W-1:0] entry_tag_q      [QUEUE_DEPTH],
    input stamp_t                       entry_stamp_q    [QUEUE_DEPTH],
    input local_t                       local_time,
    input logic       [    PHASE_W-1:0] sfd_phase,
    input stamp_cfg_t                   cfg,
    input logic                         sync_valid,
    input logic                         sync_found,
    input stamp_t                       sync_stamp,
    input logic                         head_valid,
    input stamp_t                       head_stamp
);

  // Qualify the properties with a sampled reset
  bit reset_seen;

  cty_chk_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  logic   [QUEUE_DEPTH-1:0]            released;
  stamp_t                              sfd_stamp_q;
  stamp_t [QUEUE_DEPTH-1:0]            expected_q;
  logic   [QUEUE_DEPTH-1:0]            written_q;
  stamp_t                              head_expected;
  stamp_t                              verdict_expected;
  stamp_t                              verdict_expected_q;
  logic                                verdict_written_q;
  logic   [QUEUE_DEPTH-1:0][TAG_W-1:0] tags;
  stamp_t [QUEUE_DEPTH-1:0]            stamps;

  // Collect the legal ways out of pending
  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      released[i] = !regs_stamp_enable || (verdict_take && verdict_hit[i]) ||
          (pending_tx_mask[i] && (abort_take || txins_done));
      tags[i] = entry_tag_q[i];
      stamps[i] = entry_stamp_q[i];
    end
  end

  // Model the corrected stamp of every entry from the SFD or tx_start cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfd_stamp_q        <= '0;
      expected_q         <= '0;
      written_q          <= '0;
      verdict_expected_q <= '0;
      verdict_written_q  <= 1'b0;
    end else begin
      if (rx_take) begin
        sfd_stamp_q <= {local_time, PHASE_W'(0)} - STAMP_W'(sfd_phase) - STAMP_W'(cfg.rx_latency);
      end
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (rx_select[i] || tx_select[i]) written_q[i] <= 1'b0;
        if (tx_select[i]) expected_q[i] <= {local_time, PHASE_W'(0)} + STAMP_W'(cfg.tx_latency);
        if (rx_write_select[i]) expected_q[i] <= sfd_stamp_q;
        if (stamp_write[i]) written_q[i] <= 1'b1;
      end
      verdict_expected_q <= verdict_expected;
      verdict_written_q  <= (verdict_hit & ~written_q) == '0;
    end
  end

  // Select the model stamps of the head and of the verdict's entry
  always_comb begin
    head_expected = '0;
    verdict_expected = '0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (head_select[i]) head_expected = head_expected | expected_q[i];
      if (verdict_hit[i]) verdict_expected = verdict_expected | expected_q[i];
    end
  end

  // The properties are disabled by the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // Bound the pending entries
  a_rx_pending_max :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $countones(
      pending_mask & ~pending_tx_mask
  ) <= 2);

  a_tx_pending_max :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $countones(
      pending_tx_mask
  ) <= 1);

  // Find an entry for every allocation
  a_rx_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rx_take |-> $onehot(
      rx_select
  ));

  a_tx_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tx_allocate |-> $onehot(
      tx_select
  ));

  a_alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (rx_select & tx_select) == '0);

  // Write the RX stamp into its own pending entry, one entry per cycle
  a_rx_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_stamp_enable |-> (rx_write_select & ~(pending_mask & ~pending_tx_mask)) == '0);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(stamp_write));

  a_alloc_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ((rx_select | tx_select) & pending_mask & ~released) == '0);

  // Match every verdict to one pending entry
  a_verdict_found :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) verdict_take |-> $onehot(
      verdict_hit
  ));

  a_head_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(head_select));

  // Keep a pending entry until its frame ends
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    a_pending_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        pending_mask[i] && !released[i] |=>
        pending_mask[i] && $stable(
        tags[i]
    ));

    a_rx_stamp_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        pending_mask[i] && !pending_tx_mask[i] && !released[i] && !rx_write_select[i] |=> $stable(
        stamps[i]
    ));
  end

  // Hand out corrected stamps only, to the host at the head and to flood with the verdict
  a_head_corrected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_valid |-> (head_select & ~written_q) == '0 && head_stamp == head_expected);

  a_verdict_corrected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      verdict_take |-> (verdict_hit & ~written_q) == '0);

  a_flood_corrected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sync_valid && sync_found |-> verdict_written_q && sync_stamp == verdict_expected_q);

  // Write a waiting TX stamp before its entry can become the head
  a_tx_written_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(tx_deferred && txins_done));

endmodule

bind cty_stamp cty_stamp_chk u_cty_stamp_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_stamp_enable(regs_stamp_enable),
    .rx_take          (rx_take),
    .tx_allocate      (tx_allocate),
    .abort_take       (abort_take),
    .verdict_take     (verdict_take),
    .txins_done       (txins_stamp_state.done),
    .tx_deferred      (tx_deferred_q),
    .pending_mask     (pending_mask),
    .pending_tx_mask  (pending_tx_mask),
    .verdict_hit      (verdict_hit),
    .head_select      (head_select),
    .rx_select        (rx_select),
    .tx_select        (tx_select),
    .rx_write_select  (rx_write_select_q),
    .stamp_write      (stamp_write),
    .entry_tag_q      (entry_tag_q),
    .entry_stamp_q    (entry_stamp_q),
    .local_time       (timebase_stamp_local),
    .sfd_phase        (radio_stamp_phase),
    .cfg              (regs_stamp_cfg),
    .sync_valid       (stamp_flood_sync.valid),
    .sync_found       (stamp_flood_sync.stamp_found),
    .sync_stamp       (stamp_flood_sync.stamp),
    .head_valid       (stamp_regs_head.valid),
    .head_stamp       (stamp_regs_head.stamp)
);
