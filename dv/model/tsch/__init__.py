"""Transaction-level reference model of Clarity-TSCH.

Modules:

- regs: register map from the interface specification (`REGISTERS`,
  `FIELDS`, `IRQ`), reset values and access masks, and `load_header` and
  `check_header` for include/cty_tsch_regs.h.
- frames: MAC header parsing, `build_frame`, the RX filter verdict,
  `enhanced_ack`, `ack_fields` (header IEs of a received ACK),
  `time_correction` and host frame bytes as sent (`host_air_bytes`).
- schedule: `Link`, `Walker`, `channel_of`, `Template` and the instants of
  a slot, `Schedule` (ASN to cell and channel for a stopped queue state).
- queue: `Lfsr`, `TxQueue` (descriptors, neighbors, eligibility, outcomes,
  backoff), `TsuFrame` (SYNC cell window and hold count), `choose_cell`.
- rx: `RxBuffers` and `ack_decision` (duplicate, overflow and delivery
  rules).
"""
