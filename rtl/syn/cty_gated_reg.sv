// Gated register group, synthesis view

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

  logic gated_clk;

  // Gate the group clock with the library cell
  sg13g2_lgcp_1 u_gate (
      .GATE(en),
      .CLK (clk),
      .GCLK(gated_clk)
  );

  // Load on every gated edge
  always_ff @(posedge gated_clk or negedge rst_n) begin
    if (!rst_n) q <= RESET;
    else q <= d;
  end

endmodule
