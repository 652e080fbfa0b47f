// Clarity-TSU flood checker

module cty_flood_chk
  import cty_pkg::*;
#(
    parameter int unsigned SLOT_W    = 16,
    parameter int unsigned REFUSAL_W = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic          [EPOCH_W-1:0] flood_all_epoch,
    // The checker reads only some fields of these structs.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                        flood_timebase_root,
    input point_t                      flood_regress_point,
    input logic                        flood_txins_req_valid,
    input tx_req_t                     flood_txins_req,
    input logic                        txins_flood_req_ready,
    input tx_state_t                   txins_flood_state,
    input flood_status_t               flood_regs_status,
    input sync_rx_t                    stamp_flood_sync,
    input sync_state_t                 timebase_flood_state,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sequence and relay memory registers
    input logic [    SEQ_W-1:0] seq_q,
    input logic [    SEQ_W-1:0] sent_seq_q,
    input logic                 relay_known_q,
    input logic [NODE_ID_W-1:0] relay_root_q,
    input logic [    SEQ_W-1:0] relay_seq_q,
    input logic [REFUSAL_W-1:0] refusals_q,

    // Send slot registers
    input role_e              role_q,
    input logic               slot_valid_q,
    input logic               slot_fit_q,
    input logic               backoff_load,
    input logic  [SLOT_W-1:0] backoff_slots_q,

    // Classification of the received sync
    input logic sync_take,
    input logic sync_adopt
);

  // Qualify the properties with a sampled reset
  bit reset_seen;

  cty_chk_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // Disable the properties from a flop, because a disable on the reset net
  // itself counts as a synchronous use of an asynchronous reset.
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Track the frame in flight and the last completed one
  logic               taken_q;
  logic [EPOCH_W-1:0] taken_epoch_q;
  logic [  SEQ_W-1:0] taken_seq_q;
  logic               completed_q;
  logic [EPOCH_W-1:0] completed_epoch_q;
  logic [  SEQ_W-1:0] completed_seq_q;
  logic               repeat_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q           <= 1'b0;
      taken_epoch_q     <= '0;
      taken_seq_q       <= '0;
      completed_q       <= 1'b0;
      completed_epoch_q <= '0;
      completed_seq_q   <= '0;
    end else begin
      if (flood_txins_req_valid && txins_flood_req_ready) begin
        taken_q       <= 1'b1;
        taken_epoch_q <= flood_all_epoch;
        taken_seq_q   <= flood_txins_req.seq;
      end
      if (txins_flood_state.done && taken_q) begin
        completed_q       <= 1'b1;
        completed_epoch_q <= taken_epoch_q;
        completed_seq_q   <= taken_seq_q;
      end
    end
  end

  assign repeat_done = completed_q && (completed_epoch_q == taken_epoch_q)
      && (completed_seq_q == taken_seq_q);

  // Track whether the last frame ended in an abort, so a retry is known
  logic retry_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_due_q <= 1'b0;
    end else if (flood_txins_req_valid && txins_flood_req_ready) begin
      retry_due_q <= 1'b0;
    end else if (txins_flood_state.aborted) begin
      retry_due_q <= 1'b1;
    end else if (txins_flood_state.done || txins_flood_state.rejected) begin
      retry_due_q <= 1'b0;
    end
  end

  // Compare a relay request with the remembered one
  logic relay_take;
  logic relay_remembered;

  assign relay_take = flood_txins_req_valid && txins_flood_req_ready && !flood_timebase_root;
  assign relay_remembered = relay_known_q && (flood_txins_req.root == relay_root_q)
      && (flood_txins_req.seq == relay_seq_q);

  // Keep the checker's own copy of the last committed relay
  logic                        relay_seen_q;
  logic        [NODE_ID_W-1:0] relay_seen_root_q;
  logic        [    SEQ_W-1:0] relay_seen_seq_q;
  logic        [    SEQ_W-1:0] relay_seen_gap;
  logic                        relay_not_newer;
  logic        [    SEQ_W-1:0] sync_seen_gap;
  logic                        sync_refused;
  logic                        memory_cleared;
  int unsigned                 refused_in_row_q;
  int unsigned                 refused_now;
  int unsigned                 refused_before;
  logic        [  EPOCH_W-1:0] epoch_before_q;
  logic                        adopt_q;
  logic                        epoch_other_step;

  // Refuse a taken sync of the remembered root that is not newer
  assign sync_seen_gap = stamp_flood_sync.fields.seq - relay_seen_seq_q;
  assign sync_refused = sync_take && relay_seen_q
      && (stamp_flood_sync.fields.root == relay_seen_root_q)
      && (sync_seen_gap == '0 || sync_seen_gap[SEQ_W-1]);

  // Start the count again at every epoch step. An adoption steps the epoch in
  // its own cycle, and any other step shows as a new epoch in the next cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_before_q <= '0;
      adopt_q        <= 1'b0;
    end else begin
      epoch_before_q <= flood_all_epoch;
      adopt_q        <= sync_adopt;
    end
  end

  assign epoch_other_step = (flood_all_epoch != epoch_before_q) && !adopt_q;
  assign refused_now      = epoch_other_step ? 0 : refused_in_row_q;
  assign refused_before   = sync_adopt ? 0 : refused_now;
  assign memory_cleared   = sync_refused && !relay_take && (refused_before == 3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relay_seen_q      <= 1'b0;
      relay_seen_root_q <= '0;
      relay_seen_seq_q  <= '0;
    end else if (relay_take) begin
      relay_seen_q      <= 1'b1;
      relay_seen_root_q <= flood_txins_req.root;
      relay_seen_seq_q  <= flood_txins_req.seq;
    end else if (memory_cleared) begin
      relay_seen_q <= 1'b0;
    end
  end

  // Count refusals in a row within one epoch, and start again at four
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_in_row_q <= 0;
    end else if (relay_take || (sync_take && !sync_refused) || memory_cleared) begin
      refused_in_row_q <= 0;
    end else if (sync_refused) begin
      refused_in_row_q <= refused_before + 1;
    end else if (epoch_other_step) begin
      refused_in_row_q <= 0;
    end
  end

  assign relay_seen_gap = flood_txins_req.seq - relay_seen_seq_q;
  assign relay_not_newer = relay_seen_q && (flood_txins_req.root == relay_seen_root_q)
      && (relay_seen_gap == '0 || relay_seen_gap[SEQ_W-1]);

  // Keep both sequence registers from the cycle before a role change
  logic             root_before_q;
  logic [SEQ_W-1:0] seq_before_q;
  logic [SEQ_W-1:0] sent_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_before_q <= 1'b0;
      seq_before_q  <= '0;
      sent_before_q <= '0;
    end else begin
      root_before_q <= flood_timebase_root;
      seq_before_q  <= seq_q;
      sent_before_q <= sent_seq_q;
    end
  end

  // Serial distance of a new root sequence from both registers
  logic             root_entered;
  logic [SEQ_W-1:0] accepted_gap;
  logic [SEQ_W-1:0] sent_gap;
  logic [SEQ_W-1:0] register_gap;

  assign root_entered = flood_timebase_root && !root_before_q;
  assign accepted_gap = seq_q - seq_before_q;
  assign sent_gap = seq_q - sent_before_q;
  assign register_gap = seq_before_q - sent_before_q;

  // TX request handshake
  a_req_stable :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    flood_txins_req_valid && !txins_flood_req_ready
    |=> flood_txins_req_valid && $stable(
      flood_txins_req
  ));

  a_req_idle_in_reset :
  assert property (@(posedge clk) reset_seen && !out_of_reset_q |-> !flood_txins_req_valid);

  // One completed frame per epoch and sequence
  a_one_completion :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    txins_flood_state.done && taken_q |-> !repeat_done);

  // A remembered relay is committed again only as a retry
  a_one_relay_commit :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    relay_take && relay_remembered |-> retry_due_q);

  // The relay memory follows the checker's copy
  a_relay_memory :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    (relay_known_q == relay_seen_q) && (!relay_seen_q
    || ((relay_root_q == relay_seen_root_q) && (relay_seq_q == relay_seen_seq_q))));

  // The refusal count follows the checker's count
  a_refusal_count :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    refused_now == 32'(refusals_q));

  // A relay of the last committed root is newer, or the retry of that relay
  a_relay_seq_newer :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    relay_take && relay_not_newer |-> retry_due_q && (relay_seen_gap == '0));

  // A new root continues after both sequence registers. Registers exactly half
  // the sequence space apart have no newer one, so that case is left out.
  a_root_seq_newer :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    root_entered && (register_gap != SEQ_W'(1 << (SEQ_W - 1)))
    |-> (accepted_gap != '0) && !accepted_gap[SEQ_W-1] && (sent_gap != '0) && !sent_gap[SEQ_W-1]);

  // Points carry the current epoch
  a_point_epoch :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    flood_regress_point.valid |-> flood_regress_point.epoch == flood_all_epoch);

  // A point follows its taken sync and carries that sync's epoch
  logic               take_q;
  logic [EPOCH_W-1:0] take_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q       <= 1'b0;
      take_epoch_q <= '0;
    end else begin
      take_q       <= sync_take;
      take_epoch_q <= sync_adopt ? flood_all_epoch + 1'b1 : flood_all_epoch;
    end
  end

  a_point_take_epoch :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    flood_regress_point.valid |-> take_q && flood_regress_point.epoch == take_epoch_q);

  // The point time is read from the held sync fields
  a_point_time_held :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    flood_regress_point.valid |-> $stable(
      stamp_flood_sync.fields.time_field
  ));

  // Relay release
  a_relay_backoff_waits_fit :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    (role_q == ROLE_FOLLOWER) && slot_valid_q && !slot_fit_q && !backoff_load
    |=> $stable(
      backoff_slots_q
  ));

  a_relay_offer_after_fit :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen) $rose(
      flood_txins_req_valid
  ) && !flood_timebase_root |-> slot_fit_q && timebase_flood_state.in_sync);

  // Roles
  a_role_legal :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    flood_regs_status.role inside {ROLE_UNSYNCED, ROLE_FOLLOWER, ROLE_ROOT});

  a_root_flag :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    flood_timebase_root == (flood_regs_status.role == ROLE_ROOT));

  a_root_hop :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    flood_timebase_root |-> flood_regs_status.hop == '0);

  // Coverage of the send paths
  c_abort_then_take :
  cover property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    txins_flood_state.aborted ##[1:$] flood_txins_req_valid && txins_flood_req_ready);

  c_request_waits :
  cover property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    flood_txins_req_valid && !txins_flood_req_ready);

  c_memory_cleared :
  cover property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen) memory_cleared);

  c_count_restarted :
  cover property (@(posedge clk) disable iff (!out_of_reset_q || !reset_seen)
    (sync_adopt || epoch_other_step) && (refused_in_row_q != 0));

endmodule

bind cty_flood cty_flood_chk #(
    .SLOT_W   (SLOT_W),
    .REFUSAL_W(REFUSAL_W)
) u_flood_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .flood_all_epoch      (flood_all_epoch),
    .flood_timebase_root  (flood_timebase_root),
    .flood_regress_point  (flood_regress_point),
    .flood_txins_req_valid(flood_txins_req_valid),
    .flood_txins_req      (flood_txins_req),
    .txins_flood_req_ready(txins_flood_req_ready),
    .txins_flood_state    (txins_flood_state),
    .flood_regs_status    (flood_regs_status),
    .stamp_flood_sync     (stamp_flood_sync),
    .seq_q                (seq_q),
    .sent_seq_q           (sent_seq_q),
    .relay_known_q        (relay_known_q),
    .relay_root_q         (relay_root_q),
    .relay_seq_q          (relay_seq_q),
    .refusals_q           (refusals_q),
    .timebase_flood_state (timebase_flood_state),
    .role_q               (role_q),
    .slot_valid_q         (slot_valid_q),
    .slot_fit_q           (slot_fit_q),
    .backoff_load         (backoff_load),
    .backoff_slots_q      (backoff_slots_q),
    .sync_take            (sync_take),
    .sync_adopt           (sync_adopt)
);
