rtl/chk/cty_chk_reset.sv
rtl/chk/cty_timebase_chk.sv
rtl/chk/cty_stamp_chk.sv
rtl/chk/cty_rxparse_chk.sv
rtl/chk/cty_txins_chk.sv
rtl/chk/cty_flood_chk.sv
rtl/chk/cty_regress_chk.sv
rtl/chk/cty_regs_chk.sv
rtl/chk/cty_tsu_chk.sv
