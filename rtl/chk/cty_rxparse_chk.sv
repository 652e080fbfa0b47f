// RX parser checks

module cty_rxparse_chk
  import cty_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         regs_rxparse_enable,
    input logic         verdict_q,
    input logic         truncate,
    input logic         verdict_valid,
    input logic         verdict_fcs_ok,
    input sync_fields_t verdict_fields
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

  // Give no verdict in reset or while disabled
  a_verdict_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !verdict_valid);

  a_verdict_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) verdict_valid |-> regs_rxparse_enable);

  // Give at most one verdict per cycle
  a_verdict_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(verdict_q && truncate));

  // Hold the fields for the cycle after a good verdict, where stamp reads them
  a_fields_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) verdict_valid && verdict_fcs_ok |=> $stable(
      verdict_fields
  ));

endmodule

bind cty_rxparse cty_rxparse_chk u_cty_rxparse_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_rxparse_enable(regs_rxparse_enable),
    .verdict_q          (verdict_q),
    .truncate           (truncate),
    .verdict_valid      (rxparse_stamp_verdict.valid),
    .verdict_fcs_ok     (rxparse_stamp_verdict.fcs_ok),
    .verdict_fields     (rxparse_stamp_verdict.fields)
);
