// TX frame builder checks

module cty_txins_chk
  import cty_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flood_txins_req_valid,
    input tx_req_t                flood_txins_req,
    input logic                   txins_flood_req_ready,
    input logic                   txins_radio_valid,
    input logic      [BYTE_W-1:0] txins_radio_data,
    input logic                   radio_txins_ready,
    input logic                   abort,
    input tx_state_t              txins_all_state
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
  assert property (@(posedge clk) reset_seen && !rst_n |-> !txins_radio_valid);

  a_req_ready_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !txins_flood_req_ready);

  a_req_valid_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !flood_txins_req_valid);

  // Hold a stalled TX byte unless the frame is aborted
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      txins_radio_valid && !radio_txins_ready && !abort |=>
      txins_radio_valid && $stable(
      txins_radio_data
  ));

  a_tx_abort_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      txins_all_state.active && abort |=>
      !txins_radio_valid && txins_all_state.aborted);

  a_tx_active :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      txins_radio_valid |-> txins_all_state.active);

  // Keep a TX request until it is taken
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      flood_txins_req_valid && !txins_flood_req_ready |=>
      flood_txins_req_valid && $stable(
      flood_txins_req
  ));

  a_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      txins_flood_req_ready |-> !txins_all_state.active && !txins_all_state.rejected);

  a_req_started :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      flood_txins_req_valid && txins_flood_req_ready |=>
      (txins_all_state.active && txins_radio_valid) || txins_all_state.rejected);

  // Keep the frame end events exclusive
  a_end_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      {txins_all_state.done, txins_all_state.aborted, txins_all_state.rejected}
  ));

  a_end_inactive :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      txins_all_state.done || txins_all_state.aborted || txins_all_state.rejected |->
      !txins_all_state.active);

endmodule

bind cty_txins cty_txins_chk u_cty_txins_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .flood_txins_req_valid(flood_txins_req_valid),
    .flood_txins_req      (flood_txins_req),
    .txins_flood_req_ready(txins_flood_req_ready),
    .txins_radio_valid    (txins_radio_valid),
    .txins_radio_data     (txins_radio_data),
    .radio_txins_ready    (radio_txins_ready),
    .abort                (stamp_txins_event.abort),
    .txins_all_state      (txins_all_state)
);
