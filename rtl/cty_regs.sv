// Clarity-TSU host registers

module cty_regs
  import cty_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host APB3
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    // Byte lane bits are ignored because every register is a whole word
    // verilator lint_off UNUSEDSIGNAL
    input  logic [APB_ADDR_W-1:0] paddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  regs_host_irq,

    // Configuration and commands
    output logic          regs_all_enable,
    output timebase_cfg_t regs_timebase_cfg,
    output timebase_cmd_t regs_timebase_cmd,
    output stamp_cfg_t    regs_stamp_cfg,
    output template_t     regs_all_template,
    output txins_cfg_t    regs_txins_cfg,
    output flood_cfg_t    regs_flood_cfg,
    output regress_cfg_t  regs_regress_cfg,
    output logic          regs_stamp_pop,

    // Status and events
    input timebase_status_t                timebase_regs_status,
    input timebase_events_t                timebase_regs_events,
    input queue_head_t                     stamp_regs_head,
    input stamp_events_t                   stamp_regs_events,
    input flood_status_t                   flood_regs_status,
    input flood_events_t                   flood_regs_events,
    // Only the dropped flag of a fit outcome raises an interrupt here
    // verilator lint_off UNUSEDSIGNAL
    input fit_event_t                      regress_regs_fit,
    // verilator lint_on UNUSEDSIGNAL
    input logic             [POINTS_W-1:0] regress_regs_points
);

  // Word decode
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned WORD_W = 6;
  localparam int unsigned UPPER_LSB = WORD_LSB + WORD_W;

  typedef enum logic [WORD_W-1:0] {
    WORD_ID           = 6'd0,
    WORD_CTRL         = 6'd1,
    WORD_STATUS       = 6'd2,
    WORD_IRQ_STATUS   = 6'd3,
    WORD_IRQ_ENABLE   = 6'd4,
    WORD_NT_LO        = 6'd5,
    WORD_NT_HI        = 6'd6,
    WORD_LOCAL_LO     = 6'd7,
    WORD_LOCAL_HI     = 6'd8,
    WORD_PRESET_LO    = 6'd9,
    WORD_PRESET_HI    = 6'd10,
    WORD_RATE         = 6'd11,
    WORD_PHASE_ERR    = 6'd12,
    WORD_TX_LATENCY   = 6'd13,
    WORD_RX_LATENCY   = 6'd14,
    WORD_HOP_COMP     = 6'd15,
    WORD_SYNC_PERIOD  = 6'd16,
    WORD_ROOT_TIMEOUT = 6'd17,
    WORD_BACKOFF      = 6'd18,
    WORD_AGE_LIMIT    = 6'd19,
    WORD_LIMITS       = 6'd20,
    WORD_SLEW         = 6'd21,
    WORD_TMPL0        = 6'd22,
    WORD_TMPL1        = 6'd23,
    WORD_TMPL2        = 6'd24,
    WORD_TMPL3        = 6'd25,
    WORD_TMPL_CFG     = 6'd26,
    WORD_STAMP_LO     = 6'd27,
    WORD_STAMP_HI     = 6'd28,
    WORD_STAMP_POP    = 6'd29,
    WORD_CMP0_LO      = 6'd30,
    WORD_CMP0_HI      = 6'd31,
    WORD_CMP0_PERIOD  = 6'd32,
    WORD_CMP1_LO      = 6'd33,
    WORD_CMP1_HI      = 6'd34,
    WORD_CMP1_PERIOD  = 6'd35,
    WORD_CMP_CTRL     = 6'd36,
    WORD_PULSE_WIDTH  = 6'd37,
    WORD_LAST_HOP     = 6'd38,
    WORD_LAST_CORR    = 6'd39
  } word_e;

  // Identification
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4354_0200;

  // Word layouts
  localparam int unsigned TMPL_WORDS = TMPL_BYTES * BYTE_W / APB_DATA_W;
  localparam int unsigned LOCAL_HI_W = LOCAL_W - APB_DATA_W;
  localparam int unsigned NT_HI_W = AIR_TIME_W - APB_DATA_W;
  localparam int unsigned STAMP_HI_W = STAMP_W - APB_DATA_W;
  localparam int unsigned SYNC_PERIOD_W = $bits(regs_flood_cfg.sync_period);
  localparam int unsigned ROOT_TIMEOUT_W = $bits(regs_flood_cfg.root_timeout);

  typedef struct packed {
    logic [NODE_ID_W-1:0] node_id;
    logic [12:0]          reserved;
    logic                 relock;
    logic                 root_eligible;
    logic                 enable;
  } ctrl_word_t;

  typedef struct packed {
    logic [NODE_ID_W-1:0] root;
    logic [HOP_W-1:0]     hop;
    logic [POINTS_W-1:0]  points;
    role_e                role;
    logic                 in_sync;
    logic                 locked;
  } status_word_t;

  typedef struct packed {
    logic [HOP_W-1:0]          hop_limit;
    logic [RETRY_W-1:0]        max_retries;
    logic [BACKOFF_EXP_W-1:0]  backoff_exp;
    logic [BACKOFF_UNIT_W-1:0] backoff_unit;
  } backoff_word_t;

  typedef struct packed {
    logic [ALARM_W-1:0]   phase_alarm;
    logic [OUTLIER_W-1:0] outlier_limit;
  } limits_word_t;

  typedef struct packed {
    logic [SLEW_MAX_W-1:0]   slew_max;
    logic [10:0]             reserved;
    logic [SLEW_SHIFT_W-1:0] slew_shift;
  } slew_word_t;

  typedef struct packed {
    logic [3:0]            reserved_hi;
    logic [TMPL_IDX_W-1:0] src_offset;
    logic [2:0]            reserved_lo;
    logic [TMPL_LEN_W-1:0] len;
    logic [TMPL_BYTES-1:0] mask;
  } tmpl_cfg_word_t;

  typedef struct packed {
    logic                  valid;
    logic [1:0]            reserved_hi;
    logic                  is_tx;
    logic [TAG_W-1:0]      tag;
    logic [1:0]            reserved_lo;
    logic [STAMP_HI_W-1:0] stamp;
  } stamp_hi_word_t;

  // Stored fields of the packed words
  typedef struct packed {
    logic [NODE_ID_W-1:0] node_id;
    logic                 root_eligible;
    logic                 enable;
  } ctrl_t;

  typedef struct packed {
    logic [SLEW_MAX_W-1:0]   slew_max;
    logic [SLEW_SHIFT_W-1:0] slew_shift;
  } slew_t;

  typedef struct packed {
    logic [TMPL_BYTES-1:0] mask;
    logic [TMPL_LEN_W-1:0] len;
    logic [TMPL_IDX_W-1:0] src_offset;
  } tmpl_cfg_t;

  typedef struct packed {
    logic [NT_HI_W-1:0] nt_hi;
    local_t             local_time;
  } snapshot_t;

  // Interrupt bits
  localparam int unsigned IRQ_LOCK = 0;
  localparam int unsigned IRQ_PHASE_ALARM = 1;
  localparam int unsigned IRQ_TIME_STEP = 2;
  localparam int unsigned IRQ_CMP0 = 3;
  localparam int unsigned IRQ_CMP1 = 4;
  localparam int unsigned IRQ_ROOT_CHANGE = 5;
  localparam int unsigned IRQ_TX_FAIL = 6;
  localparam int unsigned IRQ_STAMP_READY = 7;
  localparam int unsigned IRQ_STAMP_OVERFLOW = 8;
  localparam int unsigned IRQ_FIT_DROP = 9;
  localparam int unsigned IRQ_SYNC_ACCEPT = 10;
  localparam int unsigned IRQ_FCS_ERROR = 11;
  localparam int unsigned IRQ_TX_DONE = 12;
  localparam int unsigned IRQ_CCA_ABORT = 13;
  localparam int unsigned IRQ_SYNC_DROP = 14;
  localparam int unsigned IRQ_RADIO_ERROR = 15;
  localparam int unsigned NUM_IRQ = 16;

  // Reset values
  localparam ctrl_t CTRL_RESET = '0;
  localparam flood_cfg_t FLOOD_CFG_RESET = '{
      node_id: '0,
      root_eligible: 1'b0,
      sync_period: 312_500,
      root_timeout: 1_562_500,
      backoff_unit: 'h50,
      backoff_exp: 4,
      max_retries: 3,
      hop_limit: 8
  };
  localparam backoff_word_t BACKOFF_RESET = '{
      hop_limit: FLOOD_CFG_RESET.hop_limit,
      max_retries: FLOOD_CFG_RESET.max_retries,
      backoff_exp: FLOOD_CFG_RESET.backoff_exp,
      backoff_unit: FLOOD_CFG_RESET.backoff_unit
  };
  localparam limits_word_t LIMITS_RESET = '{phase_alarm: 80, outlier_limit: 512};
  localparam slew_t SLEW_RESET = '{slew_max: '1, slew_shift: 12};
  localparam logic [AGE_W-1:0] AGE_LIMIT_RESET = 'h1_DCD6;

  logic                                                access;
  logic                                                write_en;
  logic                                                read_en;
  logic                                                upper_zero;
  logic           [        WORD_W-1:0]                 word_index;
  word_e                                               word_q;
  logic                                                mapped_q;
  logic                                                read_q;
  logic           [    APB_DATA_W-1:0]                 read_data;
  logic                                                pready_q;

  logic                                                ctrl_write;
  logic                                                preset_write;
  logic                                                tx_latency_write;
  logic                                                rx_latency_write;
  logic                                                hop_comp_write;
  logic                                                sync_period_write;
  logic                                                root_timeout_write;
  logic                                                backoff_write;
  logic                                                age_limit_write;
  logic                                                limits_write;
  logic                                                slew_write;
  logic           [    TMPL_WORDS-1:0]                 tmpl_write;
  logic                                                tmpl_cfg_write;
  logic                                                pulse_width_write;
  logic                                                irq_status_write;
  logic                                                irq_enable_write;
  logic                                                snapshot_en;

  // Reserved bits of a written word are dropped
  // verilator lint_off UNUSEDSIGNAL
  ctrl_word_t                                          ctrl_wdata;
  backoff_word_t                                       backoff_wdata;
  limits_word_t                                        limits_wdata;
  slew_word_t                                          slew_wdata;
  tmpl_cfg_word_t                                      tmpl_cfg_wdata;
  // verilator lint_on UNUSEDSIGNAL
  logic           [       NUM_CMP-1:0]                 cmp_select;

  ctrl_t                                               ctrl_q;
  logic           [    APB_DATA_W-1:0]                 preset_lo_q;
  logic           [         CAL_W-1:0]                 tx_latency_q;
  logic           [         CAL_W-1:0]                 rx_latency_q;
  logic           [    HOP_COMP_W-1:0]                 hop_comp_q;
  logic           [ SYNC_PERIOD_W-1:0]                 sync_period_q;
  logic           [ROOT_TIMEOUT_W-1:0]                 root_timeout_q;
  backoff_word_t                                       backoff_q;
  logic           [         AGE_W-1:0]                 age_limit_q;
  limits_word_t                                        limits_q;
  slew_t                                               slew_q;
  logic           [    TMPL_WORDS-1:0][APB_DATA_W-1:0] tmpl_q;
  tmpl_cfg_t                                           tmpl_cfg_q;
  logic           [       PULSE_W-1:0]                 pulse_width_q;
  snapshot_t                                           snapshot_q;

  logic           [       NUM_IRQ-1:0]                 irq_event;
  logic           [       NUM_IRQ-1:0]                 irq_status_d;
  logic           [       NUM_IRQ-1:0]                 irq_status_q;
  logic           [       NUM_IRQ-1:0]                 irq_enable_d;
  logic           [       NUM_IRQ-1:0]                 irq_enable_q;
  logic                                                irq_q;

  status_word_t                                        status_word;
  stamp_hi_word_t                                      stamp_hi_word;

  // Decode the access phase
  assign access     = psel && penable && pready_q;
  assign write_en   = access && pwrite;
  assign read_en    = access && !pwrite;
  assign upper_zero = paddr[APB_ADDR_W-1:UPPER_LSB] == '0;
  assign word_index = paddr[UPPER_LSB-1:WORD_LSB];

  // Ready after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pready_q <= 1'b0;
    else pready_q <= 1'b1;
  end

  // Register the word decode in every cycle
  // APB3 holds paddr and pwrite from the setup phase through the access phase,
  // so the access phase finds its own decode here and prdata depends on flops
  // only. A read stays expected while its access phase waits for pready.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q   <= WORD_ID;
      mapped_q <= 1'b0;
      read_q   <= 1'b0;
    end else begin
      word_q   <= word_e'(word_index);
      mapped_q <= upper_zero && word_index <= WORD_LAST_CORR;
      read_q   <= psel && !pwrite && !(penable && pready_q);
    end
  end

  // Decode the word writes
  always_comb begin
    ctrl_write         = 1'b0;
    preset_write       = 1'b0;
    tx_latency_write   = 1'b0;
    rx_latency_write   = 1'b0;
    hop_comp_write     = 1'b0;
    sync_period_write  = 1'b0;
    root_timeout_write = 1'b0;
    backoff_write      = 1'b0;
    age_limit_write    = 1'b0;
    limits_write       = 1'b0;
    slew_write         = 1'b0;
    tmpl_write         = '0;
    tmpl_cfg_write     = 1'b0;
    pulse_width_write  = 1'b0;
    irq_status_write   = 1'b0;
    irq_enable_write   = 1'b0;
    regs_stamp_pop     = 1'b0;
    regs_timebase_cmd  = '0;
    if (write_en && mapped_q) begin
      case (word_q)
        WORD_CTRL:         ctrl_write = 1'b1;
        WORD_IRQ_STATUS:   irq_status_write = 1'b1;
        WORD_IRQ_ENABLE:   irq_enable_write = 1'b1;
        WORD_PRESET_LO:    preset_write = 1'b1;
        WORD_PRESET_HI:    regs_timebase_cmd.preset = !ctrl_q.enable;
        WORD_TX_LATENCY:   tx_latency_write = 1'b1;
        WORD_RX_LATENCY:   rx_latency_write = 1'b1;
        WORD_HOP_COMP:     hop_comp_write = 1'b1;
        WORD_SYNC_PERIOD:  sync_period_write = 1'b1;
        WORD_ROOT_TIMEOUT: root_timeout_write = 1'b1;
        WORD_BACKOFF:      backoff_write = 1'b1;
        WORD_AGE_LIMIT:    age_limit_write = 1'b1;
        WORD_LIMITS:       limits_write = 1'b1;
        WORD_SLEW:         slew_write = 1'b1;
        WORD_TMPL0:        tmpl_write[0] = 1'b1;
        WORD_TMPL1:        tmpl_write[1] = 1'b1;
        WORD_TMPL2:        tmpl_write[2] = 1'b1;
        WORD_TMPL3:        tmpl_write[3] = 1'b1;
        WORD_TMPL_CFG:     tmpl_cfg_write = 1'b1;
        WORD_STAMP_POP:    regs_stamp_pop = 1'b1;
        WORD_CMP0_LO:      regs_timebase_cmd.cmp_lo_write[0] = 1'b1;
        WORD_CMP0_HI:      regs_timebase_cmd.cmp_hi_write[0] = 1'b1;
        WORD_CMP0_PERIOD:  regs_timebase_cmd.cmp_period_write[0] = 1'b1;
        WORD_CMP1_LO:      regs_timebase_cmd.cmp_lo_write[1] = 1'b1;
        WORD_CMP1_HI:      regs_timebase_cmd.cmp_hi_write[1] = 1'b1;
        WORD_CMP1_PERIOD:  regs_timebase_cmd.cmp_period_write[1] = 1'b1;
        WORD_CMP_CTRL:     regs_timebase_cmd.arm_write = cmp_select;
        WORD_PULSE_WIDTH:  pulse_width_write = 1'b1;
        default:           ;
      endcase
    end
    regs_timebase_cmd.relock       = ctrl_write && ctrl_wdata.relock;
    regs_timebase_cmd.preset_value = {pwdata[LOCAL_HI_W-1:0], preset_lo_q};
    regs_timebase_cmd.arm_value    = pwdata[NUM_CMP-1:0];
    regs_timebase_cmd.wdata        = pwdata;
  end

  assign ctrl_wdata     = ctrl_word_t'(pwdata);
  assign backoff_wdata  = backoff_word_t'(pwdata);
  assign limits_wdata   = limits_word_t'(pwdata);
  assign slew_wdata     = slew_word_t'(pwdata);
  assign tmpl_cfg_wdata = tmpl_cfg_word_t'(pwdata);

  // Change the selected compare channels, or both when none is selected
  assign cmp_select     = (|pwdata[2*NUM_CMP-1:NUM_CMP]) ? pwdata[2*NUM_CMP-1:NUM_CMP] : '1;

  // Control and node ID
  cty_gated_reg #(
      .WIDTH($bits(ctrl_t)),
      .RESET(CTRL_RESET)
  ) u_ctrl (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ctrl_write),
      .d    ({ctrl_wdata.node_id, ctrl_wdata.root_eligible, ctrl_wdata.enable}),
      .q    (ctrl_q)
  );

  // Local counter preset
  cty_gated_reg #(
      .WIDTH(APB_DATA_W)
  ) u_preset_lo (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (preset_write),
      .d    (pwdata),
      .q    (preset_lo_q)
  );

  // Calibration
  cty_gated_reg #(
      .WIDTH(CAL_W)
  ) u_tx_latency (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (tx_latency_write),
      .d    (pwdata[CAL_W-1:0]),
      .q    (tx_latency_q)
  );

  cty_gated_reg #(
      .WIDTH(CAL_W)
  ) u_rx_latency (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (rx_latency_write),
      .d    (pwdata[CAL_W-1:0]),
      .q    (rx_latency_q)
  );

  cty_gated_reg #(
      .WIDTH(HOP_COMP_W)
  ) u_hop_comp (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (hop_comp_write),
      .d    (pwdata[HOP_COMP_W-1:0]),
      .q    (hop_comp_q)
  );

  // Flood timing
  cty_gated_reg #(
      .WIDTH(SYNC_PERIOD_W),
      .RESET(FLOOD_CFG_RESET.sync_period)
  ) u_sync_period (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sync_period_write),
      .d    (pwdata[SYNC_PERIOD_W-1:0]),
      .q    (sync_period_q)
  );

  cty_gated_reg #(
      .WIDTH(ROOT_TIMEOUT_W),
      .RESET(FLOOD_CFG_RESET.root_timeout)
  ) u_root_timeout (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (root_timeout_write),
      .d    (pwdata[ROOT_TIMEOUT_W-1:0]),
      .q    (root_timeout_q)
  );

  cty_gated_reg #(
      .WIDTH($bits(backoff_word_t)),
      .RESET(BACKOFF_RESET)
  ) u_backoff (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (backoff_write),
      .d    (backoff_wdata),
      .q    (backoff_q)
  );

  // Fit settings
  cty_gated_reg #(
      .WIDTH(AGE_W),
      .RESET(AGE_LIMIT_RESET)
  ) u_age_limit (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (age_limit_write),
      .d    (pwdata[AGE_W-1:0]),
      .q    (age_limit_q)
  );

  cty_gated_reg #(
      .WIDTH($bits(limits_word_t)),
      .RESET(LIMITS_RESET)
  ) u_limits (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (limits_write),
      .d    (limits_wdata),
      .q    (limits_q)
  );

  cty_gated_reg #(
      .WIDTH($bits(slew_t)),
      .RESET(SLEW_RESET)
  ) u_slew (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (slew_write),
      .d    ({slew_wdata.slew_max, slew_wdata.slew_shift}),
      .q    (slew_q)
  );

  // Header template
  for (genvar i = 0; i < TMPL_WORDS; i++) begin : g_tmpl
    cty_gated_reg #(
        .WIDTH(APB_DATA_W)
    ) u_tmpl (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (tmpl_write[i]),
        .d    (pwdata),
        .q    (tmpl_q[i])
    );
  end

  cty_gated_reg #(
      .WIDTH($bits(tmpl_cfg_t))
  ) u_tmpl_cfg (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (tmpl_cfg_write),
      .d    ({tmpl_cfg_wdata.mask, tmpl_cfg_wdata.len, tmpl_cfg_wdata.src_offset}),
      .q    (tmpl_cfg_q)
  );

  // Pulse width
  cty_gated_reg #(
      .WIDTH(PULSE_W)
  ) u_pulse_width (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pulse_width_write),
      .d    (pwdata[PULSE_W-1:0]),
      .q    (pulse_width_q)
  );

  // Drive the configuration
  assign regs_all_enable = ctrl_q.enable;

  assign regs_timebase_cfg = '{
          slew_shift: slew_q.slew_shift,
          slew_max: slew_q.slew_max,
          phase_alarm: limits_q.phase_alarm,
          pulse_width: pulse_width_q
      };

  assign regs_stamp_cfg = '{tx_latency: tx_latency_q, rx_latency: rx_latency_q};

  assign regs_all_template = '{
          bytes: tmpl_q,
          mask: tmpl_cfg_q.mask,
          len: tmpl_cfg_q.len,
          src_offset: tmpl_cfg_q.src_offset
      };

  assign regs_txins_cfg = '{hop_comp: hop_comp_q};

  assign regs_flood_cfg = '{
          node_id: ctrl_q.node_id,
          root_eligible: ctrl_q.root_eligible,
          sync_period: sync_period_q,
          root_timeout: root_timeout_q,
          backoff_unit: backoff_q.backoff_unit,
          backoff_exp: backoff_q.backoff_exp,
          max_retries: backoff_q.max_retries,
          hop_limit: backoff_q.hop_limit
      };

  assign regs_regress_cfg = '{age_limit: age_limit_q, outlier_limit: limits_q.outlier_limit};

  // Capture the snapshot on an NT_LO read
  assign snapshot_en = read_en && mapped_q && (word_q == WORD_NT_LO);

  cty_gated_reg #(
      .WIDTH($bits(snapshot_t))
  ) u_snapshot (
      .clk(clk),
      .rst_n(rst_n),
      .en(snapshot_en),
      .d({
        timebase_regs_status.network_time[AIR_TIME_W-1:APB_DATA_W], timebase_regs_status.local_time
      }),
      .q(snapshot_q)
  );

  // Collect interrupt events
  always_comb begin
    irq_event                     = '0;
    irq_event[IRQ_LOCK]           = timebase_regs_events.lock;
    irq_event[IRQ_PHASE_ALARM]    = timebase_regs_events.phase_alarm;
    irq_event[IRQ_TIME_STEP]      = timebase_regs_events.step;
    irq_event[IRQ_CMP0]           = timebase_regs_events.cmp_fire[0];
    irq_event[IRQ_CMP1]           = timebase_regs_events.cmp_fire[1];
    irq_event[IRQ_ROOT_CHANGE]    = flood_regs_events.root_change;
    irq_event[IRQ_TX_FAIL]        = flood_regs_events.tx_fail;
    irq_event[IRQ_STAMP_READY]    = stamp_regs_events.entry_ready;
    irq_event[IRQ_STAMP_OVERFLOW] = stamp_regs_events.overflow;
    irq_event[IRQ_FIT_DROP]       = regress_regs_fit.dropped;
    irq_event[IRQ_SYNC_ACCEPT]    = flood_regs_events.sync_accept;
    irq_event[IRQ_FCS_ERROR]      = stamp_regs_events.fcs_error;
    irq_event[IRQ_TX_DONE]        = flood_regs_events.tx_done;
    irq_event[IRQ_CCA_ABORT]      = flood_regs_events.cca_abort;
    irq_event[IRQ_SYNC_DROP]      = flood_regs_events.sync_drop;
    irq_event[IRQ_RADIO_ERROR]    = stamp_regs_events.radio_error;
  end

  // Update interrupt status and enable
  // An event wins over a clear in the same cycle, so no event is lost.
  always_comb begin
    irq_status_d = irq_status_q;
    irq_enable_d = irq_enable_q;
    if (irq_status_write) irq_status_d = irq_status_q & ~pwdata[NUM_IRQ-1:0];
    if (irq_enable_write) irq_enable_d = pwdata[NUM_IRQ-1:0];
    irq_status_d = irq_status_d | irq_event;
  end

  // Register the interrupt from the next state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign regs_host_irq = irq_q;

  // Pack the status words
  assign status_word = '{
          root: flood_regs_status.root,
          hop: flood_regs_status.hop,
          points: regress_regs_points,
          role: flood_regs_status.role,
          in_sync: timebase_regs_status.in_sync,
          locked: timebase_regs_status.locked
      };

  // Pass the head as it is, zero while no entry is ready
  assign stamp_hi_word = '{
          valid: stamp_regs_head.valid,
          reserved_hi: '0,
          is_tx: stamp_regs_head.is_tx,
          tag: stamp_regs_head.tag,
          reserved_lo: '0,
          stamp: stamp_regs_head.stamp[STAMP_W-1:APB_DATA_W]
      };

  // Select read data
  always_comb begin
    read_data = '0;
    if (read_q && mapped_q) begin
      case (word_q)
        WORD_ID: read_data = ID_VALUE;
        WORD_CTRL:
        read_data = ctrl_word_t'{
            node_id: ctrl_q.node_id,
            reserved: '0,
            relock: 1'b0,
            root_eligible: ctrl_q.root_eligible,
            enable: ctrl_q.enable
        };
        WORD_STATUS: read_data = status_word;
        WORD_IRQ_STATUS: read_data[NUM_IRQ-1:0] = irq_status_q;
        WORD_IRQ_ENABLE: read_data[NUM_IRQ-1:0] = irq_enable_q;
        WORD_NT_LO: read_data = timebase_regs_status.network_time[APB_DATA_W-1:0];
        WORD_NT_HI: read_data = snapshot_q.nt_hi;
        WORD_LOCAL_LO: read_data = snapshot_q.local_time[APB_DATA_W-1:0];
        WORD_LOCAL_HI: read_data[LOCAL_HI_W-1:0] = snapshot_q.local_time[LOCAL_W-1:APB_DATA_W];
        WORD_PRESET_LO: read_data = preset_lo_q;
        WORD_PRESET_HI: read_data = '0;
        WORD_RATE:
        read_data = {
          {(APB_DATA_W - RATE_W) {timebase_regs_status.rate[RATE_W-1]}}, timebase_regs_status.rate
        };
        WORD_PHASE_ERR: read_data = unsigned'(timebase_regs_status.phase_err);
        WORD_TX_LATENCY: read_data[CAL_W-1:0] = tx_latency_q;
        WORD_RX_LATENCY: read_data[CAL_W-1:0] = rx_latency_q;
        WORD_HOP_COMP: read_data[HOP_COMP_W-1:0] = hop_comp_q;
        WORD_SYNC_PERIOD: read_data[SYNC_PERIOD_W-1:0] = sync_period_q;
        WORD_ROOT_TIMEOUT: read_data[ROOT_TIMEOUT_W-1:0] = root_timeout_q;
        WORD_BACKOFF: read_data = backoff_q;
        WORD_AGE_LIMIT: read_data[AGE_W-1:0] = age_limit_q;
        WORD_LIMITS: read_data = limits_q;
        WORD_SLEW:
        read_data = slew_word_t'{
            slew_max: slew_q.slew_max,
            reserved: '0,
            slew_shift: slew_q.slew_shift
        };
        WORD_TMPL0: read_data = tmpl_q[0];
        WORD_TMPL1: read_data = tmpl_q[1];
        WORD_TMPL2: read_data = tmpl_q[2];
        WORD_TMPL3: read_data = tmpl_q[3];
        WORD_TMPL_CFG:
        read_data = tmpl_cfg_word_t'{
            reserved_hi: '0,
            src_offset: tmpl_cfg_q.src_offset,
            reserved_lo: '0,
            len: tmpl_cfg_q.len,
            mask: tmpl_cfg_q.mask
        };
        WORD_STAMP_LO: read_data = stamp_regs_head.stamp[APB_DATA_W-1:0];
        WORD_STAMP_HI: read_data = stamp_hi_word;
        WORD_STAMP_POP: read_data = '0;
        WORD_CMP0_LO: read_data = timebase_regs_status.cmp_value[0][APB_DATA_W-1:0];
        WORD_CMP0_HI:
        read_data[LOCAL_HI_W-1:0] = timebase_regs_status.cmp_value[0][LOCAL_W-1:APB_DATA_W];
        WORD_CMP0_PERIOD: read_data = timebase_regs_status.cmp_period[0];
        WORD_CMP1_LO: read_data = timebase_regs_status.cmp_value[1][APB_DATA_W-1:0];
        WORD_CMP1_HI:
        read_data[LOCAL_HI_W-1:0] = timebase_regs_status.cmp_value[1][LOCAL_W-1:APB_DATA_W];
        WORD_CMP1_PERIOD: read_data = timebase_regs_status.cmp_period[1];
        WORD_CMP_CTRL: read_data[NUM_CMP-1:0] = timebase_regs_status.cmp_armed;
        WORD_PULSE_WIDTH: read_data[PULSE_W-1:0] = pulse_width_q;
        WORD_LAST_HOP: read_data[HOP_W-1:0] = flood_regs_status.last_hop;
        WORD_LAST_CORR: read_data = flood_regs_status.last_corr;
        default: ;
      endcase
    end
  end

  // Drive the response
  assign pready  = pready_q;
  assign prdata  = read_data;
  assign pslverr = access && !mapped_q;

endmodule
