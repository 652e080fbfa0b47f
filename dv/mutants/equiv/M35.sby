[options]
mode prove

[engines]
abc pdr

[script]
read_slang {gold}/rtl/cty_pkg.sv {gold}/rtl/cty_gated_reg.sv {gold}/rtl/cty_crc16.sv {gold}/rtl/cty_rxparse.sv reset_start.sv --top cty_rxparse
hierarchy -top cty_rxparse
flatten
design -stash gold
read_slang {gate}/rtl/cty_pkg.sv {gate}/rtl/cty_gated_reg.sv {gate}/rtl/cty_crc16.sv {gate}/rtl/cty_rxparse.sv reset_start.sv --top cty_rxparse
hierarchy -top cty_rxparse
flatten
design -stash gate
design -copy-from gold -as gold cty_rxparse
design -copy-from gate -as gate cty_rxparse
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

[file reset_start.sv]
// Reset in the first cycle
module cty_reset_start (
    input logic clk,
    input logic rst_n
);
  bit started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_n);
endmodule

bind cty_rxparse cty_reset_start u_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
