// Scheduler checks

module cty_tsch_sched_chk
  import cty_tsch_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic          [    NUM_SLOTFRAMES-1:0]                   sf_enable,
    // Only the handshake, state and range fields of the transfers are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_cmd_t                                               regs_sched_cmd,
    input slot_state_t                                              slot_all_state,
    input slot_events_t                                             slot_all_events,
    input mod_ans_t                                                 slot_sched_mod,
    input mod_req_t                                                 sched_slot_mod,
    input logic                                                     sched_slot_ready,
    input cell_t                                                    sched_txq_cell,
    input ram_req_t                                                 sched_mem_req,
    input logic                                                     mem_sched_grant,
    input sched_status_t                                            sched_regs_status,
    input logic          [    NUM_SLOTFRAMES-1:0]                   sched_regs_error,
    input logic                                                     mod_busy,
    input logic          [$clog2(CAND_MAX+1)-1:0]                   ncand_q,
    input logic          [    NUM_SLOTFRAMES-1:0][   SF_SIZE_W-1:0] count_q,
    input logic          [    NUM_SLOTFRAMES-1:0][   SF_SIZE_W-1:0] size_q,
    input logic          [    NUM_SLOTFRAMES-1:0][LINK_COUNT_W-1:0] ptr_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Qualify the properties with a sampled reset
  bit reset_seen;

  cty_chk_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  logic                      live;
  logic [NUM_SLOTFRAMES-1:0] error_stop_q;

  assign live = slot_all_state.running || slot_all_state.pending;

  // Track the slotframes that an error stopped until a write of ENABLE 1 or a stop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) error_stop_q <= '0;
    else
      error_stop_q <= {NUM_SLOTFRAMES{live}} & (sched_regs_error |
          (error_stop_q & ~(regs_sched_cmd.enable_write & sf_enable)));
  end

  // The reset properties sample the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // Request nothing in reset
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |->
      !sched_mem_req.valid && !sched_slot_mod.valid && !sched_slot_ready &&
      !sched_txq_cell.valid && (sched_regs_error == '0));

  // Hold a link read until it is granted, and space reads four cycles apart
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sched_mem_req.valid && !mem_sched_grant |=> sched_mem_req.valid && $stable(
      sched_mem_req.addr
  ));

  a_read_space :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sched_mem_req.valid && mem_sched_grant |=>
      !sched_mem_req.valid ##1 !sched_mem_req.valid ##1 !sched_mem_req.valid);

  a_read_links :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sched_mem_req.valid |-> !sched_mem_req.write &&
      (sched_mem_req.addr[RAM_ADDR_W-1:RAM_ADDR_W-2] == 2'b01));

  // Ask for one modulo at a time
  a_mod_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sched_slot_mod.valid |-> !mod_busy && live);

  // Offer a cell only in a prefetch cycle, and prefetch only when ready
  a_cell_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sched_txq_cell.valid |-> slot_all_events.prefetch);

  // Ask for countdowns only in a prefetch cycle, and always for those of a
  // chosen shared or SYNC TX cell
  a_countdown_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (sched_txq_cell.countdown != '0) |-> slot_all_events.prefetch);

  a_sync_candidate_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sched_txq_cell.sync_candidate |-> slot_all_events.prefetch);

  a_sync_candidate_chosen :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sched_txq_cell.valid && sched_txq_cell.tx && sched_txq_cell.sync |->
      sched_txq_cell.sync_candidate);

  a_countdown_chosen :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sched_txq_cell.valid && sched_txq_cell.tx && sched_txq_cell.shared |->
      ((sched_txq_cell.neighbor == NBR_ANY) ? (&sched_txq_cell.countdown) :
       sched_txq_cell.countdown[{1'b0, sched_txq_cell.neighbor[NBR_W-2:0]}]));

  a_prefetch_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_all_events.prefetch |-> sched_slot_ready);

  a_ready_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !live |=> !sched_slot_ready && (sched_regs_status.active == '0));

  // Stop only a running slotframe, and keep the walkers in range
  for (genvar sf = 0; sf < NUM_SLOTFRAMES; sf++) begin : g_frame
    a_error_running :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        sched_regs_error[sf] |-> sched_regs_status.active[sf]);

    a_error_stops :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        sched_regs_error[sf] |=> !sched_regs_status.active[sf]);

    // A SIZE of 0 is active until the frame check of its walk stops it
    a_counter_range :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        sched_regs_status.active[sf] && (size_q[sf] != '0) |-> count_q[sf] < size_q[sf]);

    a_pointer_range :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        ptr_q[sf] <= LINK_COUNT_W'(LINKS_PER_BANK));
  end

  // Keep a slotframe that an error stopped stopped, whatever change was pending
  a_error_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (error_stop_q & sched_regs_status.active) == '0);

  a_candidates :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ncand_q <= ($clog2(
      CAND_MAX + 1
  ))'(CAND_MAX));

endmodule

bind cty_tsch_sched cty_tsch_sched_chk u_cty_tsch_sched_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_sched_cmd   (regs_sched_cmd),
    .sf_enable        ({regs_sched_cfg.slotframe[1].enable, regs_sched_cfg.slotframe[0].enable}),
    .slot_all_state   (slot_all_state),
    .slot_all_events  (slot_all_events),
    .slot_sched_mod   (slot_sched_mod),
    .sched_slot_mod   (sched_slot_mod),
    .sched_slot_ready (sched_slot_ready),
    .sched_txq_cell   (sched_txq_cell),
    .sched_mem_req    (sched_mem_req),
    .mem_sched_grant  (mem_sched_grant),
    .sched_regs_status(sched_regs_status),
    .sched_regs_error (sched_regs_error),
    .mod_busy         (mod_wait_q),
    .ncand_q          (ncand_q),
    .count_q          ({count_q[1], count_q[0]}),
    .size_q           ({size_q[1], size_q[0]}),
    .ptr_q            ({ptr_q[1], ptr_q[0]})
);
