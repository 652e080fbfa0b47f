// TX queue checks

module cty_tsch_txq_chk
  import cty_tsch_pkg::*;
#(
    parameter int unsigned PAIRS = NUM_DESC * (NUM_DESC - 1) / 2
) (
    input logic                        clk,
    input logic                        rst_n,
    // Only the fields that the properties need are read
    /* verilator lint_off UNUSEDSIGNAL */
    input txq_cfg_t                    regs_txq_cfg,
    input desc_cmd_t                   regs_txq_desc_cmd,
    input nbr_cmd_t                    regs_txq_nbr_cmd,
    input lfsr_seed_t                  regs_txq_seed,
    input slot_state_t                 slot_all_state,
    input slot_events_t                slot_all_events,
    input cell_t                       sched_txq_cell,
    input plan_t                       txq_seq_plan,
    input outcome_t                    seq_txq_outcome,
    input dup_query_t                  rx_txq_dup_query,
    input desc_t        [NUM_DESC-1:0] txq_all_desc,
    input nbr_t         [ NUM_NBR-1:0] txq_regs_nbr,
    input nbr_t                        txq_regs_nbr_any,
    /* verilator lint_on UNUSEDSIGNAL */
    input txq_offer_t                  txq_sched_offer,
    input logic                        txq_seq_plan_valid,
    input logic                        txq_seq_tsu_abort,
    input dup_answer_t                 txq_rx_dup_answer,
    input logic         [NUM_DESC-1:0] txq_regs_tx_done,
    input logic                        txq_regs_desc_refused,
    input logic         [   PAIRS-1:0] age,
    input logic         [NUM_DESC-1:0] lock,
    input logic                        queue_accept,
    input logic                        free_accept,
    input logic         [  LFSR_W-1:0] lfsr,
    input logic                        lfsr_draw,
    input logic         [   NUM_NBR:0] backoff_en,
    input logic         [   NUM_NBR:0] countdown,
    input logic                        tsu_waiting,
    input logic         [WINDOW_W-1:0] tsu_window,
    input logic         [  HOLD_W-1:0] tsu_hold
);

  localparam int unsigned QUEUES = NUM_NBR + 1;
  localparam int unsigned STAMP_W = 32;

  // Qualify the properties with a sampled reset
  bit reset_seen;

  cty_chk_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  function automatic int pair(int i, int j);
    return i * (2 * NUM_DESC - i - 1) / 2 + (j - i - 1);
  endfunction

  function automatic logic older(int i, int j, logic [PAIRS-1:0] order);
    if (i < j) return order[pair(i, j)];
    return !order[pair(j, i)];
  endfunction

  function automatic logic [3:0] limit(logic [BE_W-1:0] value);
    return (value > 4'd7) ? 4'd7 : value;
  endfunction

  logic [NUM_DESC-1:0] locked;
  logic [NUM_DESC-1:0] in_queue;
  logic [NUM_DESC-1:0] out_here;
  logic [  QUEUES-1:0] offer_expected;
  logic [  QUEUES-1:0] queued;
  logic [    BE_W-1:0] be             [QUEUES];
  logic [WINDOW_W-1:0] window         [QUEUES];
  logic [         2:0] locked_count;
  logic                plan_desc;
  logic [    BE_W-1:0] min_be;
  logic [    BE_W-1:0] max_be;

  always_comb begin
    for (int d = 0; d < NUM_DESC; d++) begin
      locked[d] = txq_all_desc[d].state == DESC_LOCKED;
      in_queue[d] = locked[d] || (txq_all_desc[d].state == DESC_QUEUED);
      out_here[d] = seq_txq_outcome.valid && !seq_txq_outcome.tsu &&
          (seq_txq_outcome.desc == DESC_IDX_W'(d));
    end
    for (int n = 0; n < NUM_NBR; n++) begin
      be[n] = txq_regs_nbr[n].be;
      window[n] = txq_regs_nbr[n].window;
    end
    be[NUM_NBR] = txq_regs_nbr_any.be;
    window[NUM_NBR] = txq_regs_nbr_any.window;
    offer_expected = '0;
    queued = '0;
    for (int d = 0; d < NUM_DESC; d++) begin
      if ((txq_all_desc[d].state == DESC_QUEUED) && (txq_all_desc[d].neighbor == NBR_ANY))
        queued[NUM_NBR] = 1'b1;
      else if (txq_all_desc[d].state == DESC_QUEUED)
        queued[{1'b0, txq_all_desc[d].neighbor[NBR_W-2:0]}] = 1'b1;
    end
    for (int d = 0; d < NUM_DESC; d++) begin
      logic head;
      head = txq_all_desc[d].state == DESC_QUEUED;
      for (int e = 0; e < NUM_DESC; e++) begin
        if ((e != d) && in_queue[e] && (txq_all_desc[e].neighbor == txq_all_desc[d].neighbor) &&
            older(
                e, d, age
            ))
          head = 1'b0;
      end
      if (head && (txq_all_desc[d].neighbor == NBR_ANY)) offer_expected[NUM_NBR] = 1'b1;
      else if (head) offer_expected[{1'b0, txq_all_desc[d].neighbor[NBR_W-2:0]}] = 1'b1;
    end
    locked_count = '0;
    for (int d = 0; d < NUM_DESC; d++) locked_count = locked_count + 3'(locked[d]);
    plan_desc = txq_seq_plan_valid && txq_seq_plan.frame && !txq_seq_plan.tsu;
    min_be = limit(regs_txq_cfg.min_be);
    max_be = limit(regs_txq_cfg.max_be);
  end

  // Count the planned descriptors still owed an outcome
  logic [2:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= '0;
    else open_q <= open_q + 3'(plan_desc) - 3'(out_here != '0);
  end

  // Stamp every accepted QUEUE, and keep the queue membership apart
  logic [ STAMP_W-1:0] count_q;
  logic [ STAMP_W-1:0] stamp_q  [NUM_DESC];
  logic [NUM_DESC-1:0] member_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      member_q <= '0;
      for (int d = 0; d < NUM_DESC; d++) stamp_q[d] <= '0;
    end else begin
      if (queue_accept) begin
        count_q <= count_q + 1'b1;
        stamp_q[regs_txq_desc_cmd.desc] <= count_q;
        member_q[regs_txq_desc_cmd.desc] <= 1'b1;
      end
      if (free_accept) member_q[regs_txq_desc_cmd.desc] <= 1'b0;
      for (int d = 0; d < NUM_DESC; d++) begin
        if (txq_regs_tx_done[d]) member_q[d] <= 1'b0;
      end
    end
  end

  // Keep the decisions of the previous cycle
  // The properties read these flops rather than $past of combinational
  // terms, because a sampled value must not see the flops of its own edge.
  logic                prefetch_q;
  logic                grant_ok_q;
  logic                waiting_q;
  logic [    BE_W-1:0] sync_be_q;
  logic [    BE_W-1:0] min_be_q;
  logic [    BE_W-1:0] max_be_q;
  logic [NUM_DESC-1:0] lock_q;
  logic [NUM_DESC-1:0] queue_q;
  logic [NUM_DESC-1:0] free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_q <= 1'b0;
      grant_ok_q <= 1'b0;
      waiting_q  <= 1'b0;
      sync_be_q  <= '0;
      min_be_q   <= '0;
      max_be_q   <= '0;
      lock_q     <= '0;
      queue_q    <= '0;
      free_q     <= '0;
    end else begin
      prefetch_q <= slot_all_events.prefetch;
      grant_ok_q <= slot_all_events.prefetch && tsu_waiting && (tsu_window == '0) &&
          sched_txq_cell.valid && sched_txq_cell.tx && sched_txq_cell.sync;
      waiting_q <= tsu_waiting;
      sync_be_q <= limit(regs_txq_cfg.sync_be);
      min_be_q <= min_be;
      max_be_q <= max_be;
      lock_q <= lock;
      for (int d = 0; d < NUM_DESC; d++) begin
        queue_q[d] <= queue_accept && (regs_txq_desc_cmd.desc == DESC_IDX_W'(d));
        free_q[d]  <= free_accept && (regs_txq_desc_cmd.desc == DESC_IDX_W'(d));
      end
    end
  end

  // The reset properties sample the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // Stay quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |->
      !txq_seq_plan_valid && !txq_seq_tsu_abort && (txq_regs_tx_done == '0) &&
      !txq_regs_desc_refused);

  // Present the plan in the cycle after the prefetch
  a_plan_after_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) txq_seq_plan_valid == prefetch_q);

  // Lock at most one head, and only in a prefetch cycle
  a_lock_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(lock));

  a_lock_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (lock != '0) |-> slot_all_events.prefetch && sched_txq_cell.valid && sched_txq_cell.tx);

  // Name the locked descriptor in the plan
  a_plan_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_desc |-> locked[txq_seq_plan.desc]);

  // Give one outcome per LOCKED descriptor and none to others
  a_outcome_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (out_here != '0) |-> locked[seq_txq_outcome.desc]);

  a_locked_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      locked_count == open_q + 3'(plan_desc));

  // Grant the TSU frame only from a waiting frame with window 0
  a_tsu_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      txq_seq_plan_valid && txq_seq_plan.tsu |-> grant_ok_q);

  a_tsu_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      txq_sched_offer.tsu_eligible |-> tsu_waiting && (tsu_window == '0));

  a_tsu_waits_running :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tsu_waiting |-> slot_all_state.running);

  a_tsu_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tsu_waiting && $changed(
      tsu_hold
  ) && $stable(
      regs_txq_cfg.sync_hold_max
  ) |-> (tsu_hold < regs_txq_cfg.sync_hold_max) || (tsu_hold == '0));

  // Count the TSU window down in a prefetch with a SYNC TX candidate only
  a_tsu_window_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tsu_waiting && slot_all_events.prefetch && !sched_txq_cell.sync_candidate |=>
      !tsu_waiting || $stable(
      tsu_window
  ));

  a_tsu_window_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tsu_waiting && slot_all_events.prefetch && sched_txq_cell.sync_candidate &&
      (tsu_window != '0) |=> !tsu_waiting || (tsu_window == $past(
      tsu_window
  ) - 1'b1));

  a_tsu_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tsu_waiting && !waiting_q |->
      {1'b0, tsu_window} < ((WINDOW_W + 1)'(1) << sync_be_q));

  // Keep the LFSR out of its stuck state
  a_lfsr_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lfsr != '0);

  // Load a seed, or the reset value for 0, when no draw meets it
  a_lfsr_seed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_txq_seed.write && !lfsr_draw |=> lfsr == ($past(
      regs_txq_seed.value
  ) == '0 ? 16'hACE1 : $past(
      regs_txq_seed.value
  )));

  a_lfsr_steady :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !regs_txq_seed.write && !lfsr_draw |=> $stable(
      lfsr
  ));

  // Accept no ASN field over the frame control or the DSN
  a_queue_asn_offset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      queue_accept |-> (regs_txq_desc_cmd.asn_offset == '0) ||
      (regs_txq_desc_cmd.asn_offset >= PHR_LEN_W'(3)));

  // Keep the DESC_REFUSED strobe to its commands
  a_refused_command :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      txq_regs_desc_refused |-> regs_txq_desc_cmd.queue || regs_txq_desc_cmd.free);

  // Per descriptor: legal moves, queue membership and order
  for (genvar d = 0; d < NUM_DESC; d++) begin : g_desc
    logic command_here;

    assign command_here = regs_txq_desc_cmd.desc == DESC_IDX_W'(d);

    a_free_to_queued :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (txq_all_desc[d].state == DESC_FREE) |=>
        (txq_all_desc[d].state == DESC_FREE) || ((txq_all_desc[d].state == DESC_QUEUED) && queue_q[d]));

    a_queued_moves :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (txq_all_desc[d].state == DESC_QUEUED) |=>
        (txq_all_desc[d].state == DESC_QUEUED) ||
        ((txq_all_desc[d].state == DESC_LOCKED) && lock_q[d]) ||
        ((txq_all_desc[d].state == DESC_FREE) && free_q[d]));

    a_locked_leaves_by_outcome :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        locked[d] && !out_here[d] |=> locked[d]);

    a_outcome_unlocks :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_here[d] |=> !locked[d]);

    a_done_by_free :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (txq_all_desc[d].state == DESC_DONE) |=>
        (txq_all_desc[d].state == DESC_DONE) || ((txq_all_desc[d].state == DESC_FREE) && free_q[d]));

    a_done_strobe :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        txq_regs_tx_done[d] |-> out_here[d] ##1 (txq_all_desc[d].state == DESC_DONE));

    a_lock_head :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        lock[d] |-> (txq_all_desc[d].state == DESC_QUEUED));

    a_member :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) member_q[d] == in_queue[d]);

    a_member_neighbor :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        in_queue[d] |-> (txq_all_desc[d].neighbor < NBR_W'(NUM_NBR)) ||
        (txq_all_desc[d].neighbor == NBR_ANY));

    a_member_fields :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        in_queue[d] && !(queue_accept && command_here) |=> !in_queue[d] || $stable(
        txq_all_desc[d].neighbor
    ));

    for (genvar e = 0; e < NUM_DESC; e++) begin : g_other
      if (e != d) begin : g_pair
        logic same;

        assign same = in_queue[d] && in_queue[e] &&
            (txq_all_desc[d].neighbor == txq_all_desc[e].neighbor);

        // Keep each queue in QUEUE command order
        a_order :
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) same |-> older(
            d, e, age
        ) == ($signed(
            stamp_q[d] - stamp_q[e]
        ) < 0));

        // Lock only the head, and never two frames to one neighbor
        a_locked_head :
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
            same && locked[d] |-> older(
            d, e, age
        ) && !locked[e]);

        for (genvar f = 0; f < NUM_DESC; f++) begin : g_third
          if ((f != d) && (f != e)) begin : g_cycle
            a_age_order :
            assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(older(
                d, e, age
            ) && older(
                e, f, age
            ) && older(
                f, d, age
            )));
          end
        end
      end
    end
  end

  // Per queue: window within the exponent, exponent within its limits
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    a_window_range :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (be[q] <= BE_W'(7)) && ({1'b0, window[q]} <= ((WINDOW_W + 1)'(1) << be[q]) - 1'b1));

    a_be_range :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        backoff_en[q] && (min_be <= max_be) && (be[q] >= min_be) && (be[q] <= max_be) |=>
        (be[q] >= min_be_q) && (be[q] <= max_be_q));

    // Offer a queue exactly when its head is QUEUED
    a_offer_head :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        txq_sched_offer.ready[q] == offer_expected[q]);

    a_window_zero :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        txq_sched_offer.window_zero[q] == (window[q] == '0));

    // Count down only a nonzero window that a candidate asks for, from a queue
    // with a QUEUED descriptor
    a_countdown_asked :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        countdown[q] |-> slot_all_events.prefetch && sched_txq_cell.countdown[q] &&
        (window[q] != '0) && queued[q]);

    if (q < NUM_NBR) begin : g_write
      a_write_resets :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          regs_txq_nbr_cmd.write && (regs_txq_nbr_cmd.index == (NBR_W - 1)'(q)) |=>
          (be[q] == min_be_q) && (window[q] == '0) && !txq_regs_nbr[q].record_valid);
    end
  end

  // Answer the duplicate test from a valid entry with the key
  a_dup_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      txq_rx_dup_answer.known |-> txq_regs_nbr[txq_rx_dup_answer.index].valid &&
      (txq_regs_nbr[txq_rx_dup_answer.index].key == rx_txq_dup_query.key));

  a_dup_known_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      txq_rx_dup_answer.duplicate |-> txq_rx_dup_answer.known &&
      txq_regs_nbr[txq_rx_dup_answer.index].record_valid);

endmodule

bind cty_tsch_txq cty_tsch_txq_chk u_cty_tsch_txq_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_txq_cfg         (regs_txq_cfg),
    .regs_txq_desc_cmd    (regs_txq_desc_cmd),
    .regs_txq_nbr_cmd     (regs_txq_nbr_cmd),
    .regs_txq_seed        (regs_txq_seed),
    .slot_all_state       (slot_all_state),
    .slot_all_events      (slot_all_events),
    .sched_txq_cell       (sched_txq_cell),
    .txq_seq_plan         (txq_seq_plan),
    .seq_txq_outcome      (seq_txq_outcome),
    .rx_txq_dup_query     (rx_txq_dup_query),
    .txq_all_desc         (txq_all_desc),
    .txq_regs_nbr         (txq_regs_nbr),
    .txq_regs_nbr_any     (txq_regs_nbr_any),
    .txq_sched_offer      (txq_sched_offer),
    .txq_seq_plan_valid   (txq_seq_plan_valid),
    .txq_seq_tsu_abort    (txq_seq_tsu_abort),
    .txq_rx_dup_answer    (txq_rx_dup_answer),
    .txq_regs_tx_done     (txq_regs_tx_done),
    .txq_regs_desc_refused(txq_regs_desc_refused),
    .age                  (age_q),
    .lock                 (lock),
    .queue_accept         (queue_accept),
    .free_accept          (free_accept),
    .lfsr                 (lfsr_q),
    .lfsr_draw            (out_draw || tsu_offer),
    .backoff_en           (backoff_en),
    .countdown            (countdown),
    .tsu_waiting          (tsu_wait_q),
    .tsu_window           (tsu_window_q),
    .tsu_hold             (tsu_hold_q)
);
