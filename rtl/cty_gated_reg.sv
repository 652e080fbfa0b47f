// Gated register group

module cty_gated_reg #(
    parameter int unsigned             WIDTH = 8,
    parameter logic        [WIDTH-1:0] RESET = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             en,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // Load under the group enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) q <= RESET;
    else if (en) q <= d;
  end

endmodule
