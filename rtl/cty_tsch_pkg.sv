// Clarity-TSCH shared definitions

package cty_tsch_pkg;

  // Time and slot widths
  localparam int unsigned NT_W = 48;
  localparam int unsigned ASN_W = 40;
  localparam int unsigned US_W = 16;
  localparam int unsigned US_TICKS_W = 8;
  localparam int unsigned BYTE_TICKS_W = 12;
  localparam int unsigned LEAD_W = 16;
  localparam int unsigned RX_LATENCY_W = 12;
  localparam int unsigned CORR_US_W = 12;
  localparam int unsigned START_LEAD = 1024;

  // Radio and frame widths
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned PHR_LEN_W = 7;
  localparam int unsigned FCS_BYTES = 2;
  localparam int unsigned FRAME_MAX_BYTES = 125;
  localparam int unsigned CHANNEL_W = 4;
  localparam int unsigned DSN_W = 8;
  localparam int unsigned SHORT_ADDR_W = 16;
  localparam int unsigned EXT_ADDR_W = 64;
  localparam int unsigned PAN_ID_W = 16;

  // Schedule
  localparam int unsigned NUM_SLOTFRAMES = 2;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned LINKS_PER_BANK = 32;
  localparam int unsigned LINK_IDX_W = 5;
  localparam int unsigned LINK_COUNT_W = 6;
  localparam int unsigned SF_SIZE_W = 16;
  localparam int unsigned HOP_MAX = 16;
  localparam int unsigned HOP_IDX_W = 4;
  localparam int unsigned HOP_LEN_W = 5;
  localparam int unsigned CAND_MAX = 2;  // links of one slotframe on one timeslot offset

  // Queue and neighbors
  localparam int unsigned NUM_DESC = 4;
  localparam int unsigned DESC_IDX_W = 2;
  localparam int unsigned NUM_NBR = 8;
  localparam int unsigned NBR_W = 4;
  localparam logic [NBR_W-1:0] NBR_ANY = 4'd15;
  localparam int unsigned BE_W = 4;
  localparam int unsigned WINDOW_W = 7;
  localparam int unsigned RETRY_W = 4;
  localparam int unsigned LFSR_W = 16;
  localparam int unsigned HOLD_W = 8;

  // Packet RAM, 512 words of 32 bits
  localparam int unsigned RAM_WORDS = 512;
  localparam int unsigned RAM_ADDR_W = 9;
  localparam int unsigned RAM_DATA_W = 32;
  localparam int unsigned RAM_BYTES_PER_WORD = 4;
  localparam int unsigned TX_BUF_WORDS = 32;
  localparam int unsigned TX_BUF_BASE = 0;
  localparam int unsigned LINK_BASE = 128;
  localparam int unsigned NUM_RX_BUF = 7;
  localparam int unsigned RX_BUF_IDX_W = 3;
  localparam int unsigned RX_BUF_WORDS = 32;
  localparam int unsigned RX_BUF_BASE = 256;
  localparam int unsigned RX_META_WORDS = 4;
  localparam int unsigned RX_META_BASE = 480;

  // Host bus
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef logic [NT_W-1:0] nt_t;
  typedef logic [ASN_W-1:0] asn_t;
  typedef logic [US_W-1:0] us_t;
  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;
  typedef logic [RAM_DATA_W-1:0] ram_data_t;

  // Link word in the packet RAM
  typedef struct packed {
    logic [3:0]           reserved;
    logic [NBR_W-1:0]     neighbor;
    logic                 sync;
    logic                 shared;
    logic                 rx;
    logic                 tx;
    logic [CHANNEL_W-1:0] channel_offset;
    logic [SF_SIZE_W-1:0] timeslot;
  } link_t;

  // Timeslot template, microseconds
  typedef struct packed {
    us_t cca_offset;
    us_t cca;
    us_t tx_offset;
    us_t rx_offset;
    us_t rx_ack_delay;
    us_t tx_ack_delay;
    us_t rx_wait;
    us_t ack_wait;
    us_t rx_tx;
    us_t max_ack;
    us_t max_tx;
    us_t length;
  } template_t;

  // Template selectors for instant requests
  typedef enum logic [3:0] {
    TS_NONE         = 4'd0,
    TS_CCA_OFFSET   = 4'd1,
    TS_TX_OFFSET    = 4'd2,
    TS_RX_OFFSET    = 4'd3,
    TS_RX_ACK_DELAY = 4'd4,
    TS_TX_ACK_DELAY = 4'd5,
    TS_RX_END       = 4'd6,
    TS_ACK_WAIT     = 4'd7,
    TS_MAX_ACK      = 4'd8,
    TS_MAX_TX       = 4'd9,
    TS_LENGTH       = 4'd10
  } ts_select_e;

  // Lead selectors for instant requests
  typedef enum logic [1:0] {
    LEAD_NONE = 2'd0,
    LEAD_TX   = 2'd1,
    LEAD_CCA  = 2'd2
  } lead_select_e;

  // Slot clock configuration
  typedef struct packed {
    template_t                 template;
    logic [US_TICKS_W-1:0]     us_ticks;
    logic [BYTE_TICKS_W-1:0]   byte_ticks;
    logic [LEAD_W-1:0]         tx_lead;
    logic [LEAD_W-1:0]         tx_lead_cca;
    logic [RX_LATENCY_W-1:0]   rx_latency;
    us_t                       prefetch;
    asn_t                      start_asn;
    nt_t                       start_time;
  } slot_cfg_t;

  // Host commands to the slot clock, one-cycle strobes
  typedef struct packed {
    logic run;
    logic stop;
  } slot_cmd_t;

  // Slot clock state seen by every unit
  typedef struct packed {
    logic running;
    logic pending;
    asn_t asn;
    nt_t  slot_start;
  } slot_state_t;

  // Slot clock events, one-cycle strobes
  typedef struct packed {
    logic slot_start;
    logic prefetch;
    logic time_lost;
    logic stopped;
  } slot_events_t;

  // Slot clock events to the registers
  typedef struct packed {
    logic started;
    logic start_late;
    logic run_refused;
    logic time_lost;
    logic sync_lost;
  } slot_regs_events_t;

  // Instant request from the sequencer: base + US_TICKS * us + BYTE_TICKS * bytes - lead
  typedef struct packed {
    logic                 valid;
    nt_t                  base;
    ts_select_e           offset;
    logic [PHR_LEN_W:0]   bytes;
    lead_select_e         lead;
  } instant_req_t;

  // Serial modulo request and answer, for the ASN of the request cycle or,
  // with next, for that ASN + 1
  typedef struct packed {
    logic                 valid;
    logic                 next;
    logic [SF_SIZE_W-1:0] divisor;
  } mod_req_t;

  typedef struct packed {
    logic                 valid;
    logic [SF_SIZE_W-1:0] remainder;
  } mod_ans_t;

  // Schedule configuration
  typedef struct packed {
    logic [SF_SIZE_W-1:0]    size;
    logic                    enable;
    logic [LINK_COUNT_W-1:0] count0;
    logic [LINK_COUNT_W-1:0] count1;
    logic [LINK_COUNT_W-1:0] start_index;
  } slotframe_cfg_t;

  typedef struct packed {
    slotframe_cfg_t [NUM_SLOTFRAMES-1:0]       slotframe;
    logic [HOP_LEN_W-1:0]                      hop_len;
    logic [HOP_MAX-1:0][CHANNEL_W-1:0]         hop_list;
  } sched_cfg_t;

  // Host writes that change a running schedule, one-cycle strobes
  typedef struct packed {
    logic [NUM_SLOTFRAMES-1:0] enable_write;
    logic [NUM_SLOTFRAMES-1:0] size_write;
    logic [NUM_SLOTFRAMES-1:0] swap;
    logic                      hop_len_write;
  } sched_cmd_t;

  typedef struct packed {
    logic [NUM_SLOTFRAMES-1:0] active;
    logic [NUM_SLOTFRAMES-1:0] bank;
    logic [NUM_SLOTFRAMES-1:0] swap_pending;
  } sched_status_t;

  // What a TX cell could carry, per neighbor index 0 to 7 and 8 for broadcast
  typedef struct packed {
    logic [NUM_NBR:0] ready;
    logic [NUM_NBR:0] window_zero;
    logic             tsu_eligible;
  } txq_offer_t;

  // Cell chosen at the prefetch instant for the next slot, with the queues
  // whose backoff windows the candidates of that slot count down, and whether
  // one of them is a SYNC TX link
  typedef struct packed {
    logic                 sync_candidate;
    logic [NUM_NBR:0]     countdown;
    logic                 valid;
    logic                 slotframe;
    logic                 tx;
    logic                 rx;
    logic                 shared;
    logic                 sync;
    logic [NBR_W-1:0]     neighbor;
    logic [CHANNEL_W-1:0] channel;
  } cell_t;

  // Plan of the next slot
  typedef struct packed {
    cell_t                 slot_cell;
    logic                  frame;
    logic                  tsu;
    logic [DESC_IDX_W-1:0] desc;
  } plan_t;

  // Queue configuration
  typedef struct packed {
    logic [BE_W-1:0]    min_be;
    logic [BE_W-1:0]    max_be;
    logic [RETRY_W-1:0] max_retries;
    logic [BE_W-1:0]    sync_be;
    logic [HOLD_W-1:0]  sync_hold_max;
  } txq_cfg_t;

  // Host descriptor and neighbor commands, one-cycle strobes
  typedef struct packed {
    logic                  queue;
    logic                  free;
    logic [DESC_IDX_W-1:0] desc;
    logic [NBR_W-1:0]      neighbor;
    logic [PHR_LEN_W-1:0]  length;
    logic [PHR_LEN_W-1:0]  asn_offset;
  } desc_cmd_t;

  typedef struct packed {
    logic                    write;
    logic [NBR_W-2:0]        index;
    logic [SHORT_ADDR_W-1:0] key;
    logic                    valid;
  } nbr_cmd_t;

  // Host load of the backoff LFSR, one-cycle strobe
  typedef struct packed {
    logic              write;
    logic [LFSR_W-1:0] value;
  } lfsr_seed_t;

  // Descriptor states and results
  typedef enum logic [1:0] {
    DESC_FREE   = 2'd0,
    DESC_QUEUED = 2'd1,
    DESC_LOCKED = 2'd2,
    DESC_DONE   = 2'd3
  } desc_state_e;

  typedef enum logic [1:0] {
    RESULT_OK       = 2'd0,
    RESULT_NO_ACK   = 2'd1,
    RESULT_CCA_FAIL = 2'd2
  } desc_result_e;

  typedef struct packed {
    desc_state_e                  state;
    desc_result_e                 result;
    logic [RETRY_W-1:0]           retries;
    logic signed [CORR_US_W-1:0]  corr;
    logic [NBR_W-1:0]             neighbor;
    logic [PHR_LEN_W-1:0]         length;
    logic [PHR_LEN_W-1:0]         asn_offset;
  } desc_t;

  typedef struct packed {
    logic [SHORT_ADDR_W-1:0] key;
    logic                    valid;
    logic [BE_W-1:0]         be;
    logic [WINDOW_W-1:0]     window;
    logic                    record_valid;
    logic [DSN_W-1:0]        dsn;
  } nbr_t;

  // Outcome of a planned transmission
  typedef enum logic [2:0] {
    OUTCOME_NOT_SENT = 3'd0,
    OUTCOME_SENT     = 3'd1,
    OUTCOME_ACK_OK   = 3'd2,
    OUTCOME_NO_ACK   = 3'd3,
    OUTCOME_CCA_BUSY = 3'd4
  } outcome_e;

  typedef struct packed {
    logic                         valid;
    logic                         tsu;
    logic [DESC_IDX_W-1:0]        desc;
    logic                         shared;
    outcome_e                     kind;
    logic signed [CORR_US_W-1:0]  corr;
  } outcome_t;

  // Frame send request from the sequencer to the TX source
  typedef enum logic [1:0] {
    SOURCE_NONE = 2'd0,
    SOURCE_DESC = 2'd1,
    SOURCE_ACK  = 2'd2,
    SOURCE_TSU  = 2'd3
  } tx_source_e;

  // Enhanced ACK content
  typedef struct packed {
    logic [DSN_W-1:0]             dsn;
    logic                         dst_ext;
    logic [EXT_ADDR_W-1:0]        dst;
    logic                         nack;
    logic signed [NT_W-1:0]       corr_ticks;
  } ack_req_t;

  // Prepare a frame with valid, start it with send
  typedef struct packed {
    logic                  valid;
    logic                  send;
    tx_source_e            source;
    logic [DESC_IDX_W-1:0] desc;
    ack_req_t              ack;
  } tx_req_t;

  // TX source state back to the sequencer
  typedef struct packed {
    logic             busy;
    logic             done;
    logic             ar;
    logic [DSN_W-1:0] dsn;
  } tx_status_t;

  // Address filter configuration
  typedef struct packed {
    logic [PAN_ID_W-1:0]     pan_id;
    logic [SHORT_ADDR_W-1:0] short_addr;
    logic [EXT_ADDR_W-1:0]   ext_addr;
    logic                    promiscuous;
  } addr_cfg_t;

  // Received frame events from the RX parser to the sequencer
  typedef struct packed {
    logic                        sfd;
    nt_t                         sfd_time;
    logic [PHR_LEN_W-1:0]        phr_len;
    logic                        end_frame;
    logic                        good;
    logic                        ack_frame;
    logic [DSN_W-1:0]            ack_dsn;
    logic                        ack_nack;
    logic signed [CORR_US_W-1:0] ack_corr;
    logic                        ack_needed;
    ack_req_t                    ack;
  } rx_event_t;

  // Duplicate test and record update between the RX parser and the queue
  typedef struct packed {
    logic                    valid;
    logic [SHORT_ADDR_W-1:0] key;
    logic [DSN_W-1:0]        dsn;
  } dup_query_t;

  typedef struct packed {
    logic             known;
    logic [NBR_W-2:0] index;
    logic             duplicate;
  } dup_answer_t;

  typedef struct packed {
    logic             valid;
    logic [NBR_W-2:0] index;
    logic [DSN_W-1:0] dsn;
  } dup_record_t;

  // Slot context recorded with a received frame
  typedef struct packed {
    logic                 scan;
    logic                 slotframe;
    logic [CHANNEL_W-1:0] channel;
  } rx_context_t;

  typedef struct packed {
    logic                   rx_ready;
    logic                   rx_overflow;
    logic                   rx_drop;
  } rx_regs_events_t;

  // Sequencer modes
  typedef struct packed {
    logic                 scan;
    logic [CHANNEL_W-1:0] scan_channel;
    logic                 cca_enable;
  } seq_cfg_t;

  // Sequencer events to the registers
  typedef struct packed {
    logic slot_cut;
  } seq_regs_events_t;

  // Packet RAM port request, one word
  typedef struct packed {
    logic      valid;
    logic      write;
    ram_addr_t addr;
    ram_data_t data;
  } ram_req_t;

endpackage
