rtl/chk/cty_chk_reset.sv
rtl/chk/cty_tsch_mem_chk.sv
rtl/chk/cty_tsch_regs_chk.sv
rtl/chk/cty_tsch_rx_chk.sv
rtl/chk/cty_tsch_txq_chk.sv
rtl/chk/cty_tsch_seq_chk.sv
rtl/chk/cty_tsch_tx_chk.sv
rtl/chk/cty_tsch_slot_chk.sv
rtl/chk/cty_tsch_sched_chk.sv
