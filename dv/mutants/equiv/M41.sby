[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang {gold}/rtl/cty_tsch_pkg.sv {gold}/rtl/cty_gated_reg.sv {gold}/rtl/cty_tsch_slot.sv reset_start.sv --top cty_tsch_slot
hierarchy -top cty_tsch_slot
proc
flatten
expose -dff cty_tsch_slot/w:* cty_tsch_slot/w:event_written_q %d
design -stash gold
read_slang {gate}/rtl/cty_tsch_pkg.sv {gate}/rtl/cty_gated_reg.sv {gate}/rtl/cty_tsch_slot.sv reset_start.sv --top cty_tsch_slot
hierarchy -top cty_tsch_slot
proc
flatten
expose -dff cty_tsch_slot/w:* cty_tsch_slot/w:event_written_q %d
design -stash gate
design -copy-from gold -as gold cty_tsch_slot
design -copy-from gate -as gate cty_tsch_slot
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

bind cty_tsch_slot cty_reset_start u_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
