// Clarity-TSU shared definitions

package cty_pkg;

  // Time widths
  localparam int unsigned LOCAL_W = 48;
  localparam int unsigned PHASE_W = 6;
  localparam int unsigned STAMP_W = LOCAL_W + PHASE_W;
  localparam int unsigned NT_FRAC_W = 40;
  localparam int unsigned NT_W = LOCAL_W + NT_FRAC_W;
  localparam int unsigned AIR_FRAC_W = 16;
  localparam int unsigned AIR_TIME_W = LOCAL_W + AIR_FRAC_W;
  localparam int unsigned CORR_INT_W = 16;
  localparam int unsigned CORR_W = CORR_INT_W + AIR_FRAC_W;
  localparam int unsigned RATE_W = 30;
  localparam int unsigned CAL_W = 24;
  localparam int unsigned HOP_COMP_W = 16;

  // Protocol widths
  localparam int unsigned NODE_ID_W = 16;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned HOP_W = 8;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned POINT_ID_W = 8;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned PHR_LEN_W = 7;

  // Header template
  localparam int unsigned TMPL_BYTES = 16;
  localparam int unsigned TMPL_LEN_W = 5;
  localparam int unsigned TMPL_IDX_W = 4;
  localparam int unsigned TMPL_MIN_LEN = 3;
  localparam int unsigned MAC_SEQ_OFFSET = 2;

  // Sync payload layout, offsets from the end of the header
  localparam int unsigned PAY_ROOT_OFFSET = 0;
  localparam int unsigned PAY_SEQ_OFFSET = 2;
  localparam int unsigned PAY_HOP_OFFSET = 4;
  localparam int unsigned PAY_TIME_OFFSET = 5;
  localparam int unsigned PAY_CORR_OFFSET = 13;
  localparam int unsigned PAY_BYTES = 17;
  localparam int unsigned FCS_BYTES = 2;
  localparam int unsigned SYNC_EXTRA_BYTES = PAY_BYTES + FCS_BYTES;

  // Stamp queue
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_IDX_W = 2;

  // Regression
  localparam int unsigned TABLE_DEPTH = 8;
  localparam int unsigned POINTS_W = 4;
  localparam int unsigned APPLY_DELAY = 4000;
  localparam int unsigned FIT_MARGIN = 200;

  // Host-visible widths
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned TIMER_W = 24;
  localparam int unsigned TIMER_UNIT_SHIFT = 8;
  localparam int unsigned BACKOFF_UNIT_W = 16;
  localparam int unsigned BACKOFF_EXP_W = 4;
  localparam int unsigned RETRY_W = 4;
  localparam int unsigned AGE_W = 20;
  localparam int unsigned AGE_UNIT_SHIFT = 16;
  localparam int unsigned OUTLIER_W = 16;
  localparam int unsigned SLEW_SHIFT_W = 5;
  localparam int unsigned SLEW_MAX_W = 16;
  localparam int unsigned SLEW_MAX_SHIFT = 24;
  localparam int unsigned ALARM_W = 16;
  localparam int unsigned PHASE_ERR_W = 32;
  localparam int unsigned CMP_PERIOD_W = 32;
  localparam int unsigned PULSE_W = 16;
  localparam int unsigned NUM_CMP = 2;

  // Time formats
  typedef logic [LOCAL_W-1:0] local_t;

  typedef struct packed {
    logic [LOCAL_W-1:0] tick;
    logic [PHASE_W-1:0] phase;
  } stamp_t;

  typedef struct packed {
    logic [LOCAL_W-1:0]   tick;
    logic [NT_FRAC_W-1:0] frac;
  } nt_t;

  typedef struct packed {
    logic [LOCAL_W-1:0]    tick;
    logic [AIR_FRAC_W-1:0] frac;
  } air_time_t;

  typedef struct packed {
    logic signed [CORR_INT_W-1:0] tick;
    logic [AIR_FRAC_W-1:0]        frac;
  } corr_t;

  typedef logic signed [RATE_W-1:0] rate_t;

  // Node roles
  typedef enum logic [1:0] {
    ROLE_UNSYNCED = 2'd0,
    ROLE_FOLLOWER = 2'd1,
    ROLE_ROOT     = 2'd2
  } role_e;

  // Sync payload fields
  typedef struct packed {
    logic [NODE_ID_W-1:0] src;
    logic [NODE_ID_W-1:0] root;
    logic [SEQ_W-1:0]     seq;
    logic [HOP_W-1:0]     hop;
    air_time_t            time_field;
    corr_t                corr;
  } sync_fields_t;

  // Frame start, stamp to rxparse
  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
  } rx_start_t;

  // Frame verdict, rxparse to stamp
  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    logic             fcs_ok;
    logic             is_sync;
    sync_fields_t     fields;
  } verdict_t;

  // Good sync frame with its stamp, stamp to flood
  typedef struct packed {
    logic         valid;
    logic         stamp_found;
    stamp_t       stamp;
    sync_fields_t fields;
  } sync_rx_t;

  // Regression point, flood to regress
  typedef struct packed {
    logic                  valid;
    logic [EPOCH_W-1:0]    epoch;
    logic [POINT_ID_W-1:0] id;
    stamp_t                x;
    air_time_t             t;
  } point_t;

  // Fit result, regress to timebase
  typedef struct packed {
    logic                  valid;
    logic [EPOCH_W-1:0]    epoch;
    logic [POINT_ID_W-1:0] id;
    logic [POINTS_W-1:0]   points;
    rate_t                 rate;
    local_t                apply_at;
    air_time_t             target;
  } fit_t;

  // Fit outcome, one cycle; applied by the timebase, dropped by the regression
  typedef struct packed {
    logic                  applied;
    logic                  dropped;
    logic [EPOCH_W-1:0]    epoch;
    logic [POINT_ID_W-1:0] id;
  } fit_event_t;

  // Timebase state, timebase to flood
  typedef struct packed {
    logic locked;
    logic in_sync;
  } sync_state_t;

  // Time port, timebase to the TSCH scheduler
  typedef struct packed {
    local_t network_time;
    logic   sync;
    logic   step;
  } time_port_t;

  // TX request, flood to txins
  typedef struct packed {
    logic [NODE_ID_W-1:0] root;
    logic [SEQ_W-1:0]     seq;
    logic [HOP_W-1:0]     hop;
    corr_t                corr;
  } tx_req_t;

  // TX frame progress, txins to stamp and flood
  typedef struct packed {
    logic active;
    logic done;
    logic aborted;
    logic rejected;
  } tx_state_t;

  // TX events, stamp to txins
  typedef struct packed {
    logic      time_valid;
    air_time_t time_field;
    logic      abort;
  } tx_stamp_t;

  // Stamp queue head, stamp to regs
  typedef struct packed {
    logic             valid;
    logic             is_tx;
    logic [TAG_W-1:0] tag;
    stamp_t           stamp;
  } queue_head_t;

  // Configuration, regs to units
  typedef struct packed {
    logic [SLEW_SHIFT_W-1:0] slew_shift;
    logic [SLEW_MAX_W-1:0]   slew_max;
    logic [ALARM_W-1:0]      phase_alarm;
    logic [PULSE_W-1:0]      pulse_width;
  } timebase_cfg_t;

  typedef struct packed {
    logic [CAL_W-1:0] tx_latency;
    logic [CAL_W-1:0] rx_latency;
  } stamp_cfg_t;

  typedef struct packed {
    logic [TMPL_BYTES-1:0][BYTE_W-1:0] bytes;
    logic [TMPL_BYTES-1:0]             mask;
    logic [TMPL_LEN_W-1:0]             len;
    logic [TMPL_IDX_W-1:0]             src_offset;
  } template_t;

  typedef struct packed {logic [HOP_COMP_W-1:0] hop_comp;} txins_cfg_t;

  typedef struct packed {
    logic [NODE_ID_W-1:0]      node_id;
    logic                      root_eligible;
    logic [TIMER_W-1:0]        sync_period;
    logic [TIMER_W-1:0]        root_timeout;
    logic [BACKOFF_UNIT_W-1:0] backoff_unit;
    logic [BACKOFF_EXP_W-1:0]  backoff_exp;
    logic [RETRY_W-1:0]        max_retries;
    logic [HOP_W-1:0]          hop_limit;
  } flood_cfg_t;

  typedef struct packed {
    logic [AGE_W-1:0]     age_limit;
    logic [OUTLIER_W-1:0] outlier_limit;
  } regress_cfg_t;

  // Host commands, regs to timebase
  typedef struct packed {
    logic                  relock;
    logic                  preset;
    local_t                preset_value;
    logic [NUM_CMP-1:0]    cmp_lo_write;
    logic [NUM_CMP-1:0]    cmp_hi_write;
    logic [NUM_CMP-1:0]    cmp_period_write;
    logic [NUM_CMP-1:0]    arm_write;
    logic [NUM_CMP-1:0]    arm_value;
    logic [APB_DATA_W-1:0] wdata;
  } timebase_cmd_t;

  // Timebase state, timebase to regs
  typedef struct packed {
    logic                                 locked;
    logic                                 in_sync;
    rate_t                                rate;
    logic signed [PHASE_ERR_W-1:0]        phase_err;
    local_t                               local_time;
    air_time_t                            network_time;
    logic [NUM_CMP-1:0][LOCAL_W-1:0]      cmp_value;
    logic [NUM_CMP-1:0][CMP_PERIOD_W-1:0] cmp_period;
    logic [NUM_CMP-1:0]                   cmp_armed;
  } timebase_status_t;

  // Timebase events, one cycle each
  typedef struct packed {
    logic               lock;
    logic               phase_alarm;
    logic               step;
    logic [NUM_CMP-1:0] cmp_fire;
  } timebase_events_t;

  // Flood state, flood to regs
  typedef struct packed {
    role_e                role;
    logic [NODE_ID_W-1:0] root;
    logic [HOP_W-1:0]     hop;
    logic [HOP_W-1:0]     last_hop;
    corr_t                last_corr;
  } flood_status_t;

  // Flood events, one cycle each
  typedef struct packed {
    logic root_change;
    logic sync_accept;
    logic sync_drop;
    logic tx_fail;
    logic tx_done;
    logic cca_abort;
  } flood_events_t;

  // Stamp events, one cycle each
  typedef struct packed {
    logic entry_ready;
    logic overflow;
    logic fcs_error;
    logic radio_error;
  } stamp_events_t;

  // Add with a ripple carry, the smallest adder, where it fits the cycle.
  // Callers pass narrower operands zero-extended and keep the low bits.
  function automatic logic [AIR_TIME_W-1:0] ripple_add(logic [AIR_TIME_W-1:0] a,
                                                       logic [AIR_TIME_W-1:0] b, logic carry_in);
    logic carry;
    carry = carry_in;
    for (int i = 0; i < AIR_TIME_W; i++) begin
      ripple_add[i] = a[i] ^ b[i] ^ carry;
      carry = (a[i] & b[i]) | (carry & (a[i] ^ b[i]));
    end
  endfunction

endpackage
