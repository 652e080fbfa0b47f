[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang {gold}/rtl/cty_pkg.sv {gold}/rtl/cty_regress_pkg.sv {gold}/rtl/cty_sync_rst.sv {gold}/rtl/cty_gated_reg.sv {gold}/rtl/cty_rf.sv {gold}/rtl/cty_timebase_cmp.sv {gold}/rtl/cty_timebase.sv {gold}/rtl/cty_stamp.sv {gold}/rtl/cty_crc16.sv {gold}/rtl/cty_rxparse.sv {gold}/rtl/cty_txins.sv {gold}/rtl/cty_flood.sv {gold}/rtl/cty_regress_mul.sv {gold}/rtl/cty_regress_div.sv {gold}/rtl/cty_regress_seq.sv {gold}/rtl/cty_regress_alu.sv {gold}/rtl/cty_regress.sv {gold}/rtl/cty_regs.sv {gold}/rtl/cty_tsu.sv reset_start.sv --top cty_tsu
hierarchy -top cty_tsu
proc
flatten
memory_map
opt_clean
expose -dff w:* w:u_stamp.sync_found_q %d
design -stash gold
read_slang {gate}/rtl/cty_pkg.sv {gate}/rtl/cty_regress_pkg.sv {gate}/rtl/cty_sync_rst.sv {gate}/rtl/cty_gated_reg.sv {gate}/rtl/cty_rf.sv {gate}/rtl/cty_timebase_cmp.sv {gate}/rtl/cty_timebase.sv {gate}/rtl/cty_stamp.sv {gate}/rtl/cty_crc16.sv {gate}/rtl/cty_rxparse.sv {gate}/rtl/cty_txins.sv {gate}/rtl/cty_flood.sv {gate}/rtl/cty_regress_mul.sv {gate}/rtl/cty_regress_div.sv {gate}/rtl/cty_regress_seq.sv {gate}/rtl/cty_regress_alu.sv {gate}/rtl/cty_regress.sv {gate}/rtl/cty_regs.sv {gate}/rtl/cty_tsu.sv reset_start.sv --top cty_tsu
hierarchy -top cty_tsu
proc
flatten
memory_map
opt_clean
expose -dff w:* w:u_stamp.sync_found_q %d
design -stash gate
design -copy-from gold -as gold cty_tsu
design -copy-from gate -as gate cty_tsu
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

bind cty_tsu cty_reset_start u_reset_start (
    .clk  (clk),
    .rst_n(rst_n)
);
