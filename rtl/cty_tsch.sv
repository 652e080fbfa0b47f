// Clarity-TSCH top level

module cty_tsch
  import cty_tsch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host APB3
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  tsch_host_irq,

    // TSU time port
    input logic [NT_W-1:0] tsu_tsch_network_time,
    input logic            tsu_tsch_sync,
    input logic            tsu_tsch_step,
    input logic            tsu_tsch_sync_frame,

    // TSU TX frames
    input  logic              tsu_tsch_tx_valid,
    input  logic [BYTE_W-1:0] tsu_tsch_tx_data,
    output logic              tsch_tsu_tx_ready,
    output logic              tsch_tsu_tx_start,
    output logic              tsch_tsu_cca_abort,

    // Radio RX
    input logic              radio_tsch_sfd,
    input logic              radio_tsch_rx_valid,
    input logic              radio_tsch_rx_phr,
    input logic [BYTE_W-1:0] radio_tsch_rx_data,

    // Radio control
    output logic [CHANNEL_W-1:0] tsch_radio_channel,
    output logic                 tsch_radio_rx_on,
    output logic                 tsch_radio_tx_cca,

    // Radio TX
    output logic              tsch_radio_tx_valid,
    output logic [BYTE_W-1:0] tsch_radio_tx_data,
    input  logic              radio_tsch_tx_ready,
    input  logic              radio_tsch_tx_start,
    input  logic              radio_tsch_cca_abort
);

  logic                                  rst_sync_n;

  slot_cfg_t                             regs_slot_cfg;
  slot_cmd_t                             regs_slot_cmd;
  sched_cfg_t                            regs_sched_cfg;
  sched_cmd_t                            regs_sched_cmd;
  txq_cfg_t                              regs_txq_cfg;
  desc_cmd_t                             regs_txq_desc_cmd;
  nbr_cmd_t                              regs_txq_nbr_cmd;
  lfsr_seed_t                            regs_txq_seed;
  addr_cfg_t                             regs_addr_cfg;
  seq_cfg_t                              regs_seq_cfg;
  logic              [ NUM_RX_BUF-1:0]   regs_rx_release;
  ram_req_t                              regs_mem_req;

  slot_state_t                           slot_all_state;
  slot_events_t                          slot_all_events;
  slot_regs_events_t                     slot_regs_events;
  logic                                  slot_seq_fire;
  nt_t                                   slot_seq_instant;
  mod_ans_t                              slot_sched_mod;

  mod_req_t                              sched_slot_mod;
  logic                                  sched_slot_ready;
  cell_t                                 sched_txq_cell;
  sched_status_t                         sched_regs_status;
  logic              [NUM_SLOTFRAMES-1:0] sched_regs_error;
  ram_req_t                              sched_mem_req;

  txq_offer_t                            txq_sched_offer;
  plan_t                                 txq_seq_plan;
  logic                                  txq_seq_plan_valid;
  dup_answer_t                           txq_rx_dup_answer;
  desc_t             [   NUM_DESC-1:0]   txq_all_desc;
  nbr_t              [    NUM_NBR-1:0]   txq_regs_nbr;
  nbr_t                                  txq_regs_nbr_any;
  logic              [     LFSR_W-1:0]   txq_regs_lfsr;
  logic              [   NUM_DESC-1:0]   txq_regs_tx_done;
  logic                                  txq_regs_desc_refused;
  logic                                  txq_seq_tsu_abort;

  instant_req_t                          seq_slot_instant;
  outcome_t                              seq_txq_outcome;
  tx_req_t                               seq_tx_req;
  logic                                  seq_tx_abort;
  rx_context_t                           seq_rx_context;
  logic                                  seq_rx_hold;
  seq_regs_events_t                      seq_regs_events;

  tx_status_t                            tx_seq_status;
  ram_req_t                              tx_mem_req;

  rx_event_t                             rx_seq_event;
  dup_query_t                            rx_txq_dup_query;
  dup_record_t                           rx_txq_dup_record;
  logic              [ NUM_RX_BUF-1:0]   rx_regs_full;
  rx_regs_events_t                       rx_regs_events;
  ram_req_t                              rx_mem_req;

  logic                                  mem_rx_grant;
  logic                                  mem_tx_grant;
  logic                                  mem_sched_grant;
  logic                                  mem_regs_grant;
  ram_data_t                             mem_all_rdata;

  // Reset synchronizer
  cty_sync_rst u_sync_rst (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Registers, descriptors and interrupt
  cty_tsch_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .regs_host_irq        (tsch_host_irq),
      .tsu_tsch_sync        (tsu_tsch_sync),
      .regs_slot_cfg        (regs_slot_cfg),
      .regs_slot_cmd        (regs_slot_cmd),
      .regs_sched_cfg       (regs_sched_cfg),
      .regs_sched_cmd       (regs_sched_cmd),
      .regs_txq_cfg         (regs_txq_cfg),
      .regs_txq_desc_cmd    (regs_txq_desc_cmd),
      .regs_txq_nbr_cmd     (regs_txq_nbr_cmd),
      .regs_txq_seed        (regs_txq_seed),
      .regs_addr_cfg        (regs_addr_cfg),
      .regs_seq_cfg         (regs_seq_cfg),
      .regs_rx_release      (regs_rx_release),
      .regs_mem_req         (regs_mem_req),
      .mem_regs_grant       (mem_regs_grant),
      .mem_all_rdata        (mem_all_rdata),
      .slot_all_state       (slot_all_state),
      .slot_regs_events     (slot_regs_events),
      .sched_regs_status    (sched_regs_status),
      .sched_regs_error     (sched_regs_error),
      .txq_all_desc         (txq_all_desc),
      .txq_regs_nbr         (txq_regs_nbr),
      .txq_regs_nbr_any     (txq_regs_nbr_any),
      .txq_regs_lfsr        (txq_regs_lfsr),
      .txq_regs_tx_done     (txq_regs_tx_done),
      .txq_regs_desc_refused(txq_regs_desc_refused),
      .rx_regs_full         (rx_regs_full),
      .rx_regs_events       (rx_regs_events),
      .seq_regs_events      (seq_regs_events)
  );

  // Packet RAM and arbiter
  cty_tsch_mem u_mem (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .rx_mem_req     (rx_mem_req),
      .tx_mem_req     (tx_mem_req),
      .sched_mem_req  (sched_mem_req),
      .regs_mem_req   (regs_mem_req),
      .mem_rx_grant   (mem_rx_grant),
      .mem_tx_grant   (mem_tx_grant),
      .mem_sched_grant(mem_sched_grant),
      .mem_regs_grant (mem_regs_grant),
      .mem_all_rdata  (mem_all_rdata)
  );

  // Slot clock
  cty_tsch_slot u_slot (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .tsu_tsch_network_time(tsu_tsch_network_time),
      .tsu_tsch_sync        (tsu_tsch_sync),
      .tsu_tsch_step        (tsu_tsch_step),
      .regs_slot_cfg        (regs_slot_cfg),
      .regs_slot_cmd        (regs_slot_cmd),
      .seq_slot_instant     (seq_slot_instant),
      .sched_slot_mod       (sched_slot_mod),
      .sched_slot_ready     (sched_slot_ready),
      .slot_all_state       (slot_all_state),
      .slot_all_events      (slot_all_events),
      .slot_regs_events     (slot_regs_events),
      .slot_seq_fire        (slot_seq_fire),
      .slot_seq_instant     (slot_seq_instant),
      .slot_sched_mod       (slot_sched_mod)
  );

  // Slotframe walkers and cell choice
  cty_tsch_sched u_sched (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .regs_sched_cfg   (regs_sched_cfg),
      .regs_sched_cmd   (regs_sched_cmd),
      .slot_all_state   (slot_all_state),
      .slot_all_events  (slot_all_events),
      .slot_sched_mod   (slot_sched_mod),
      .sched_slot_mod   (sched_slot_mod),
      .sched_slot_ready (sched_slot_ready),
      .txq_sched_offer  (txq_sched_offer),
      .sched_txq_cell   (sched_txq_cell),
      .sched_mem_req    (sched_mem_req),
      .mem_sched_grant  (mem_sched_grant),
      .mem_all_rdata    (mem_all_rdata),
      .sched_regs_status(sched_regs_status),
      .sched_regs_error (sched_regs_error)
  );

  // Descriptors, neighbors and retries
  cty_tsch_txq u_txq (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .regs_txq_cfg         (regs_txq_cfg),
      .regs_txq_desc_cmd    (regs_txq_desc_cmd),
      .regs_txq_nbr_cmd     (regs_txq_nbr_cmd),
      .regs_txq_seed        (regs_txq_seed),
      .regs_seq_cfg         (regs_seq_cfg),
      .slot_all_state       (slot_all_state),
      .slot_all_events      (slot_all_events),
      .tsu_tsch_tx_valid    (tsu_tsch_tx_valid),
      .sched_txq_cell       (sched_txq_cell),
      .txq_sched_offer      (txq_sched_offer),
      .txq_seq_plan         (txq_seq_plan),
      .txq_seq_plan_valid   (txq_seq_plan_valid),
      .txq_seq_tsu_abort    (txq_seq_tsu_abort),
      .seq_txq_outcome      (seq_txq_outcome),
      .rx_txq_dup_query     (rx_txq_dup_query),
      .txq_rx_dup_answer    (txq_rx_dup_answer),
      .rx_txq_dup_record    (rx_txq_dup_record),
      .txq_all_desc         (txq_all_desc),
      .txq_regs_nbr         (txq_regs_nbr),
      .txq_regs_nbr_any     (txq_regs_nbr_any),
      .txq_regs_lfsr        (txq_regs_lfsr),
      .txq_regs_tx_done     (txq_regs_tx_done),
      .txq_regs_desc_refused(txq_regs_desc_refused)
  );

  // Slot sequencer and radio TX port owner
  cty_tsch_seq u_seq (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .regs_seq_cfg        (regs_seq_cfg),
      .tsu_tsch_sync       (tsu_tsch_sync),
      .slot_all_state      (slot_all_state),
      .slot_all_events     (slot_all_events),
      .slot_seq_fire       (slot_seq_fire),
      .slot_seq_instant    (slot_seq_instant),
      .seq_slot_instant    (seq_slot_instant),
      .txq_seq_plan        (txq_seq_plan),
      .txq_seq_plan_valid  (txq_seq_plan_valid),
      .txq_seq_tsu_abort   (txq_seq_tsu_abort),
      .txq_all_desc        (txq_all_desc),
      .seq_txq_outcome     (seq_txq_outcome),
      .seq_tx_req          (seq_tx_req),
      .seq_tx_abort        (seq_tx_abort),
      .tx_seq_status       (tx_seq_status),
      .rx_seq_event        (rx_seq_event),
      .seq_rx_context      (seq_rx_context),
      .seq_rx_hold         (seq_rx_hold),
      .tsu_tsch_tx_valid   (tsu_tsch_tx_valid),
      .tsch_tsu_tx_start   (tsch_tsu_tx_start),
      .tsch_tsu_cca_abort  (tsch_tsu_cca_abort),
      .radio_tsch_tx_start (radio_tsch_tx_start),
      .radio_tsch_cca_abort(radio_tsch_cca_abort),
      .tsch_radio_channel  (tsch_radio_channel),
      .tsch_radio_rx_on    (tsch_radio_rx_on),
      .tsch_radio_tx_cca   (tsch_radio_tx_cca),
      .seq_regs_events     (seq_regs_events)
  );

  // TX byte source and Enhanced ACK builder
  cty_tsch_tx u_tx (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .regs_us_ticks      (regs_slot_cfg.us_ticks),
      .slot_all_state     (slot_all_state),
      .txq_all_desc       (txq_all_desc),
      .seq_tx_req         (seq_tx_req),
      .seq_tx_abort       (seq_tx_abort),
      .tx_seq_status      (tx_seq_status),
      .tx_mem_req         (tx_mem_req),
      .mem_tx_grant       (mem_tx_grant),
      .mem_all_rdata      (mem_all_rdata),
      .tsu_tsch_tx_valid  (tsu_tsch_tx_valid),
      .tsu_tsch_tx_data   (tsu_tsch_tx_data),
      .tsch_tsu_tx_ready  (tsch_tsu_tx_ready),
      .tsch_radio_tx_valid(tsch_radio_tx_valid),
      .tsch_radio_tx_data (tsch_radio_tx_data),
      .radio_tsch_tx_ready(radio_tsch_tx_ready)
  );

  // RX parser, filter and buffer writer
  cty_tsch_rx u_rx (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .regs_addr_cfg        (regs_addr_cfg),
      .regs_rx_latency      (regs_slot_cfg.rx_latency),
      .regs_rx_release      (regs_rx_release),
      .tsu_tsch_network_time(tsu_tsch_network_time),
      .tsu_tsch_sync_frame  (tsu_tsch_sync_frame),
      .slot_all_state       (slot_all_state),
      .seq_rx_context       (seq_rx_context),
      .seq_rx_hold          (seq_rx_hold),
      .radio_tsch_sfd       (radio_tsch_sfd),
      .radio_tsch_rx_valid  (radio_tsch_rx_valid),
      .radio_tsch_rx_phr    (radio_tsch_rx_phr),
      .radio_tsch_rx_data   (radio_tsch_rx_data),
      .rx_seq_event         (rx_seq_event),
      .rx_txq_dup_query     (rx_txq_dup_query),
      .txq_rx_dup_answer    (txq_rx_dup_answer),
      .rx_txq_dup_record    (rx_txq_dup_record),
      .rx_mem_req           (rx_mem_req),
      .mem_rx_grant         (mem_rx_grant),
      .rx_regs_full         (rx_regs_full),
      .rx_regs_events       (rx_regs_events)
  );

endmodule
