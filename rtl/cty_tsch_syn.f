rtl/cty_pkg.sv
rtl/cty_tsch_pkg.sv
rtl/cty_sync_rst.sv
rtl/syn/cty_gated_reg.sv
rtl/cty_crc16.sv
rtl/syn/cty_tsch_ram.sv
rtl/cty_tsch_mem.sv
rtl/cty_tsch_slot.sv
rtl/cty_tsch_sched.sv
rtl/cty_tsch_txq.sv
rtl/cty_tsch_seq.sv
rtl/cty_tsch_tx.sv
rtl/cty_tsch_rx_buf.sv
rtl/cty_tsch_rx.sv
rtl/cty_tsch_regs.sv
rtl/cty_tsch.sv
