// Scheduler unit harness

module cty_tsch_sched_tb
  import cty_tsch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Network time model
    input  logic [1:0] nt_advance,
    input  logic       nt_load,
    input  nt_t        nt_value,
    input  logic       sync,
    output nt_t        network_time,
    output logic       step,

    // Slot clock configuration and commands
    input logic [  US_TICKS_W-1:0] us_ticks,
    input us_t                     ts_length,
    input us_t                     prefetch,
    input asn_t                    start_asn,
    input nt_t                     start_time,
    input logic                    cmd_run,
    input logic                    cmd_stop,
    input logic [BYTE_TICKS_W-1:0] byte_ticks,
    input logic [      LEAD_W-1:0] tx_lead,
    input logic [      LEAD_W-1:0] tx_lead_cca,
    input us_t                     tx_offset,
    input us_t                     rx_wait,

    // Instant requests
    input  logic               instant_valid,
    input  nt_t                instant_base,
    input  logic [        3:0] instant_offset,
    input  logic [PHR_LEN_W:0] instant_bytes,
    input  logic [        1:0] instant_lead,
    output logic               instant_fire,
    output nt_t                instant_value,

    // Schedule configuration and commands
    input logic [NUM_SLOTFRAMES-1:0][   SF_SIZE_W-1:0] sf_size,
    input logic [NUM_SLOTFRAMES-1:0]                   sf_enable,
    input logic [NUM_SLOTFRAMES-1:0][LINK_COUNT_W-1:0] sf_count0,
    input logic [NUM_SLOTFRAMES-1:0][LINK_COUNT_W-1:0] sf_count1,
    input logic [NUM_SLOTFRAMES-1:0][LINK_COUNT_W-1:0] sf_start_index,
    input logic [     HOP_LEN_W-1:0]                   hop_len,
    input logic [       HOP_MAX-1:0][   CHANNEL_W-1:0] hop_list,
    input logic [NUM_SLOTFRAMES-1:0]                   cmd_enable_write,
    input logic [NUM_SLOTFRAMES-1:0]                   cmd_size_write,
    input logic [NUM_SLOTFRAMES-1:0]                   cmd_swap,
    input logic                                        cmd_hop_len_write,

    // Queue offer
    input logic [NUM_NBR:0] offer_ready,
    input logic [NUM_NBR:0] offer_window_zero,
    input logic             offer_tsu_eligible,

    // Packet RAM model
    input logic      ram_write,
    input ram_addr_t ram_addr,
    input ram_data_t ram_data,
    input logic      grant_stall,

    // Observed outputs
    output logic                           running,
    output logic                           pending,
    output asn_t                           asn,
    output nt_t                            slot_start_time,
    output logic                           ev_slot_start,
    output logic                           ev_prefetch,
    output logic                           ev_time_lost,
    output logic                           ev_stopped,
    output logic                           ev_started,
    output logic                           ev_start_late,
    output logic                           ev_run_refused,
    output logic                           ev_sync_lost,
    output logic                           ev_lost_regs,
    output logic                           ready,
    output logic                           cell_valid,
    output logic                           cell_slotframe,
    output logic                           cell_tx,
    output logic                           cell_rx,
    output logic                           cell_shared,
    output logic                           cell_sync,
    output logic      [         NBR_W-1:0] cell_neighbor,
    output logic      [     CHANNEL_W-1:0] cell_channel,
    output logic      [         NUM_NBR:0] cell_countdown,
    output logic                           cell_sync_candidate,
    output logic      [NUM_SLOTFRAMES-1:0] sf_active,
    output logic      [NUM_SLOTFRAMES-1:0] sf_bank,
    output logic      [NUM_SLOTFRAMES-1:0] sf_swap_pending,
    output logic      [NUM_SLOTFRAMES-1:0] sched_error,
    output logic                           mem_valid,
    output ram_addr_t                      mem_addr,
    output logic                           mem_grant
);

  nt_t               time_q;
  logic              step_q;
  slot_cfg_t         slot_cfg;
  slot_cmd_t         slot_cmd;
  sched_cfg_t        sched_cfg;
  sched_cmd_t        sched_cmd;
  instant_req_t      instant;
  slot_state_t       state;
  slot_events_t      events;
  slot_regs_events_t regs_events;
  mod_req_t          mod_req;
  mod_ans_t          mod_ans;
  txq_offer_t        offer;
  cell_t             next_cell;
  ram_req_t          mem_req;
  logic              grant;
  ram_data_t         rdata;
  sched_status_t     status;
  ram_data_t         ram_q       [RAM_WORDS];

  // Advance network time, with a step strobe on a load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
      step_q <= 1'b0;
    end else begin
      time_q <= nt_load ? nt_value : time_q + NT_W'(nt_advance);
      step_q <= nt_load;
    end
  end

  assign network_time = time_q;
  assign step = step_q;

  // Pack the configuration
  always_comb begin
    slot_cfg = '0;
    slot_cfg.template.length = ts_length;
    slot_cfg.us_ticks = us_ticks;
    slot_cfg.byte_ticks = byte_ticks;
    slot_cfg.tx_lead = tx_lead;
    slot_cfg.tx_lead_cca = tx_lead_cca;
    slot_cfg.template.tx_offset = tx_offset;
    slot_cfg.template.rx_wait = rx_wait;
    slot_cfg.prefetch = prefetch;
    slot_cfg.start_asn = start_asn;
    slot_cfg.start_time = start_time;
    slot_cmd.run = cmd_run;
    slot_cmd.stop = cmd_stop;
    for (int sf = 0; sf < NUM_SLOTFRAMES; sf++) begin
      sched_cfg.slotframe[sf].size = sf_size[sf];
      sched_cfg.slotframe[sf].enable = sf_enable[sf];
      sched_cfg.slotframe[sf].count0 = sf_count0[sf];
      sched_cfg.slotframe[sf].count1 = sf_count1[sf];
      sched_cfg.slotframe[sf].start_index = sf_start_index[sf];
    end
    sched_cfg.hop_len = hop_len;
    sched_cfg.hop_list = hop_list;
    sched_cmd.enable_write = cmd_enable_write;
    sched_cmd.size_write = cmd_size_write;
    sched_cmd.swap = cmd_swap;
    sched_cmd.hop_len_write = cmd_hop_len_write;
    instant.valid = instant_valid;
    instant.base = instant_base;
    instant.offset = ts_select_e'(instant_offset);
    instant.bytes = instant_bytes;
    instant.lead = lead_select_e'(instant_lead);
    offer.ready = offer_ready;
    offer.window_zero = offer_window_zero;
    offer.tsu_eligible = offer_tsu_eligible;
  end

  // Model the packet RAM and a grant that stalls on request
  assign grant = mem_req.valid && !grant_stall;

  always_ff @(posedge clk) begin
    if (ram_write) ram_q[ram_addr] <= ram_data;
    if (grant) rdata <= ram_q[mem_req.addr];
  end

  cty_tsch_slot u_slot (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tsu_tsch_network_time(time_q),
      .tsu_tsch_sync        (sync),
      .tsu_tsch_step        (step_q),
      .regs_slot_cfg        (slot_cfg),
      .regs_slot_cmd        (slot_cmd),
      .seq_slot_instant     (instant),
      .slot_seq_fire        (instant_fire),
      .slot_seq_instant     (instant_value),
      .sched_slot_mod       (mod_req),
      .sched_slot_ready     (ready),
      .slot_sched_mod       (mod_ans),
      .slot_all_state       (state),
      .slot_all_events      (events),
      .slot_regs_events     (regs_events)
  );

  cty_tsch_sched u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_sched_cfg   (sched_cfg),
      .regs_sched_cmd   (sched_cmd),
      .slot_all_state   (state),
      .slot_all_events  (events),
      .slot_sched_mod   (mod_ans),
      .sched_slot_mod   (mod_req),
      .sched_slot_ready (ready),
      .txq_sched_offer  (offer),
      .sched_txq_cell   (next_cell),
      .sched_mem_req    (mem_req),
      .mem_sched_grant  (grant),
      .mem_all_rdata    (rdata),
      .sched_regs_status(status),
      .sched_regs_error (sched_error)
  );

  // Unpack the outputs
  always_comb begin
    running = state.running;
    pending = state.pending;
    asn = state.asn;
    slot_start_time = state.slot_start;
    ev_slot_start = events.slot_start;
    ev_prefetch = events.prefetch;
    ev_time_lost = events.time_lost;
    ev_stopped = events.stopped;
    ev_started = regs_events.started;
    ev_start_late = regs_events.start_late;
    ev_run_refused = regs_events.run_refused;
    ev_sync_lost = regs_events.sync_lost;
    ev_lost_regs = regs_events.time_lost;
    cell_valid = next_cell.valid;
    cell_slotframe = next_cell.slotframe;
    cell_tx = next_cell.tx;
    cell_rx = next_cell.rx;
    cell_shared = next_cell.shared;
    cell_sync = next_cell.sync;
    cell_neighbor = next_cell.neighbor;
    cell_channel = next_cell.channel;
    cell_countdown = next_cell.countdown;
    cell_sync_candidate = next_cell.sync_candidate;
    sf_active = status.active;
    sf_bank = status.bank;
    sf_swap_pending = status.swap_pending;
    mem_valid = mem_req.valid;
    mem_addr = mem_req.addr;
    mem_grant = grant;
  end

endmodule
