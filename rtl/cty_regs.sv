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
    // Only the dropped flag of a fit outcome is counted here
    // verilator lint_off UNUSEDSIGNAL
    input fit_event_t                      regress_regs_fit,
    // verilator lint_on UNUSEDSIGNAL
    input logic             [POINTS_W-1:0] regress_regs_points
);

  // Register addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_NODE_ID = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_NT_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_NT_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOCAL_LO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOCAL_HI = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_PRESET_LO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_PRESET_HI = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_RATE = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_PHASE_ERR = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TX_LATENCY = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_RX_LATENCY = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_HOP_COMP = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_SYNC_PERIOD = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_ROOT_TIMEOUT = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_BACKOFF = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_HOP_LIMIT = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_AGE_LIMIT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_OUTLIER_LIMIT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLEW = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_PHASE_ALARM = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TMPL0 = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_TMPL1 = 12'h074;
  localparam logic [APB_ADDR_W-1:0] ADDR_TMPL2 = 12'h078;
  localparam logic [APB_ADDR_W-1:0] ADDR_TMPL3 = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TMPL_MASK = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_TMPL_CFG = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAMP_LO = 12'h090;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAMP_HI = 12'h094;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAMP_POP = 12'h098;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMP0_LO = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMP0_HI = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMP0_PERIOD = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMP1_LO = 12'h0AC;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMP1_HI = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMP1_PERIOD = 12'h0B4;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMP_CTRL = 12'h0B8;
  localparam logic [APB_ADDR_W-1:0] ADDR_PULSE_WIDTH = 12'h0BC;
  localparam logic [APB_ADDR_W-1:0] ADDR_LAST_HOP = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_LAST_CORR = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT0 = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT1 = 12'h0D4;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT2 = 12'h0D8;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT3 = 12'h0DC;

  // Constant registers
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4354_5355;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // Field positions
  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_ROOT_ELIGIBLE_BIT = 1;
  localparam int unsigned CTRL_RELOCK_BIT = 2;
  localparam int unsigned STATUS_LOCKED_BIT = 0;
  localparam int unsigned STATUS_IN_SYNC_BIT = 1;
  localparam int unsigned STATUS_ROLE_LSB = 2;
  localparam int unsigned STATUS_POINTS_LSB = 4;
  localparam int unsigned STATUS_HOP_LSB = 8;
  localparam int unsigned STATUS_ROOT_LSB = 16;
  localparam int unsigned BACKOFF_EXP_LSB = 16;
  localparam int unsigned MAX_RETRIES_LSB = 24;
  localparam int unsigned SLEW_MAX_LSB = 16;
  localparam int unsigned SRC_OFFSET_LSB = 8;
  localparam int unsigned STAMP_HI_W = STAMP_W - APB_DATA_W;
  localparam int unsigned STAMP_TAG_LSB = 24;
  localparam int unsigned STAMP_TX_BIT = 28;
  localparam int unsigned STAMP_VALID_BIT = 31;
  localparam int unsigned LOCAL_HI_W = LOCAL_W - APB_DATA_W;
  localparam int unsigned NT_HI_W = AIR_TIME_W - APB_DATA_W;
  localparam int unsigned CNT_HI_LSB = 16;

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
  localparam int unsigned NUM_IRQ = 11;

  // Event counters, two per register word
  localparam int unsigned CNT_SYNC_ACCEPT = 0;
  localparam int unsigned CNT_FCS_ERROR = 1;
  localparam int unsigned CNT_TX_DONE = 2;
  localparam int unsigned CNT_CCA_ABORT = 3;
  localparam int unsigned CNT_FIT_DROP = 4;
  localparam int unsigned CNT_SYNC_DROP = 5;
  localparam int unsigned CNT_RADIO_ERROR = 6;
  localparam int unsigned NUM_CNT = 7;

  typedef logic [APB_DATA_W/BYTE_W-1:0][BYTE_W-1:0] template_word_t;

  // Reset values
  localparam timebase_cfg_t TIMEBASE_CFG_RESET = '{
      slew_shift: 12,
      slew_max: '1,
      phase_alarm: 80,
      pulse_width: '0
  };
  localparam flood_cfg_t FLOOD_CFG_RESET = '{
      node_id: '0,
      root_eligible: 1'b0,
      sync_period: 80_000_000,
      root_timeout: 400_000_000,
      backoff_unit: 'h50,
      backoff_exp: 4,
      max_retries: 3,
      hop_limit: 8
  };
  localparam regress_cfg_t REGRESS_CFG_RESET = '{age_limit: 'h1_DCD6, outlier_limit: 512};

  logic                                      access;
  logic                                      write_en;
  logic                                      read_en;
  logic          [APB_ADDR_W-1:0]            addr;
  logic          [APB_DATA_W-1:0]            read_data;
  logic                                      mapped;

  logic                                      pready_q;
  logic                                      enable_q;
  timebase_cfg_t                             timebase_cfg_q;
  stamp_cfg_t                                stamp_cfg_q;
  template_t                                 template_q;
  txins_cfg_t                                txins_cfg_q;
  flood_cfg_t                                flood_cfg_q;
  regress_cfg_t                              regress_cfg_q;
  logic          [APB_DATA_W-1:0]            preset_lo_q;
  logic          [LOCAL_HI_W-1:0]            preset_hi_q;

  logic                                      snapshot_en;
  logic          [   NT_HI_W-1:0]            snap_nt_hi_q;
  local_t                                    snap_local_q;

  logic          [   NUM_IRQ-1:0]            irq_event;
  logic          [   NUM_IRQ-1:0]            irq_status_d;
  logic          [   NUM_IRQ-1:0]            irq_status_q;
  logic          [   NUM_IRQ-1:0]            irq_enable_d;
  logic          [   NUM_IRQ-1:0]            irq_enable_q;
  logic                                      irq_q;

  logic          [   NUM_CNT-1:0]            count_inc;
  logic          [   NUM_CNT-1:0]            count_clear;
  logic          [   NUM_CNT-1:0][CNT_W-1:0] count_q;

  // Decode the access phase
  assign access   = psel && penable && pready_q;
  assign write_en = access && pwrite;
  assign read_en  = access && !pwrite;
  assign addr     = {paddr[APB_ADDR_W-1:2], 2'b00};

  // Ready after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pready_q <= 1'b0;
    else pready_q <= 1'b1;
  end

  // Control and node configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q    <= 1'b0;
      flood_cfg_q <= FLOOD_CFG_RESET;
    end else if (write_en) begin
      case (addr)
        ADDR_CTRL: begin
          enable_q                  <= pwdata[CTRL_ENABLE_BIT];
          flood_cfg_q.root_eligible <= pwdata[CTRL_ROOT_ELIGIBLE_BIT];
        end
        ADDR_NODE_ID:      flood_cfg_q.node_id <= pwdata[NODE_ID_W-1:0];
        ADDR_SYNC_PERIOD:  flood_cfg_q.sync_period <= pwdata[TIMER_W-1:0];
        ADDR_ROOT_TIMEOUT: flood_cfg_q.root_timeout <= pwdata[TIMER_W-1:0];
        ADDR_BACKOFF: begin
          flood_cfg_q.backoff_unit <= pwdata[BACKOFF_UNIT_W-1:0];
          flood_cfg_q.backoff_exp  <= pwdata[BACKOFF_EXP_LSB+:BACKOFF_EXP_W];
          flood_cfg_q.max_retries  <= pwdata[MAX_RETRIES_LSB+:RETRY_W];
        end
        ADDR_HOP_LIMIT:    flood_cfg_q.hop_limit <= pwdata[HOP_W-1:0];
        default:           ;
      endcase
    end
  end

  // Timebase, stamp and TX configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase_cfg_q <= TIMEBASE_CFG_RESET;
      stamp_cfg_q    <= '0;
      txins_cfg_q    <= '0;
      regress_cfg_q  <= REGRESS_CFG_RESET;
      preset_lo_q    <= '0;
      preset_hi_q    <= '0;
    end else if (write_en) begin
      case (addr)
        ADDR_PRESET_LO:     preset_lo_q <= pwdata;
        ADDR_PRESET_HI:     preset_hi_q <= pwdata[LOCAL_HI_W-1:0];
        ADDR_TX_LATENCY:    stamp_cfg_q.tx_latency <= pwdata[CAL_W-1:0];
        ADDR_RX_LATENCY:    stamp_cfg_q.rx_latency <= pwdata[CAL_W-1:0];
        ADDR_HOP_COMP:      txins_cfg_q.hop_comp <= pwdata[HOP_COMP_W-1:0];
        ADDR_AGE_LIMIT:     regress_cfg_q.age_limit <= pwdata[AGE_W-1:0];
        ADDR_OUTLIER_LIMIT: regress_cfg_q.outlier_limit <= pwdata[OUTLIER_W-1:0];
        ADDR_SLEW: begin
          timebase_cfg_q.slew_shift <= pwdata[SLEW_SHIFT_W-1:0];
          timebase_cfg_q.slew_max   <= pwdata[SLEW_MAX_LSB+:SLEW_MAX_W];
        end
        ADDR_PHASE_ALARM:   timebase_cfg_q.phase_alarm <= pwdata[ALARM_W-1:0];
        ADDR_PULSE_WIDTH:   timebase_cfg_q.pulse_width <= pwdata[PULSE_W-1:0];
        default:            ;
      endcase
    end
  end

  // Header template
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      template_q <= '0;
    end else if (write_en) begin
      case (addr)
        ADDR_TMPL0:     template_q.bytes[3:0] <= template_word_t'(pwdata);
        ADDR_TMPL1:     template_q.bytes[7:4] <= template_word_t'(pwdata);
        ADDR_TMPL2:     template_q.bytes[11:8] <= template_word_t'(pwdata);
        ADDR_TMPL3:     template_q.bytes[15:12] <= template_word_t'(pwdata);
        ADDR_TMPL_MASK: template_q.mask <= pwdata[TMPL_BYTES-1:0];
        ADDR_TMPL_CFG: begin
          template_q.len        <= pwdata[TMPL_LEN_W-1:0];
          template_q.src_offset <= pwdata[SRC_OFFSET_LSB+:TMPL_IDX_W];
        end
        default:        ;
      endcase
    end
  end

  assign regs_all_enable   = enable_q;
  assign regs_timebase_cfg = timebase_cfg_q;
  assign regs_stamp_cfg    = stamp_cfg_q;
  assign regs_all_template = template_q;
  assign regs_txins_cfg    = txins_cfg_q;
  assign regs_flood_cfg    = flood_cfg_q;
  assign regs_regress_cfg  = regress_cfg_q;

  // Issue timebase commands and the stamp pop
  // The commands act at the edge that ends the access phase, so a preset
  // is read back from the counter in the next cycle. A PRESET_HI write
  // while enabled only updates the register, so the load is not issued.
  always_comb begin
    regs_timebase_cmd = '0;
    regs_timebase_cmd.wdata = pwdata;
    regs_timebase_cmd.preset_value = {pwdata[LOCAL_HI_W-1:0], preset_lo_q};
    regs_timebase_cmd.arm_value = pwdata[NUM_CMP-1:0];
    if (write_en) begin
      case (addr)
        ADDR_CTRL:        regs_timebase_cmd.relock = pwdata[CTRL_RELOCK_BIT];
        ADDR_PRESET_HI:   regs_timebase_cmd.preset = !enable_q;
        ADDR_CMP0_LO:     regs_timebase_cmd.cmp_lo_write[0] = 1'b1;
        ADDR_CMP0_HI:     regs_timebase_cmd.cmp_hi_write[0] = 1'b1;
        ADDR_CMP0_PERIOD: regs_timebase_cmd.cmp_period_write[0] = 1'b1;
        ADDR_CMP1_LO:     regs_timebase_cmd.cmp_lo_write[1] = 1'b1;
        ADDR_CMP1_HI:     regs_timebase_cmd.cmp_hi_write[1] = 1'b1;
        ADDR_CMP1_PERIOD: regs_timebase_cmd.cmp_period_write[1] = 1'b1;
        ADDR_CMP_CTRL:    regs_timebase_cmd.arm_write = '1;
        default:          ;
      endcase
    end
  end

  assign regs_stamp_pop = write_en && (addr == ADDR_STAMP_POP);

  // Capture the snapshot on an NT_LO read
  assign snapshot_en = read_en && (addr == ADDR_NT_LO);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_nt_hi_q <= '0;
      snap_local_q <= '0;
    end else if (snapshot_en) begin
      snap_nt_hi_q <= timebase_regs_status.network_time[AIR_TIME_W-1:APB_DATA_W];
      snap_local_q <= timebase_regs_status.local_time;
    end
  end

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
  end

  // Update interrupt status and enable
  // An event wins over a clear in the same cycle, so no event is lost.
  always_comb begin
    irq_status_d = irq_status_q;
    irq_enable_d = irq_enable_q;
    if (write_en && (addr == ADDR_IRQ_STATUS)) irq_status_d = irq_status_q & ~pwdata[NUM_IRQ-1:0];
    if (write_en && (addr == ADDR_IRQ_ENABLE)) irq_enable_d = pwdata[NUM_IRQ-1:0];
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

  // Collect counter increments and clears
  always_comb begin
    count_inc                  = '0;
    count_inc[CNT_SYNC_ACCEPT] = flood_regs_events.sync_accept;
    count_inc[CNT_FCS_ERROR]   = stamp_regs_events.fcs_error;
    count_inc[CNT_TX_DONE]     = flood_regs_events.tx_done;
    count_inc[CNT_CCA_ABORT]   = flood_regs_events.cca_abort;
    count_inc[CNT_FIT_DROP]    = regress_regs_fit.dropped;
    count_inc[CNT_SYNC_DROP]   = flood_regs_events.sync_drop;
    count_inc[CNT_RADIO_ERROR] = stamp_regs_events.radio_error;

    count_clear                = '0;
    if (write_en) begin
      case (addr)
        ADDR_CNT0: begin
          count_clear[CNT_SYNC_ACCEPT] = 1'b1;
          count_clear[CNT_FCS_ERROR]   = 1'b1;
        end
        ADDR_CNT1: begin
          count_clear[CNT_TX_DONE]   = 1'b1;
          count_clear[CNT_CCA_ABORT] = 1'b1;
        end
        ADDR_CNT2: begin
          count_clear[CNT_FIT_DROP]  = 1'b1;
          count_clear[CNT_SYNC_DROP] = 1'b1;
        end
        ADDR_CNT3: count_clear[CNT_RADIO_ERROR] = 1'b1;
        default:   ;
      endcase
    end
  end

  // Count with saturation
  for (genvar i = 0; i < NUM_CNT; i++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) count_q[i] <= '0;
      else if (count_clear[i]) count_q[i] <= '0;
      else if (count_inc[i] && !(&count_q[i])) count_q[i] <= count_q[i] + 1'b1;
    end
  end

  // Select read data
  always_comb begin
    read_data = '0;
    mapped    = 1'b1;
    case (addr)
      ADDR_ID: read_data = ID_VALUE;
      ADDR_VERSION: read_data = VERSION_VALUE;
      ADDR_CTRL: begin
        read_data[CTRL_ENABLE_BIT]        = enable_q;
        read_data[CTRL_ROOT_ELIGIBLE_BIT] = flood_cfg_q.root_eligible;
      end
      ADDR_NODE_ID: read_data[NODE_ID_W-1:0] = flood_cfg_q.node_id;
      ADDR_STATUS: begin
        read_data[STATUS_LOCKED_BIT]              = timebase_regs_status.locked;
        read_data[STATUS_IN_SYNC_BIT]             = timebase_regs_status.in_sync;
        read_data[STATUS_ROLE_LSB+:$bits(role_e)] = flood_regs_status.role;
        read_data[STATUS_POINTS_LSB+:POINTS_W]    = regress_regs_points;
        read_data[STATUS_HOP_LSB+:HOP_W]          = flood_regs_status.hop;
        read_data[STATUS_ROOT_LSB+:NODE_ID_W]     = flood_regs_status.root;
      end
      ADDR_IRQ_STATUS: read_data[NUM_IRQ-1:0] = irq_status_q;
      ADDR_IRQ_ENABLE: read_data[NUM_IRQ-1:0] = irq_enable_q;
      ADDR_NT_LO: read_data = timebase_regs_status.network_time[APB_DATA_W-1:0];
      ADDR_NT_HI: read_data = snap_nt_hi_q;
      ADDR_LOCAL_LO: read_data = snap_local_q[APB_DATA_W-1:0];
      ADDR_LOCAL_HI: read_data[LOCAL_HI_W-1:0] = snap_local_q[LOCAL_W-1:APB_DATA_W];
      ADDR_PRESET_LO: read_data = preset_lo_q;
      ADDR_PRESET_HI: read_data[LOCAL_HI_W-1:0] = preset_hi_q;
      ADDR_RATE:
      read_data = {
        {(APB_DATA_W - RATE_W) {timebase_regs_status.rate[RATE_W-1]}}, timebase_regs_status.rate
      };
      ADDR_PHASE_ERR: read_data = unsigned'(timebase_regs_status.phase_err);
      ADDR_TX_LATENCY: read_data[CAL_W-1:0] = stamp_cfg_q.tx_latency;
      ADDR_RX_LATENCY: read_data[CAL_W-1:0] = stamp_cfg_q.rx_latency;
      ADDR_HOP_COMP: read_data[HOP_COMP_W-1:0] = txins_cfg_q.hop_comp;
      ADDR_SYNC_PERIOD: read_data[TIMER_W-1:0] = flood_cfg_q.sync_period;
      ADDR_ROOT_TIMEOUT: read_data[TIMER_W-1:0] = flood_cfg_q.root_timeout;
      ADDR_BACKOFF: begin
        read_data[BACKOFF_UNIT_W-1:0]             = flood_cfg_q.backoff_unit;
        read_data[BACKOFF_EXP_LSB+:BACKOFF_EXP_W] = flood_cfg_q.backoff_exp;
        read_data[MAX_RETRIES_LSB+:RETRY_W]       = flood_cfg_q.max_retries;
      end
      ADDR_HOP_LIMIT: read_data[HOP_W-1:0] = flood_cfg_q.hop_limit;
      ADDR_AGE_LIMIT: read_data[AGE_W-1:0] = regress_cfg_q.age_limit;
      ADDR_OUTLIER_LIMIT: read_data[OUTLIER_W-1:0] = regress_cfg_q.outlier_limit;
      ADDR_SLEW: begin
        read_data[SLEW_SHIFT_W-1:0]         = timebase_cfg_q.slew_shift;
        read_data[SLEW_MAX_LSB+:SLEW_MAX_W] = timebase_cfg_q.slew_max;
      end
      ADDR_PHASE_ALARM: read_data[ALARM_W-1:0] = timebase_cfg_q.phase_alarm;
      ADDR_TMPL0: read_data = APB_DATA_W'(template_q.bytes[3:0]);
      ADDR_TMPL1: read_data = APB_DATA_W'(template_q.bytes[7:4]);
      ADDR_TMPL2: read_data = APB_DATA_W'(template_q.bytes[11:8]);
      ADDR_TMPL3: read_data = APB_DATA_W'(template_q.bytes[15:12]);
      ADDR_TMPL_MASK: read_data[TMPL_BYTES-1:0] = template_q.mask;
      ADDR_TMPL_CFG: begin
        read_data[TMPL_LEN_W-1:0]             = template_q.len;
        read_data[SRC_OFFSET_LSB+:TMPL_IDX_W] = template_q.src_offset;
      end

      // Show the head only while an entry is ready
      ADDR_STAMP_LO: begin
        if (stamp_regs_head.valid) read_data = stamp_regs_head.stamp[APB_DATA_W-1:0];
      end
      ADDR_STAMP_HI: begin
        if (stamp_regs_head.valid) begin
          read_data[STAMP_HI_W-1:0]       = stamp_regs_head.stamp[STAMP_W-1:APB_DATA_W];
          read_data[STAMP_TAG_LSB+:TAG_W] = stamp_regs_head.tag;
          read_data[STAMP_TX_BIT]         = stamp_regs_head.is_tx;
          read_data[STAMP_VALID_BIT]      = 1'b1;
        end
      end
      ADDR_STAMP_POP: read_data = '0;

      ADDR_CMP0_LO: read_data = timebase_regs_status.cmp_value[0][APB_DATA_W-1:0];
      ADDR_CMP0_HI:
      read_data[LOCAL_HI_W-1:0] = timebase_regs_status.cmp_value[0][LOCAL_W-1:APB_DATA_W];
      ADDR_CMP0_PERIOD: read_data = timebase_regs_status.cmp_period[0];
      ADDR_CMP1_LO: read_data = timebase_regs_status.cmp_value[1][APB_DATA_W-1:0];
      ADDR_CMP1_HI:
      read_data[LOCAL_HI_W-1:0] = timebase_regs_status.cmp_value[1][LOCAL_W-1:APB_DATA_W];
      ADDR_CMP1_PERIOD: read_data = timebase_regs_status.cmp_period[1];
      ADDR_CMP_CTRL: read_data[NUM_CMP-1:0] = timebase_regs_status.cmp_armed;
      ADDR_PULSE_WIDTH: read_data[PULSE_W-1:0] = timebase_cfg_q.pulse_width;
      ADDR_LAST_HOP: read_data[HOP_W-1:0] = flood_regs_status.last_hop;
      ADDR_LAST_CORR: read_data = flood_regs_status.last_corr;
      ADDR_CNT0: begin
        read_data[CNT_W-1:0]         = count_q[CNT_SYNC_ACCEPT];
        read_data[CNT_HI_LSB+:CNT_W] = count_q[CNT_FCS_ERROR];
      end
      ADDR_CNT1: begin
        read_data[CNT_W-1:0]         = count_q[CNT_TX_DONE];
        read_data[CNT_HI_LSB+:CNT_W] = count_q[CNT_CCA_ABORT];
      end
      ADDR_CNT2: begin
        read_data[CNT_W-1:0]         = count_q[CNT_FIT_DROP];
        read_data[CNT_HI_LSB+:CNT_W] = count_q[CNT_SYNC_DROP];
      end
      ADDR_CNT3: read_data[CNT_W-1:0] = count_q[CNT_RADIO_ERROR];
      default: mapped = 1'b0;
    endcase
  end

  // Drive the response
  assign pready  = pready_q;
  assign prdata  = read_en ? read_data : '0;
  assign pslverr = access && !mapped;

endmodule
