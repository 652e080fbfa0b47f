// Clarity-TSCH register checks

module cty_tsch_regs_chk
  import cty_tsch_pkg::*;
#(
    parameter int unsigned NUM_IRQ = 12
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  regs_host_irq,
    input logic                  run_q,

    // Only the strobes of the commands are checked, not their payload
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_cmd_t                    regs_slot_cmd,
    input sched_cmd_t                   regs_sched_cmd,
    input desc_cmd_t                    regs_txq_desc_cmd,
    input nbr_cmd_t                     regs_txq_nbr_cmd,
    input lfsr_seed_t                   regs_txq_seed,
    input slot_state_t                  slot_all_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [NUM_RX_BUF-1:0] regs_rx_release,

    input ram_req_t  regs_mem_req,
    input logic      mem_regs_grant,
    input ram_data_t mem_all_rdata,

    input logic               irq_status_write,
    input logic [NUM_IRQ-1:0] irq_event,
    input logic [NUM_IRQ-1:0] irq_status_q,
    input logic [NUM_IRQ-1:0] irq_enable_q
);

  localparam int unsigned RAM_BIT = APB_ADDR_W - 1;
  localparam int unsigned WORD_LSB = 2;

  // Qualify the properties with a sampled reset
  bit reset_seen;

  cty_chk_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  logic access;
  logic done;
  logic ram_setup;
  logic ram_wait;
  logic command;

  assign access = psel && penable;
  assign done = access && pready;
  assign ram_setup = psel && !penable && paddr[RAM_BIT];
  assign ram_wait = access && !pready && paddr[RAM_BIT];
  assign command = regs_slot_cmd.run || regs_slot_cmd.stop || (|regs_sched_cmd) ||
      regs_txq_desc_cmd.queue || regs_txq_desc_cmd.free || regs_txq_nbr_cmd.write ||
      regs_txq_seed.write || (|regs_rx_release);

  // The reset properties sample the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // APB master protocol
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) access |-> $past(
      psel && (!penable || !pready)
  ));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      psel && !penable |=> psel && penable);

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) access && !pready |=> access);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) access |-> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )));

  // Accept nothing in reset
  a_pready_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !pready);

  a_request_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !regs_mem_req.valid);

  a_irq_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !regs_host_irq);

  // Answer a register access without wait states
  a_register_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      access && !paddr[RAM_BIT] && $past(
      rst_n && psel && !penable
  ) |-> pready);

  // Hold pready low for at most four cycles of a RAM window access
  a_ram_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ram_setup ##1 ram_wait ##1 ram_wait ##1 ram_wait ##1 ram_wait |=> !ram_wait);

  // Request the RAM only for the access on the bus, once
  a_request_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_mem_req.valid |-> access && paddr[RAM_BIT] &&
      (!pready || (mem_regs_grant && pwrite)));

  a_request_bus :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_mem_req.valid |-> regs_mem_req.write == pwrite &&
      regs_mem_req.addr == paddr[WORD_LSB+RAM_ADDR_W-1:WORD_LSB] &&
      (!pwrite || regs_mem_req.data == pwdata));

  a_request_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_regs_grant |=> !regs_mem_req.valid);

  // End a RAM write with its grant and a RAM read with its data
  a_ram_write_done :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      done && pwrite && paddr[RAM_BIT] |-> mem_regs_grant);

  a_ram_read_done :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      done && !pwrite && paddr[RAM_BIT] |-> $past(
      mem_regs_grant
  ) && prdata == mem_all_rdata);

  // Drive the response only at the end of an access
  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pslverr |-> done);

  a_pslverr_ram :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pslverr |-> !paddr[RAM_BIT]);

  a_prdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(done && !pwrite) |-> prdata == '0);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pslverr |-> prdata == '0);

  // Send a command only in the cycle after a register write
  a_command_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) command |-> $past(
      done && pwrite && !paddr[RAM_BIT] && !pslverr
  ));

  a_command_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) command |=> !command);

  a_run_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(regs_slot_cmd.run && regs_slot_cmd.stop));

  a_run_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) regs_slot_cmd.run |-> $past(
      !run_q
  ));

  a_stop_running :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) regs_slot_cmd.stop |-> $past(
      slot_all_state.running || slot_all_state.pending
  ));

  a_queue_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(regs_txq_desc_cmd.queue && regs_txq_desc_cmd.free));

  // Interrupt follows status and enable
  a_irq_status :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_host_irq == |(irq_status_q & irq_enable_q));

  a_event_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) |-> ($past(
      irq_event
  ) & ~irq_status_q) == '0);

  // Clear only the written ones without an event
  a_status_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) irq_status_write |=> (
      irq_status_q & $past(
      pwdata[NUM_IRQ-1:0] & ~irq_event
  )) == '0);

  a_status_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !irq_status_write |=> irq_status_q == ($past(
      irq_status_q
  ) | $past(
      irq_event
  )));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cty_tsch_regs cty_tsch_regs_chk #(
    .NUM_IRQ(NUM_IRQ)
) u_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .regs_host_irq    (regs_host_irq),
    .run_q            (run_q),
    .regs_slot_cmd    (regs_slot_cmd),
    .regs_sched_cmd   (regs_sched_cmd),
    .regs_txq_desc_cmd(regs_txq_desc_cmd),
    .regs_txq_nbr_cmd (regs_txq_nbr_cmd),
    .regs_txq_seed    (regs_txq_seed),
    .slot_all_state   (slot_all_state),
    .regs_rx_release  (regs_rx_release),
    .regs_mem_req     (regs_mem_req),
    .mem_regs_grant   (mem_regs_grant),
    .mem_all_rdata    (mem_all_rdata),
    .irq_status_write (irq_status_write),
    .irq_event        (irq_event),
    .irq_status_q     (irq_status_q),
    .irq_enable_q     (irq_enable_q)
);
