rtl/cty_pkg.sv
rtl/cty_regress_pkg.sv
rtl/cty_sync_rst.sv
rtl/syn/cty_gated_reg.sv
rtl/cty_rf.sv
rtl/cty_timebase_cmp.sv
rtl/cty_timebase.sv
rtl/cty_stamp.sv
rtl/cty_crc16.sv
rtl/cty_rxparse.sv
rtl/cty_txins.sv
rtl/cty_flood.sv
rtl/cty_regress_mul.sv
rtl/cty_regress_div.sv
rtl/cty_regress_seq.sv
rtl/cty_regress_alu.sv
rtl/cty_regress.sv
rtl/cty_regs.sv
rtl/cty_tsu.sv
