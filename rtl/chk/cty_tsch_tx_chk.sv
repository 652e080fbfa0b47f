// TSCH TX source checks

module cty_tsch_tx_chk
  import cty_tsch_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    // Only the strobes, the source and the address of a transfer are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input tx_req_t                 seq_tx_req,
    input tx_status_t              tx_seq_status,
    input ram_req_t                tx_mem_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    seq_tx_abort,
    input logic                    mem_tx_grant,
    input logic                    tsch_tsu_tx_ready,
    input logic                    tsch_radio_tx_valid,
    input logic       [BYTE_W-1:0] tsch_radio_tx_data,
    input logic                    radio_tsch_tx_ready,
    input logic                    waiting,
    input logic                    sending,
    input logic                    passing,
    input logic                    frame_last,
    input logic                    word_needed,
    input logic                    word_present
);

  // Qualify the properties with a sampled reset
  bit reset_seen;

  cty_chk_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // The reset properties sample the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // Offer nothing in reset
  a_tx_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !tsch_radio_tx_valid && !tsch_tsu_tx_ready);

  a_mem_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !tx_mem_req.valid);

  // Hold a stalled byte of an own frame
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sending && !radio_tsch_tx_ready && !seq_tx_abort |=>
      tsch_radio_tx_valid && $stable(
      tsch_radio_tx_data
  ));

  // Keep valid up to the last byte of an own frame
  a_tx_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sending && !seq_tx_abort && !(frame_last && radio_tsch_tx_ready) |=> sending);

  a_tx_abort_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_tx_abort |=> !tsch_radio_tx_valid && !tsch_tsu_tx_ready);

  a_tx_valid_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tsch_radio_tx_valid |-> sending || passing);

  a_tsu_ready_pass :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tsch_tsu_tx_ready |-> passing && radio_tsch_tx_ready);

  // Never run out of frame words
  a_word_present :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) word_needed |-> word_present);

  // Read the packet RAM at most once in four cycles, holding each request
  a_mem_read_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tx_mem_req.valid |-> !tx_mem_req.write);

  a_mem_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tx_mem_req.valid && !mem_tx_grant && !seq_tx_abort |=>
      tx_mem_req.valid && $stable(
      tx_mem_req.addr
  ));

  a_mem_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tx_mem_req.valid && mem_tx_grant |=>
      !tx_mem_req.valid ##1 !tx_mem_req.valid ##1 !tx_mem_req.valid);

  // Take requests only in the right phase
  a_prepare_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_tx_req.valid |-> !tx_seq_status.busy);

  a_prepare_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seq_tx_req.valid |-> seq_tx_req.source != SOURCE_NONE);

  a_send_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_tx_req.send |-> waiting);

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tx_seq_status.done |-> !tx_seq_status.busy);

endmodule

bind cty_tsch_tx cty_tsch_tx_chk u_cty_tsch_tx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_tx_req(seq_tx_req),
    .seq_tx_abort(seq_tx_abort),
    .tx_seq_status(tx_seq_status),
    .tx_mem_req(tx_mem_req),
    .mem_tx_grant(mem_tx_grant),
    .tsch_tsu_tx_ready(tsch_tsu_tx_ready),
    .tsch_radio_tx_valid(tsch_radio_tx_valid),
    .tsch_radio_tx_data(tsch_radio_tx_data),
    .radio_tsch_tx_ready(radio_tsch_tx_ready),
    .waiting((phase_q == TX_PREPARE) || (phase_q == TX_READY)),
    .sending(sending),
    .passing(phase_q == TX_PASS),
    .frame_last((phase_q == TX_FCS) && count_q[0]),
    .word_needed        (sending && (phase_q == TX_BODY) && (source_q == SOURCE_DESC) &&
                         (count_q[1:0] == '0)),
    .word_present(next_valid_q)
);
