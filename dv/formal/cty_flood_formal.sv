// Flood formal harness

module cty_flood_formal
  import cty_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       regs_flood_enable,
    input flood_cfg_t regs_flood_cfg,

    input sync_rx_t    stamp_flood_sync,
    input fit_event_t  regress_flood_fit,
    input fit_event_t  timebase_flood_fit,
    input sync_state_t timebase_flood_state,
    input logic        txins_flood_req_ready,
    input tx_state_t   txins_flood_state,

    input logic [NODE_ID_W-1:0] watch_root,
    input logic [    SEQ_W-1:0] watch_seq
);

  logic          [EPOCH_W-1:0] flood_all_epoch;
  logic                        flood_timebase_root;
  logic                        flood_timebase_new_epoch;
  point_t                      flood_regress_point;
  logic                        flood_txins_req_valid;
  tx_req_t                     flood_txins_req;
  flood_status_t               flood_regs_status;
  flood_events_t               flood_regs_events;

  cty_flood u_flood (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_flood_enable       (regs_flood_enable),
      .regs_flood_cfg          (regs_flood_cfg),
      .stamp_flood_sync        (stamp_flood_sync),
      .flood_all_epoch         (flood_all_epoch),
      .flood_timebase_root     (flood_timebase_root),
      .flood_timebase_new_epoch(flood_timebase_new_epoch),
      .flood_regress_point     (flood_regress_point),
      .regress_flood_fit       (regress_flood_fit),
      .timebase_flood_fit      (timebase_flood_fit),
      .timebase_flood_state    (timebase_flood_state),
      .flood_txins_req_valid   (flood_txins_req_valid),
      .flood_txins_req         (flood_txins_req),
      .txins_flood_req_ready   (txins_flood_req_ready),
      .txins_flood_state       (txins_flood_state),
      .flood_regs_status       (flood_regs_status),
      .flood_regs_events       (flood_regs_events)
  );

  logic                       init_q = 1'b1;
  logic       [NODE_ID_W-1:0] watch_root_q;
  logic       [    SEQ_W-1:0] watch_seq_q;
  logic                       taken;
  logic                       relay_commit;
  logic                       watch_req;
  logic                       watch_copy;
  logic                       flight_q;
  logic                       retry_due_q;
  logic                       last_watch_q;
  logic                       last_relay_q;
  logic                       relayed_q;
  logic                       relayed;
  logic                       gone_q;
  logic                       taken_sync_q;
  logic       [  EPOCH_W-1:0] taken_epoch_q;
  logic                       enable_q;
  flood_cfg_t                 cfg_q;
  logic       [    SEQ_W-1:0] window;
  logic       [    SEQ_W-1:0] memory_gap;

  assign taken = flood_txins_req_valid && txins_flood_req_ready;
  assign relay_commit = taken && !flood_timebase_root;
  assign watch_req = (flood_txins_req.root == watch_root) && (flood_txins_req.seq == watch_seq);
  assign relayed = relayed_q || (relay_commit && watch_req);
  assign window = stamp_flood_sync.fields.seq - watch_seq + SEQ_W'(1 << (SEQ_W - 2));
  assign memory_gap = u_flood.relay_seq_q - watch_seq;
  assign watch_copy   = stamp_flood_sync.valid && (stamp_flood_sync.fields.root == watch_root) &&
      (stamp_flood_sync.fields.seq == watch_seq);

  // Follow the frame in flight and how the last one ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q     <= 1'b0;
      retry_due_q  <= 1'b0;
      last_watch_q <= 1'b0;
      last_relay_q <= 1'b0;
    end else if (taken) begin
      last_relay_q <= relay_commit;
      flight_q     <= 1'b1;
      retry_due_q  <= 1'b0;
      last_watch_q <= relay_commit && watch_req;
    end else if (txins_flood_state.done || txins_flood_state.aborted ||
                 txins_flood_state.rejected) begin
      flight_q    <= 1'b0;
      retry_due_q <= txins_flood_state.aborted;
    end
  end

  // Remember a relay of the watched root and sequence, and when its copies are over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relayed_q <= 1'b0;
      gone_q    <= 1'b0;
    end else begin
      if (relay_commit && watch_req) relayed_q <= 1'b1;
      if (relayed && (!regs_flood_enable ||
                        (u_flood.epoch_step && !u_flood.sync_adopt && !u_flood.promote_ready)))
        gone_q <= 1'b1;
    end
  end

  // Model the relay memory and its refusal count, which every epoch step starts again
  logic                 memory_known_q;
  logic [NODE_ID_W-1:0] memory_root_q;
  logic [    SEQ_W-1:0] memory_seq_q;
  logic [          1:0] memory_refusals_q;
  logic [          1:0] memory_refusals;
  logic [    SEQ_W-1:0] sync_gap;
  logic                 sync_refused;

  assign sync_gap = stamp_flood_sync.fields.seq - memory_seq_q;
  assign sync_refused = u_flood.sync_take && memory_known_q &&
      (stamp_flood_sync.fields.root == memory_root_q) && ((sync_gap == '0) || sync_gap[SEQ_W-1]);
  assign memory_refusals = u_flood.epoch_step ? 2'd0 : memory_refusals_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory_known_q    <= 1'b0;
      memory_root_q     <= '0;
      memory_seq_q      <= '0;
      memory_refusals_q <= '0;
    end else if (relay_commit) begin
      memory_known_q    <= 1'b1;
      memory_root_q     <= flood_txins_req.root;
      memory_seq_q      <= flood_txins_req.seq;
      memory_refusals_q <= '0;
    end else if (sync_refused) begin
      if (memory_refusals == 2'd3) memory_known_q <= 1'b0;
      memory_refusals_q <= memory_refusals + 1'b1;
    end else if (u_flood.sync_take || u_flood.epoch_step) begin
      memory_refusals_q <= '0;
    end
  end

  // Note the epoch of the sync behind the next point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_sync_q  <= 1'b0;
      taken_epoch_q <= '0;
    end else begin
      taken_sync_q  <= u_flood.sync_take;
      taken_epoch_q <= u_flood.sync_adopt ? flood_all_epoch + 1'b1 : flood_all_epoch;
    end
  end

  always_ff @(posedge clk) begin
    init_q       <= 1'b0;
    enable_q     <= regs_flood_enable;
    cfg_q        <= regs_flood_cfg;
    watch_root_q <= watch_root;
    watch_seq_q  <= watch_seq;
  end

  // Start in reset, keep the watched pair, and take and end every frame once
  always_comb begin
    if (init_q) assume (!rst_n);
    if (!init_q) assume ((watch_root == watch_root_q) && (watch_seq == watch_seq_q));
    if (txins_flood_state.done || txins_flood_state.aborted || txins_flood_state.rejected)
      assume (flight_q && !taken);
    assume ($countones(
        {txins_flood_state.done, txins_flood_state.aborted, txins_flood_state.rejected}
    ) <= 1);
    if (flood_txins_req_valid && !flight_q) assume (txins_flood_req_ready);
    if (!init_q && enable_q && regs_flood_enable) assume (regs_flood_cfg == cfg_q);

    // Late copies end within ROOT_TIMEOUT, and the watched root's sequence
    // moves less than a quarter of the sequence space while it is remembered.
    if (gone_q) assume (!watch_copy);
    if (relayed && stamp_flood_sync.valid && (stamp_flood_sync.fields.root == watch_root))
      assume (window < SEQ_W'(1 << (SEQ_W - 1)));
  end

  // Check the relays and the points
  always_comb begin
    if (rst_n && !init_q) begin
      if (relay_commit && watch_req) assert (!relayed_q || (retry_due_q && last_watch_q));
      assert (u_flood.relay_known_q == memory_known_q);
      if (memory_known_q)
        assert ((u_flood.relay_root_q == memory_root_q) && (u_flood.relay_seq_q == memory_seq_q));
      if (flood_regress_point.valid) begin
        assert (taken_sync_q);
        assert (flood_regress_point.epoch == flood_all_epoch);
        assert (flood_regress_point.epoch == taken_epoch_q);
      end
    end
  end

  // Hold the invariants that make the check inductive
  always_comb begin
    if (rst_n && !init_q) begin
      assert (flood_regs_status.role != 2'd3);
      assert (flight_q == u_flood.flight_q);
      assert (u_flood.refusals_q == memory_refusals_q);
      if (flood_regs_status.role != ROLE_UNSYNCED) assert (u_flood.enable_q);
      if ((flood_regs_status.role == ROLE_FOLLOWER) && regs_flood_enable)
        assert (u_flood.root_id_q != regs_flood_cfg.node_id);
      if (u_flood.slot_valid_q || u_flood.retry_ok_q)
        assert (flood_regs_status.role != ROLE_UNSYNCED);

      // Relay slot against the relay memory
      if (u_flood.slot_valid_q && (flood_regs_status.role != ROLE_ROOT) && u_flood.relay_known_q &&
          (u_flood.root_id_q == u_flood.relay_root_q))
        assert (u_flood.newer(
            u_flood.seq_q, u_flood.relay_seq_q
        ) || (!u_flood.flight_q && (u_flood.retries_q != '0) &&
              (u_flood.seq_q == u_flood.relay_seq_q)));
      if (u_flood.retry_ok_q) begin
        assert (u_flood.flight_q && (last_relay_q == (flood_regs_status.role != ROLE_ROOT)));
        if (last_relay_q)
          assert ((u_flood.root_id_q == u_flood.relay_root_q) &&
                  (u_flood.seq_q == u_flood.relay_seq_q));
      end
      if (last_relay_q)
        assert (last_watch_q == ((u_flood.relay_root_q == watch_root) &&
                                 (u_flood.relay_seq_q == watch_seq)));

      // Watched relay against the relay memory
      if (relayed_q && !gone_q && (u_flood.root_id_q == watch_root))
        assert (u_flood.relay_known_q);
      if (relayed_q && u_flood.slot_valid_q && (flood_regs_status.role != ROLE_ROOT) &&
          (u_flood.root_id_q == watch_root) && (u_flood.seq_q == watch_seq))
        assert ((u_flood.retries_q != '0) && retry_due_q && last_watch_q && !flight_q);
      if (relayed_q && !gone_q && regs_flood_enable) begin
        assert (flood_regs_status.role != ROLE_UNSYNCED);
        assert (u_flood.root_id_q <= watch_root);
        assert (regs_flood_cfg.node_id != watch_root);
        if (u_flood.relay_root_q == watch_root)
          assert (memory_gap < SEQ_W'(1 << (SEQ_W - 2)));
          else assert (u_flood.relay_root_q < watch_root);
        if (flood_regs_status.role == ROLE_ROOT)
          assert (u_flood.root_id_q == regs_flood_cfg.node_id);
        if (u_flood.root_id_q == watch_root) begin
          assert (u_flood.relay_root_q == watch_root);
          assert (SEQ_W'(u_flood.seq_q - watch_seq) < SEQ_W'(1 << (SEQ_W - 2)));
          assert (SEQ_W'(u_flood.seq_q - u_flood.relay_seq_q) < SEQ_W'(1 << (SEQ_W - 2)));
        end
      end
    end
  end

endmodule
