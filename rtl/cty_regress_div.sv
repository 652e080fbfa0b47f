// Regression divider by point count

module cty_regress_div #(
    parameter int unsigned COUNT_W = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic               clear,
    input  logic               step,
    input  logic [COUNT_W-1:0] divisor,
    input  logic               dividend_bit,
    output logic               quotient_bit
);

  logic [COUNT_W-2:0] remainder_q;
  logic [COUNT_W-1:0] partial;
  logic [COUNT_W-2:0] reduced;

  // Restoring step on a remainder that is always below the divisor
  assign partial      = {remainder_q, dividend_bit};
  assign quotient_bit = partial >= divisor;
  assign reduced      = (COUNT_W - 1)'(partial - divisor);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) remainder_q <= '0;
    else if (clear) remainder_q <= '0;
    else if (step) remainder_q <= quotient_bit ? reduced : partial[COUNT_W-2:0];
  end

endmodule
