// Clarity-TSU register checker

// Assertions sample the asynchronous reset at the clock on purpose
// verilator lint_off SYNCASYNCNET
module cty_regs_chk
  import cty_pkg::*;
#(
    parameter int unsigned NUM_IRQ = 16
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic          [APB_ADDR_W-1:0] paddr,
    input logic          [APB_DATA_W-1:0] pwdata,
    input logic          [APB_DATA_W-1:0] prdata,
    input logic                           pready,
    input logic                           pslverr,
    input logic                           regs_host_irq,
    // Only the command strobes are checked, not the data they carry
    // verilator lint_off UNUSEDSIGNAL
    input timebase_cmd_t                  regs_timebase_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic                           regs_stamp_pop,
    input queue_head_t                    stamp_regs_head,
    input logic                           regs_all_enable,
    input timebase_cfg_t                  regs_timebase_cfg,
    input stamp_cfg_t                     regs_stamp_cfg,
    input template_t                      regs_all_template,
    input txins_cfg_t                     regs_txins_cfg,
    input flood_cfg_t                     regs_flood_cfg,
    input regress_cfg_t                   regs_regress_cfg,
    input logic                           upper_zero,
    input logic                           irq_status_write,
    input logic          [   NUM_IRQ-1:0] irq_event,
    input logic          [   NUM_IRQ-1:0] irq_status_q,
    input logic          [   NUM_IRQ-1:0] irq_enable_q
);

  typedef struct packed {
    logic          enable;
    timebase_cfg_t timebase;
    stamp_cfg_t    stamp;
    template_t     tmpl;
    txins_cfg_t    txins;
    flood_cfg_t    flood;
    regress_cfg_t  regress;
  } config_t;

  // Qualify the properties with a sampled reset
  bit reset_seen;

  cty_chk_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  logic access;
  logic write_access;
  logic command;
  config_t config_word;

  assign access = psel && penable;
  assign write_access = access && pwrite && pready;
  assign command = regs_timebase_cmd.relock || regs_timebase_cmd.preset ||
      (|regs_timebase_cmd.cmp_lo_write) || (|regs_timebase_cmd.cmp_hi_write) ||
      (|regs_timebase_cmd.cmp_period_write) || (|regs_timebase_cmd.arm_write) ||
      regs_stamp_pop;
  assign config_word = '{
          enable: regs_all_enable,
          timebase: regs_timebase_cfg,
          stamp: regs_stamp_cfg,
          tmpl: regs_all_template,
          txins: regs_txins_cfg,
          flood: regs_flood_cfg,
          regress: regs_regress_cfg
      };

  // APB master protocol
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) access |-> $past(
      psel && (!penable || !pready)
  ));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (psel && !penable) |=> (psel && penable));

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      psel && penable && !pready |=> psel && penable);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) access |-> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )));

  // Ready only outside reset
  a_pready_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !pready);

  a_pready_after_reset :
  assert property (@(posedge clk) reset_seen && rst_n && $past(rst_n) |-> pready);

  // Answer every access in its first access cycle
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) access && $past(
      rst_n && psel && !penable
  ) |-> pready);

  // Response only in the access phase
  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pslverr |-> access && pready);

  a_prdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(access && !pwrite) |-> prdata == '0);

  // Commands only from a write access
  a_command_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) command |-> write_access);

  // Interrupt follows status and enable
  a_irq_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !regs_host_irq);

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

  // Hold every bit without a write, and add the new events
  a_status_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !irq_status_write |=> irq_status_q == ($past(
      irq_status_q
  ) | $past(
      irq_event
  )));

  // Upper address bits give an error that reads zero
  a_upper_error :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      access && pready && !upper_zero |-> pslverr);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pslverr |-> prdata == '0);

  a_error_no_command :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pslverr |-> !command);

  // Keep the configuration on an error access
  a_error_keeps_config :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pslverr |=> $stable(
      config_word
  ));

  // Head is zero while no entry is ready, since it is read as it is
  a_head_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !stamp_regs_head.valid |-> stamp_regs_head == '0);

  // Preset only while disabled
  a_preset_disabled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_timebase_cmd.preset |-> !regs_all_enable);

endmodule
// verilator lint_on SYNCASYNCNET

bind cty_regs cty_regs_chk #(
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
    .regs_timebase_cmd(regs_timebase_cmd),
    .regs_stamp_pop   (regs_stamp_pop),
    .stamp_regs_head  (stamp_regs_head),
    .regs_all_enable  (regs_all_enable),
    .regs_timebase_cfg(regs_timebase_cfg),
    .regs_stamp_cfg   (regs_stamp_cfg),
    .regs_all_template(regs_all_template),
    .regs_txins_cfg   (regs_txins_cfg),
    .regs_flood_cfg   (regs_flood_cfg),
    .regs_regress_cfg (regs_regress_cfg),
    .upper_zero       (upper_zero),
    .irq_status_write (irq_status_write),
    .irq_event        (irq_event),
    .irq_status_q     (irq_status_q),
    .irq_enable_q     (irq_enable_q)
);
