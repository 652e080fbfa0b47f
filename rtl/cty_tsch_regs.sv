// Clarity-TSCH host registers

module cty_tsch_regs
  import cty_tsch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host APB3
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    // Byte lane bits are ignored because every register is a whole word
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  regs_host_irq,

    input logic tsu_tsch_sync,

    // Configuration and commands
    output slot_cfg_t                   regs_slot_cfg,
    output slot_cmd_t                   regs_slot_cmd,
    output sched_cfg_t                  regs_sched_cfg,
    output sched_cmd_t                  regs_sched_cmd,
    output txq_cfg_t                    regs_txq_cfg,
    output desc_cmd_t                   regs_txq_desc_cmd,
    output nbr_cmd_t                    regs_txq_nbr_cmd,
    output lfsr_seed_t                  regs_txq_seed,
    output addr_cfg_t                   regs_addr_cfg,
    output seq_cfg_t                    regs_seq_cfg,
    output logic       [NUM_RX_BUF-1:0] regs_rx_release,

    // Packet RAM window
    output ram_req_t  regs_mem_req,
    input  logic      mem_regs_grant,
    input  ram_data_t mem_all_rdata,

    // Status and events
    // The slot start time and the neighbor DSN records have no register
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_state_t                            slot_all_state,
    input slot_regs_events_t                      slot_regs_events,
    input sched_status_t                          sched_regs_status,
    input logic              [NUM_SLOTFRAMES-1:0] sched_regs_error,
    input desc_t             [      NUM_DESC-1:0] txq_all_desc,
    input nbr_t              [       NUM_NBR-1:0] txq_regs_nbr,
    input nbr_t                                   txq_regs_nbr_any,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [        LFSR_W-1:0] txq_regs_lfsr,
    input logic              [      NUM_DESC-1:0] txq_regs_tx_done,
    input logic                                   txq_regs_desc_refused,
    input logic              [    NUM_RX_BUF-1:0] rx_regs_full,
    input rx_regs_events_t                        rx_regs_events,
    input seq_regs_events_t                       seq_regs_events
);

  // Address decode
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned WORD_W = 7;
  localparam int unsigned NUM_WORDS = 1 << WORD_W;
  localparam int unsigned RAM_BIT = APB_ADDR_W - 1;
  localparam int unsigned TMPL_WORDS = $bits(template_t) / US_W;

  typedef enum logic [WORD_W-1:0] {
    WORD_CTRL          = 7'h00,
    WORD_STATUS        = 7'h01,
    WORD_IRQ_STATUS    = 7'h02,
    WORD_IRQ_ENABLE    = 7'h03,
    WORD_START_ASN_LO  = 7'h04,
    WORD_START_ASN_HI  = 7'h05,
    WORD_START_TIME_LO = 7'h06,
    WORD_START_TIME_HI = 7'h07,
    WORD_ASN_LO        = 7'h08,
    WORD_ASN_HI        = 7'h09,
    WORD_PAN_ID        = 7'h0A,
    WORD_SHORT_ADDR    = 7'h0B,
    WORD_EXT_ADDR_LO   = 7'h0C,
    WORD_EXT_ADDR_HI   = 7'h0D,
    WORD_SCAN_CHANNEL  = 7'h0E,
    WORD_HOP_LEN       = 7'h0F,
    WORD_HOP_LIST_LO   = 7'h10,
    WORD_HOP_LIST_HI   = 7'h11,
    WORD_CSMA          = 7'h12,
    WORD_US_TICKS      = 7'h13,
    WORD_BYTE_TICKS    = 7'h14,
    WORD_TX_LEAD       = 7'h15,
    WORD_TX_LEAD_CCA   = 7'h16,
    WORD_RX_LATENCY    = 7'h17,
    WORD_PREFETCH      = 7'h18,
    WORD_TMPL_FIRST    = 7'h19,
    WORD_TMPL_LAST     = 7'h24,
    WORD_SF0_SIZE      = 7'h28,
    WORD_SF0_CTRL      = 7'h29,
    WORD_SF0_LINKS     = 7'h2A,
    WORD_SF1_SIZE      = 7'h2C,
    WORD_SF1_CTRL      = 7'h2D,
    WORD_SF1_LINKS     = 7'h2E,
    WORD_DESC_FIRST    = 7'h40,
    WORD_DESC_LAST     = 7'h47,
    WORD_NBR_FIRST     = 7'h50,
    WORD_NBR_LAST      = 7'h57,
    WORD_NBR_ANY       = 7'h58,
    WORD_RX_FULL       = 7'h59,
    WORD_LFSR_SEED     = 7'h5A
  } word_e;

  // Word groups by their upper index bits
  localparam int unsigned GROUP_LSB = 3;
  localparam logic [WORD_W-GROUP_LSB-1:0] GROUP_DESC = WORD_DESC_FIRST[WORD_W-1:GROUP_LSB];
  localparam logic [WORD_W-GROUP_LSB-1:0] GROUP_NBR = WORD_NBR_FIRST[WORD_W-1:GROUP_LSB];
  localparam int unsigned SF_STRIDE = 4;

  // Word layouts
  typedef struct packed {
    logic [27:0] reserved;
    logic        cca_enable;
    logic        promiscuous;
    logic        scan;
    logic        run;
  } ctrl_word_t;

  typedef struct packed {
    logic [22:0]               reserved;
    logic [NUM_SLOTFRAMES-1:0] swap_pending;
    logic [NUM_SLOTFRAMES-1:0] bank;
    logic [NUM_SLOTFRAMES-1:0] active;
    logic                      sync;
    logic                      pending;
    logic                      running;
  } status_word_t;

  typedef struct packed {
    logic [HOLD_W-1:0]  sync_hold_max;
    logic [BE_W-1:0]    sync_be;
    logic [RETRY_W-1:0] max_retries;
    logic [BE_W-1:0]    max_be;
    logic [BE_W-1:0]    min_be;
  } csma_t;

  typedef struct packed {
    logic [28:0] reserved;
    logic        bank;
    logic        swap;
    logic        enable;
  } sf_ctrl_word_t;

  typedef struct packed {
    logic [9:0]              reserved_hi;
    logic [LINK_COUNT_W-1:0] start_index;
    logic [1:0]              reserved_mid;
    logic [LINK_COUNT_W-1:0] count1;
    logic [1:0]              reserved_lo;
    logic [LINK_COUNT_W-1:0] count0;
  } sf_links_word_t;

  typedef struct packed {
    logic [11:0]          reserved_hi;
    logic [NBR_W-1:0]     neighbor;
    logic                 reserved_mid;
    logic [PHR_LEN_W-1:0] asn_offset;
    logic                 reserved_lo;
    logic [PHR_LEN_W-1:0] length;
  } desc_queue_word_t;

  typedef struct packed {
    logic                        free;
    logic [2:0]                  reserved_hi;
    logic signed [CORR_US_W-1:0] corr;
    logic [7:0]                  reserved_lo;
    logic [RETRY_W-1:0]          retries;
    desc_result_e                result;
    desc_state_e                 state;
  } desc_status_word_t;

  typedef struct packed {
    logic [2:0]              reserved;
    logic                    record_valid;
    logic [WINDOW_W-1:0]     window;
    logic [BE_W-1:0]         be;
    logic                    valid;
    logic [SHORT_ADDR_W-1:0] key;
  } nbr_word_t;

  // Interrupt bits, TX_DONE at bit 0
  typedef struct packed {
    logic desc_refused;
    logic started;
    logic slot_cut;
    logic rx_drop;
    logic rx_overflow;
    logic sync_lost;
    logic time_lost;
    logic run_refused;
    logic start_late;
    logic sched_error;
    logic rx_ready;
    logic tx_done;
  } irq_t;

  localparam int unsigned NUM_IRQ = $bits(irq_t);

  // Command payload bits, up to the descriptor neighbor field
  localparam int unsigned COMMAND_W = 20;

  // Timeslot template defaults, in register order from TS_CCA_OFFSET
  localparam template_t TMPL_RESET = '{
      cca_offset: 1800,
      cca: 128,
      tx_offset: 2120,
      rx_offset: 1020,
      rx_ack_delay: 800,
      tx_ack_delay: 1000,
      rx_wait: 2200,
      ack_wait: 400,
      rx_tx: 192,
      max_ack: 2400,
      max_tx: 4256,
      length: 10000
  };

  // Stored bits and reset value of every configuration word
  function automatic logic [APB_DATA_W-1:0] stored_bits(logic [WORD_W-1:0] word);
    case (word)
      WORD_CTRL: return 32'h0000_000E;
      WORD_IRQ_ENABLE: return (1 << NUM_IRQ) - 1;
      WORD_START_ASN_LO: return '1;
      WORD_START_ASN_HI: return (1 << (ASN_W - APB_DATA_W)) - 1;
      WORD_START_TIME_LO: return '1;
      WORD_START_TIME_HI: return (1 << (NT_W - APB_DATA_W)) - 1;
      WORD_PAN_ID: return (1 << PAN_ID_W) - 1;
      WORD_SHORT_ADDR: return (1 << SHORT_ADDR_W) - 1;
      WORD_EXT_ADDR_LO: return '1;
      WORD_EXT_ADDR_HI: return '1;
      WORD_SCAN_CHANNEL: return (1 << CHANNEL_W) - 1;
      WORD_HOP_LEN: return (1 << HOP_LEN_W) - 1;
      WORD_HOP_LIST_LO: return '1;
      WORD_HOP_LIST_HI: return '1;
      WORD_CSMA: return (1 << $bits(csma_t)) - 1;
      WORD_US_TICKS: return (1 << US_TICKS_W) - 1;
      WORD_BYTE_TICKS: return (1 << BYTE_TICKS_W) - 1;
      WORD_TX_LEAD: return (1 << LEAD_W) - 1;
      WORD_TX_LEAD_CCA: return (1 << LEAD_W) - 1;
      WORD_RX_LATENCY: return (1 << RX_LATENCY_W) - 1;
      WORD_PREFETCH: return (1 << US_W) - 1;
      WORD_SF0_SIZE, WORD_SF1_SIZE: return (1 << SF_SIZE_W) - 1;
      WORD_SF0_CTRL, WORD_SF1_CTRL: return 32'h0000_0001;
      WORD_SF0_LINKS, WORD_SF1_LINKS:
      return sf_links_word_t
'{reserved_hi: '0, start_index: '1, reserved_mid: '0, count1: '1, reserved_lo: '0, count0: '1}
      ;
      default: begin
        if (word >= WORD_TMPL_FIRST && word <= WORD_TMPL_LAST) return (1 << US_W) - 1;
        return '0;
      end
    endcase
  endfunction

  function automatic logic [APB_DATA_W-1:0] reset_value(logic [WORD_W-1:0] word);
    case (word)
      WORD_SHORT_ADDR: return 32'h0000_FFFE;
      WORD_HOP_LEN: return 1;
      WORD_CSMA:
      return APB_DATA_W'(csma_t
'{sync_hold_max: 64, sync_be: 2, max_retries: 3, max_be: 7, min_be: 1}
      );
      WORD_US_TICKS: return 80;
      WORD_BYTE_TICKS: return 2560;
      WORD_PREFETCH: return 200;
      WORD_SF0_SIZE, WORD_SF1_SIZE: return 1;
      default: begin
        if (word >= WORD_TMPL_FIRST && word <= WORD_TMPL_LAST) begin
          return APB_DATA_W'(TMPL_RESET[US_W*(int'(WORD_TMPL_LAST)-int'(word))+:US_W]);
        end
        return '0;
      end
    endcase
  endfunction

  // Width of the stored group, up to its highest stored bit
  function automatic int unsigned stored_width(logic [WORD_W-1:0] word);
    int unsigned width;
    width = 0;
    for (int unsigned i = 0; i < APB_DATA_W; i++) if (stored_bits(word) [i]) width = i + 1;
    return width;
  endfunction

  // Mark the words that answer without an error
  function automatic logic [NUM_WORDS-1:0] mapped_words();
    logic [NUM_WORDS-1:0] mapped;
    mapped = '0;
    for (int unsigned i = int'(WORD_CTRL); i <= int'(WORD_TMPL_LAST); i++) mapped[i] = 1'b1;
    for (int unsigned i = int'(WORD_SF0_SIZE); i <= int'(WORD_SF0_LINKS); i++) mapped[i] = 1'b1;
    for (int unsigned i = int'(WORD_SF1_SIZE); i <= int'(WORD_SF1_LINKS); i++) mapped[i] = 1'b1;
    for (int unsigned i = int'(WORD_DESC_FIRST); i <= int'(WORD_DESC_LAST); i++) mapped[i] = 1'b1;
    for (int unsigned i = int'(WORD_NBR_FIRST); i <= int'(WORD_LFSR_SEED); i++) mapped[i] = 1'b1;
    return mapped;
  endfunction

  localparam logic [NUM_WORDS-1:0] MAPPED = mapped_words();

  // Narrow groups take enable flops, wider ones a clock gate
  localparam int unsigned GATED_MIN_W = 8;

  // Packet RAM window accesses
  typedef enum logic [1:0] {
    RAM_IDLE,
    RAM_REQUEST,
    RAM_READ
  } ram_state_e;

  logic access;
  logic write_en;
  logic read_en;
  logic upper_zero;
  logic [WORD_W-1:0] word_index;
  logic [WORD_W-1:0] word_q;
  logic mapped_q;
  logic ram_q;
  logic read_setup;
  logic read_q;
  logic pready_q;

  ram_state_e ram_state_q;
  ram_state_e ram_state_d;
  logic ram_done;

  // Configuration words, reserved bits zero
  logic [NUM_WORDS-1:0] config_write;
  logic [APB_DATA_W-1:0] config_q[NUM_WORDS];

  // Reserved bits of a written word are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_word_t ctrl_wdata;
  logic run_q;
  sf_ctrl_word_t sf_ctrl_wdata;
  desc_status_word_t desc_status_wdata;
  ctrl_word_t ctrl;
  csma_t csma;
  sf_links_word_t [NUM_SLOTFRAMES-1:0] sf_links;
  /* verilator lint_on UNUSEDSIGNAL */

  logic asn_snapshot;
  logic [ASN_W-APB_DATA_W-1:0] asn_hi_q;
  template_t template_bits;

  // Command strobes and their shared payload
  logic command_write;
  slot_cmd_t slot_cmd_d;
  slot_cmd_t slot_cmd_q;
  sched_cmd_t sched_cmd_d;
  sched_cmd_t sched_cmd_q;
  logic queue_d;
  logic queue_q;
  logic free_d;
  logic free_q;
  logic nbr_write_d;
  logic nbr_write_q;
  logic release_d;
  logic release_q;
  logic seed_d;
  logic seed_q;
  logic [COMMAND_W-1:0] command_data_q;
  logic [GROUP_LSB-1:0] command_index_q;

  // Each command reads its own fields of the payload
  /* verilator lint_off UNUSEDSIGNAL */
  desc_queue_word_t command_queue;
  nbr_word_t command_nbr;
  /* verilator lint_on UNUSEDSIGNAL */

  irq_t irq_event;
  logic irq_status_write;
  logic [NUM_IRQ-1:0] irq_status_d;
  logic [NUM_IRQ-1:0] irq_status_q;
  logic [NUM_IRQ-1:0] irq_enable_q;

  logic [APB_DATA_W-1:0] read_words[NUM_WORDS];
  logic [APB_DATA_W-1:0] read_data;

  // Decode the access phase
  assign access     = psel && penable && pready_q;
  assign write_en   = access && pwrite && mapped_q && !ram_q;
  assign read_en    = access && !pwrite && mapped_q && !ram_q;
  assign upper_zero = paddr[RAM_BIT-1:WORD_LSB+WORD_W] == '0;
  assign word_index = paddr[WORD_LSB+WORD_W-1:WORD_LSB];
  assign read_setup = psel && !pwrite && !(penable && pready_q) && !paddr[RAM_BIT] && upper_zero;

  // Ready after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pready_q <= 1'b0;
    else pready_q <= 1'b1;
  end

  // Register the word decode in every cycle
  // APB3 holds paddr and pwrite from the setup phase through the access phase,
  // so the access phase finds its own decode here and prdata depends on flops
  // only.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q   <= '0;
      mapped_q <= 1'b0;
      ram_q    <= 1'b0;
    end else begin
      word_q   <= word_index;
      mapped_q <= paddr[RAM_BIT] || (upper_zero && MAPPED[word_index]);
      ram_q    <= paddr[RAM_BIT];
    end
  end

  // Step the RAM window access
  // The request waits for its grant in the access phase, and a read then
  // waits one more cycle for the RAM data, so pready stays low meanwhile.
  always_comb begin
    ram_state_d = ram_state_q;
    unique case (ram_state_q)
      RAM_IDLE:    if (psel && paddr[RAM_BIT]) ram_state_d = RAM_REQUEST;
      RAM_REQUEST: if (mem_regs_grant) ram_state_d = pwrite ? RAM_IDLE : RAM_READ;
      RAM_READ:    ram_state_d = RAM_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ram_state_q <= RAM_IDLE;
    else ram_state_q <= ram_state_d;
  end

  // Take the address and data straight from the bus, which holds them
  assign regs_mem_req = '{
          valid: ram_state_q == RAM_REQUEST,
          write: pwrite,
          addr: paddr[WORD_LSB+RAM_ADDR_W-1:WORD_LSB],
          data: pwdata
      };

  assign ram_done = (ram_state_q == RAM_READ) ||
      ((ram_state_q == RAM_REQUEST) && mem_regs_grant && pwrite);

  // Decode the word writes
  always_comb begin
    config_write = '0;
    if (write_en) config_write[word_q] = 1'b1;
    irq_status_write = write_en && (word_q == WORD_IRQ_STATUS);
    queue_d = write_en && (word_q[WORD_W-1:GROUP_LSB] == GROUP_DESC) && !word_q[0];
    free_d = write_en && (word_q[WORD_W-1:GROUP_LSB] == GROUP_DESC) && word_q[0] &&
        desc_status_wdata.free;
    nbr_write_d = write_en && (word_q[WORD_W-1:GROUP_LSB] == GROUP_NBR);
    release_d = write_en && (word_q == WORD_RX_FULL);
    seed_d = write_en && (word_q == WORD_LFSR_SEED);
    command_write = queue_d || free_d || nbr_write_d || release_d || seed_d;
  end

  assign ctrl_wdata        = ctrl_word_t'(pwdata);
  assign sf_ctrl_wdata     = sf_ctrl_word_t'(pwdata);
  assign desc_status_wdata = desc_status_word_t'(pwdata);

  // Hold every configuration word in its own group
  for (genvar word = 0; word < NUM_WORDS; word++) begin : g_config
    localparam int unsigned WIDTH = stored_width(WORD_W'(word));
    localparam logic [APB_DATA_W-1:0] BITS = stored_bits(WORD_W'(word));
    localparam logic [APB_DATA_W-1:0] RESET = reset_value(WORD_W'(word));

    logic [APB_DATA_W-1:0] value;

    if (WIDTH >= GATED_MIN_W) begin : g_gated
      cty_gated_reg #(
          .WIDTH(WIDTH),
          .RESET(RESET[WIDTH-1:0])
      ) u_group (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (config_write[word]),
          .d    (pwdata[WIDTH-1:0]),
          .q    (value[WIDTH-1:0])
      );
    end else if (WIDTH > 0) begin : g_plain
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) value[WIDTH-1:0] <= RESET[WIDTH-1:0];
        else if (config_write[word]) value[WIDTH-1:0] <= pwdata[WIDTH-1:0];
      end
    end

    if (WIDTH < APB_DATA_W) begin : g_upper
      assign value[APB_DATA_W-1:WIDTH] = '0;
    end

    // Drop the flops of reserved bits inside the group
    assign config_q[word] = value & BITS;
  end

  // Decide the slot and schedule commands in the access phase
  // A command is a change of RUN as it reads, so rewriting CTRL for SCAN or
  // CCA_EN sends none. An enable change compares with the walker's state,
  // because a schedule error stops a walker with ENABLE still set.
  always_comb begin
    slot_cmd_d.run  = config_write[WORD_CTRL] && ctrl_wdata.run && !run_q;
    slot_cmd_d.stop = config_write[WORD_CTRL] && !ctrl_wdata.run && run_q;
    for (int unsigned sf = 0; sf < NUM_SLOTFRAMES; sf++) begin
      sched_cmd_d.enable_write[sf] = config_write[int'(WORD_SF0_CTRL)+SF_STRIDE*sf] &&
          (sf_ctrl_wdata.enable != sched_regs_status.active[sf]);
      sched_cmd_d.size_write[sf] = config_write[int'(WORD_SF0_SIZE)+SF_STRIDE*sf];
      sched_cmd_d.swap[sf] = config_write[int'(WORD_SF0_CTRL)+SF_STRIDE*sf] && sf_ctrl_wdata.swap;
    end
    sched_cmd_d.hop_len_write = config_write[WORD_HOP_LEN];
  end

  // Hold RUN, which the slot clock clears when it refuses or loses a start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else if (slot_regs_events.run_refused || slot_regs_events.start_late ||
             slot_regs_events.time_lost)
      run_q <= 1'b0;
    else if (config_write[WORD_CTRL]) run_q <= ctrl_wdata.run;
  end

  // Register the command strobes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_cmd_q  <= '0;
      sched_cmd_q <= '0;
      queue_q     <= 1'b0;
      free_q      <= 1'b0;
      nbr_write_q <= 1'b0;
      release_q   <= 1'b0;
      seed_q      <= 1'b0;
    end else begin
      slot_cmd_q  <= slot_cmd_d;
      sched_cmd_q <= sched_cmd_d;
      queue_q     <= queue_d;
      free_q      <= free_d;
      nbr_write_q <= nbr_write_d;
      release_q   <= release_d;
      seed_q      <= seed_d;
    end
  end

  // Keep the payload of the last command write
  cty_gated_reg #(
      .WIDTH(COMMAND_W)
  ) u_command_data (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (command_write),
      .d    (pwdata[COMMAND_W-1:0]),
      .q    (command_data_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) command_index_q <= '0;
    else if (command_write) command_index_q <= word_q[GROUP_LSB-1:0];
  end

  assign command_queue = desc_queue_word_t'(APB_DATA_W'(command_data_q));
  assign command_nbr = nbr_word_t'(APB_DATA_W'(command_data_q));

  // Drive the commands
  assign regs_slot_cmd = slot_cmd_q;
  assign regs_sched_cmd = sched_cmd_q;

  assign regs_txq_desc_cmd = '{
          queue: queue_q,
          free: free_q,
          desc: command_index_q[GROUP_LSB-1:1],
          neighbor: command_queue.neighbor,
          length: command_queue.length,
          asn_offset: command_queue.asn_offset
      };

  assign regs_txq_nbr_cmd = '{
          write: nbr_write_q,
          index: command_index_q,
          key: command_nbr.key,
          valid: command_nbr.valid
      };

  assign regs_rx_release = release_q ? command_data_q[NUM_RX_BUF-1:0] : '0;

  assign regs_txq_seed = '{write: seed_q, value: command_data_q[LFSR_W-1:0]};

  // Capture the upper ASN on an ASN_LO read, so that the two halves match
  assign asn_snapshot = read_en && (word_q == WORD_ASN_LO);

  cty_gated_reg #(
      .WIDTH(ASN_W - APB_DATA_W)
  ) u_asn_hi (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (asn_snapshot),
      .d    (slot_all_state.asn[ASN_W-1:APB_DATA_W]),
      .q    (asn_hi_q)
  );

  // Drive the configuration
  assign ctrl = ctrl_word_t'(config_q[WORD_CTRL]);
  assign csma = csma_t'(config_q[WORD_CSMA][$bits(csma_t)-1:0]);

  always_comb begin
    for (int unsigned i = 0; i < TMPL_WORDS; i++) begin
      template_bits[(TMPL_WORDS-1-i)*US_W+:US_W] = config_q[int'(WORD_TMPL_FIRST)+i][US_W-1:0];
    end
  end

  assign regs_slot_cfg = '{
          template: template_bits,
          us_ticks: config_q[WORD_US_TICKS][US_TICKS_W-1:0],
          byte_ticks: config_q[WORD_BYTE_TICKS][BYTE_TICKS_W-1:0],
          tx_lead: config_q[WORD_TX_LEAD][LEAD_W-1:0],
          tx_lead_cca: config_q[WORD_TX_LEAD_CCA][LEAD_W-1:0],
          rx_latency: config_q[WORD_RX_LATENCY][RX_LATENCY_W-1:0],
          prefetch: config_q[WORD_PREFETCH][US_W-1:0],
          start_asn: {
            config_q[WORD_START_ASN_HI][ASN_W-APB_DATA_W-1:0], config_q[WORD_START_ASN_LO]
          },
          start_time: {
            config_q[WORD_START_TIME_HI][NT_W-APB_DATA_W-1:0], config_q[WORD_START_TIME_LO]
          }
      };

  always_comb begin
    for (int unsigned sf = 0; sf < NUM_SLOTFRAMES; sf++) begin
      sf_links[sf] = sf_links_word_t'(config_q[int'(WORD_SF0_LINKS)+SF_STRIDE*sf]);
      regs_sched_cfg.slotframe[sf] = '{
          size: config_q[int'(WORD_SF0_SIZE)+SF_STRIDE*sf][SF_SIZE_W-1:0],
          enable: config_q[int'(WORD_SF0_CTRL)+SF_STRIDE*sf][0],
          count0: sf_links[sf].count0,
          count1: sf_links[sf].count1,
          start_index: sf_links[sf].start_index
      };
    end
    regs_sched_cfg.hop_len  = config_q[WORD_HOP_LEN][HOP_LEN_W-1:0];
    regs_sched_cfg.hop_list = {config_q[WORD_HOP_LIST_HI], config_q[WORD_HOP_LIST_LO]};
  end

  assign regs_txq_cfg = '{
          min_be: csma.min_be,
          max_be: csma.max_be,
          max_retries: csma.max_retries,
          sync_be: csma.sync_be,
          sync_hold_max: csma.sync_hold_max
      };

  assign regs_addr_cfg = '{
          pan_id: config_q[WORD_PAN_ID][PAN_ID_W-1:0],
          short_addr: config_q[WORD_SHORT_ADDR][SHORT_ADDR_W-1:0],
          ext_addr: {config_q[WORD_EXT_ADDR_HI], config_q[WORD_EXT_ADDR_LO]},
          promiscuous: ctrl.promiscuous
      };

  assign regs_seq_cfg = '{
          scan: ctrl.scan,
          scan_channel: config_q[WORD_SCAN_CHANNEL][CHANNEL_W-1:0],
          cca_enable: ctrl.cca_enable
      };

  // Collect interrupt events
  assign irq_event = '{
          desc_refused: txq_regs_desc_refused,
          started: slot_regs_events.started,
          slot_cut: seq_regs_events.slot_cut,
          rx_drop: rx_regs_events.rx_drop,
          rx_overflow: rx_regs_events.rx_overflow,
          sync_lost: slot_regs_events.sync_lost,
          time_lost: slot_regs_events.time_lost,
          run_refused: slot_regs_events.run_refused,
          start_late: slot_regs_events.start_late,
          sched_error: |sched_regs_error,
          rx_ready: rx_regs_events.rx_ready,
          tx_done: |txq_regs_tx_done
      };

  // Update interrupt status
  // An event wins over a clear in the same cycle, so no event is lost.
  assign irq_enable_q = config_q[WORD_IRQ_ENABLE][NUM_IRQ-1:0];

  always_comb begin
    irq_status_d = irq_status_q;
    if (irq_status_write) irq_status_d = irq_status_q & ~pwdata[NUM_IRQ-1:0];
    irq_status_d = irq_status_d | irq_event;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_status_q <= '0;
    else irq_status_q <= irq_status_d;
  end

  // Drive the interrupt from the status and enable flops
  // Both change at the end of the cycle of their event or write, so the line
  // follows in the next cycle, as it would if it were registered from their
  // next state.
  assign regs_host_irq = |(irq_status_q & irq_enable_q);

  // Lay out every readable word over the stored configuration
  always_comb begin
    read_words = config_q;
    read_words[WORD_STATUS] = status_word_t'{
        reserved: '0,
        swap_pending: sched_regs_status.swap_pending,
        bank: sched_regs_status.bank,
        active: sched_regs_status.active,
        sync: tsu_tsch_sync,
        pending: slot_all_state.pending,
        running: slot_all_state.running
    };
    read_words[WORD_CTRL][0] = run_q;
    read_words[WORD_IRQ_STATUS] = APB_DATA_W'(irq_status_q);
    read_words[WORD_ASN_LO] = slot_all_state.asn[APB_DATA_W-1:0];
    read_words[WORD_ASN_HI] = APB_DATA_W'(asn_hi_q);
    for (int unsigned sf = 0; sf < NUM_SLOTFRAMES; sf++) begin
      read_words[int'(WORD_SF0_CTRL)+SF_STRIDE*sf] = sf_ctrl_word_t'{
          reserved: '0,
          bank: sched_regs_status.bank[sf],
          swap: sched_regs_status.swap_pending[sf],
          enable: config_q[int'(WORD_SF0_CTRL)+SF_STRIDE*sf][0]
      };
    end
    for (int unsigned d = 0; d < NUM_DESC; d++) begin
      read_words[int'(WORD_DESC_FIRST)+2*d] = desc_queue_word_t'{
          reserved_hi: '0,
          neighbor: txq_all_desc[d].neighbor,
          reserved_mid: 1'b0,
          asn_offset: txq_all_desc[d].asn_offset,
          reserved_lo: 1'b0,
          length: txq_all_desc[d].length
      };
      read_words[int'(WORD_DESC_FIRST)+2*d+1] = desc_status_word_t'{
          free: 1'b0,
          reserved_hi: '0,
          corr: txq_all_desc[d].corr,
          reserved_lo: '0,
          retries: txq_all_desc[d].retries,
          result: txq_all_desc[d].result,
          state: txq_all_desc[d].state
      };
    end
    for (int unsigned n = 0; n < NUM_NBR; n++) begin
      read_words[int'(WORD_NBR_FIRST)+n] = nbr_word_t'{
          reserved: '0,
          record_valid: txq_regs_nbr[n].record_valid,
          window: txq_regs_nbr[n].window,
          be: txq_regs_nbr[n].be,
          valid: txq_regs_nbr[n].valid,
          key: txq_regs_nbr[n].key
      };
    end
    read_words[WORD_NBR_ANY] = nbr_word_t'{
        reserved: '0,
        record_valid: 1'b0,
        window: txq_regs_nbr_any.window,
        be: txq_regs_nbr_any.be,
        valid: 1'b0,
        key: '0
    };
    read_words[WORD_RX_FULL] = APB_DATA_W'(rx_regs_full);
    read_words[WORD_LFSR_SEED] = APB_DATA_W'(txq_regs_lfsr);
  end

  // Select the word of a read by a one-hot flag from the setup phase
  // An AND-OR over registered flags maps to fewer cells than a multiplexer
  // on the word index. The data itself is taken in the access phase, so a
  // read right after a command sees its effect.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_q <= 1'b0;
    else read_q <= read_setup;
  end

  always_comb begin
    read_data = '0;
    for (int unsigned word = 0; word < NUM_WORDS; word++) begin
      if (MAPPED[word] && read_q && (word_q == WORD_W'(word)))
        read_data = read_data | read_words[word];
    end
  end

  // Drive the response
  assign pready  = ram_q ? ram_done : pready_q;
  assign prdata  = (ram_state_q == RAM_READ) ? mem_all_rdata : read_data;
  assign pslverr = access && !mapped_q;

endmodule
