// Register block formal harness

module cty_regs_formal
  import cty_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,

    input timebase_status_t                timebase_regs_status,
    input timebase_events_t                timebase_regs_events,
    input queue_head_t                     stamp_regs_head,
    input stamp_events_t                   stamp_regs_events,
    input flood_status_t                   flood_regs_status,
    input flood_events_t                   flood_regs_events,
    input fit_event_t                      regress_regs_fit,
    input logic             [POINTS_W-1:0] regress_regs_points
);

  logic          [APB_DATA_W-1:0] prdata;
  logic                           pready;
  logic                           pslverr;
  logic                           regs_host_irq;
  logic                           regs_all_enable;
  timebase_cfg_t                  regs_timebase_cfg;
  timebase_cmd_t                  regs_timebase_cmd;
  stamp_cfg_t                     regs_stamp_cfg;
  template_t                      regs_all_template;
  txins_cfg_t                     regs_txins_cfg;
  flood_cfg_t                     regs_flood_cfg;
  regress_cfg_t                   regs_regress_cfg;
  logic                           regs_stamp_pop;

  cty_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .regs_host_irq       (regs_host_irq),
      .regs_all_enable     (regs_all_enable),
      .regs_timebase_cfg   (regs_timebase_cfg),
      .regs_timebase_cmd   (regs_timebase_cmd),
      .regs_stamp_cfg      (regs_stamp_cfg),
      .regs_all_template   (regs_all_template),
      .regs_txins_cfg      (regs_txins_cfg),
      .regs_flood_cfg      (regs_flood_cfg),
      .regs_regress_cfg    (regs_regress_cfg),
      .regs_stamp_pop      (regs_stamp_pop),
      .timebase_regs_status(timebase_regs_status),
      .timebase_regs_events(timebase_regs_events),
      .stamp_regs_head     (stamp_regs_head),
      .stamp_regs_events   (stamp_regs_events),
      .flood_regs_status   (flood_regs_status),
      .flood_regs_events   (flood_regs_events),
      .regress_regs_fit    (regress_regs_fit),
      .regress_regs_points (regress_regs_points)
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

  logic                     init_q = 1'b1;
  logic                     setup;
  logic                     access;
  logic                     response;
  logic                     command;
  config_t                  config_now;
  logic                     setup_q;
  logic                     response_q;
  logic                     error_q;
  logic                     psel_q;
  logic                     penable_q;
  logic                     pwrite_q;
  logic    [APB_ADDR_W-1:0] paddr_q;
  logic    [APB_DATA_W-1:0] pwdata_q;
  config_t                  config_q;
  logic                     rst_q;

  assign setup = psel && !penable;
  assign access = psel && penable;
  assign response = access && pready;
  assign command  = regs_timebase_cmd.relock || regs_timebase_cmd.preset ||
      (|regs_timebase_cmd.cmp_lo_write) || (|regs_timebase_cmd.cmp_hi_write) ||
      (|regs_timebase_cmd.cmp_period_write) || (|regs_timebase_cmd.arm_write) ||
      regs_stamp_pop;
  assign config_now = '{
          enable: regs_all_enable,
          timebase: regs_timebase_cfg,
          stamp: regs_stamp_cfg,
          tmpl: regs_all_template,
          txins: regs_txins_cfg,
          flood: regs_flood_cfg,
          regress: regs_regress_cfg
      };

  // Remember the previous cycle
  always_ff @(posedge clk) begin
    init_q     <= 1'b0;
    rst_q      <= rst_n;
    setup_q    <= setup && rst_n;
    response_q <= response;
    error_q    <= pslverr && rst_n;
    psel_q     <= psel;
    penable_q  <= penable;
    pwrite_q   <= pwrite;
    paddr_q    <= paddr;
    pwdata_q   <= pwdata;
    config_q   <= config_now;
  end

  // Start in reset
  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Follow the APB3 master protocol
  always_comb begin
    if (!init_q && rst_n) begin
      if (setup_q) assume (access);
      if (access) assume (setup_q || (psel_q && penable_q && !response_q));
      if (rst_q && psel_q && penable_q && !response_q) assume (access);
      if (access) begin
        assume (paddr == paddr_q);
        assume (pwrite == pwrite_q);
        if (pwrite) assume (pwdata == pwdata_q);
      end
    end
  end

  // Check the slave response
  always_comb begin
    if (!rst_n) assert (!pready);
    if (!init_q && rst_n && rst_q) assert (pready);
    if (rst_n && access && setup_q) assert (pready);
    if (pslverr) assert (response);
    if (command) assert (response && pwrite && !pslverr);
    if (!(access && !pwrite)) assert (prdata == '0);
    if (pslverr) assert (prdata == '0);
    if (!init_q && rst_n && error_q) assert (config_now == config_q);
  end

endmodule
