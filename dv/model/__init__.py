"""Transaction-level reference model of Clarity-TSU.

Modules:

- crc: CRC-16 of the FCS (`crc16`, `fcs_bytes`, `fcs_ok`).
- timing: time formats and the stamp rules (`rx_stamp`, `tx_stamp`,
  `tx_capture_local`, `tx_time`, `inserted_time`, `inserted_correction`,
  `phase_word`, `period_fs`, `first_edge_at_or_after`, `signed`,
  `modular_diff`).
- frames: `Template`, `SyncFields`, `build_sync_psdu`, `air_bytes`,
  `rx_verdict`, `corrupt`.
- regmap: `REGISTERS`, `FIELDS`, `IRQ`, `EVENTS`, `field`, `place`,
  `irq_mask`, `timer_units`, `timer_ticks`, `load_header`, `check_header`.
- stampq: `StampQueue`, the four-entry stamp queue.
- regs: `RegisterModel`, reset values, access rules and the interrupt
  status of one node.
- flood (added by the network tests): flood rules and fit behaviour. It
  imports from the modules above and does not redefine frames or times.
- timeport: `TimePort`, the four outputs of the TSCH time port cycle by
  cycle, driven by a `FloodNode`.
"""
