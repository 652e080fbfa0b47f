// Checker reset qualifier

module cty_chk_reset (
    input  logic clk,
    input  logic rst_n,
    output bit   reset_seen
);

  // Hold the properties off until reset has been sampled at two clock edges.
  // Simulation starts from random state, and Verilator can show a clock edge
  // at time zero before the reset has acted.
  /* verilator lint_off PROCASSINIT */
  bit reset_entered = 1'b0;
  bit reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always @(posedge clk) begin
    if (!rst_n) reset_entered <= 1'b1;
    if (reset_entered) reset_seen_q <= 1'b1;
  end

  assign reset_seen = reset_seen_q;

endmodule
