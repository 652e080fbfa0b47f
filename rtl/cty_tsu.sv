// Clarity-TSU top level

module cty_tsu
  import cty_pkg::*;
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
    output logic                  tsu_host_irq,

    // Radio RX
    input logic               radio_tsu_sfd,
    input logic [PHASE_W-1:0] radio_tsu_sfd_phase,
    input logic               radio_tsu_rx_valid,
    input logic               radio_tsu_rx_phr,
    input logic [ BYTE_W-1:0] radio_tsu_rx_data,

    // Radio TX
    output logic              tsu_radio_tx_valid,
    output logic [BYTE_W-1:0] tsu_radio_tx_data,
    input  logic              radio_tsu_tx_ready,
    input  logic              radio_tsu_tx_start,
    input  logic              radio_tsu_cca_abort,

    // Pulse output
    output logic tsu_pin_pulse,

    // TSCH time port
    output logic [LOCAL_W-1:0] tsu_tsch_network_time,
    output logic               tsu_tsch_sync,
    output logic               tsu_tsch_step,
    output logic               tsu_tsch_sync_frame
);

  logic                            rst_sync_n;

  logic                            regs_enable;
  timebase_cfg_t                   regs_timebase_cfg;
  timebase_cmd_t                   regs_timebase_cmd;
  stamp_cfg_t                      regs_stamp_cfg;
  template_t                       regs_template;
  txins_cfg_t                      regs_txins_cfg;
  flood_cfg_t                      regs_flood_cfg;
  regress_cfg_t                    regs_regress_cfg;
  logic                            regs_stamp_pop;

  local_t                          timebase_local;
  air_time_t                       timebase_stamp_network_time;
  fit_event_t                      timebase_flood_fit;
  sync_state_t                     timebase_flood_state;
  timebase_status_t                timebase_regs_status;
  timebase_events_t                timebase_regs_events;
  time_port_t                      timebase_tsch_time;

  rx_start_t                       stamp_rxparse_start;
  sync_rx_t                        stamp_flood_sync;
  tx_stamp_t                       stamp_txins_event;
  queue_head_t                     stamp_regs_head;
  stamp_events_t                   stamp_regs_events;

  verdict_t                        rxparse_stamp_verdict;

  logic             [ EPOCH_W-1:0] flood_epoch;
  logic                            flood_timebase_root;
  logic                            flood_timebase_new_epoch;
  point_t                          flood_regress_point;
  logic                            flood_txins_req_valid;
  tx_req_t                         flood_txins_req;
  flood_status_t                   flood_regs_status;
  flood_events_t                   flood_regs_events;

  logic                            txins_flood_req_ready;
  tx_state_t                       txins_state;

  fit_t                            regress_timebase_fit;
  fit_event_t                      regress_fit_event;
  logic             [POINTS_W-1:0] regress_regs_points;

  // Reset synchronizer
  cty_sync_rst u_sync_rst (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Registers and interrupt
  cty_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .regs_host_irq       (tsu_host_irq),
      .regs_all_enable     (regs_enable),
      .regs_timebase_cfg   (regs_timebase_cfg),
      .regs_timebase_cmd   (regs_timebase_cmd),
      .regs_stamp_cfg      (regs_stamp_cfg),
      .regs_all_template   (regs_template),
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
      .regress_regs_fit    (regress_fit_event),
      .regress_regs_points (regress_regs_points)
  );

  // Local counter and network time
  cty_timebase u_timebase (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .regs_timebase_enable       (regs_enable),
      .regs_timebase_cfg          (regs_timebase_cfg),
      .regs_timebase_cmd          (regs_timebase_cmd),
      .regress_timebase_fit       (regress_timebase_fit),
      .flood_timebase_epoch       (flood_epoch),
      .flood_timebase_root        (flood_timebase_root),
      .flood_timebase_new_epoch   (flood_timebase_new_epoch),
      .timebase_all_local         (timebase_local),
      .timebase_stamp_network_time(timebase_stamp_network_time),
      .timebase_flood_fit         (timebase_flood_fit),
      .timebase_flood_state       (timebase_flood_state),
      .timebase_regs_status       (timebase_regs_status),
      .timebase_regs_events       (timebase_regs_events),
      .timebase_pin_pulse         (tsu_pin_pulse),
      .timebase_tsch_time         (timebase_tsch_time)
  );

  // SFD capture and stamp queue
  cty_stamp u_stamp (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .regs_stamp_enable          (regs_enable),
      .regs_stamp_cfg             (regs_stamp_cfg),
      .radio_stamp_sfd            (radio_tsu_sfd),
      .radio_stamp_phase          (radio_tsu_sfd_phase),
      .radio_stamp_tx_start       (radio_tsu_tx_start),
      .radio_stamp_cca_abort      (radio_tsu_cca_abort),
      .timebase_stamp_local       (timebase_local),
      .timebase_stamp_network_time(timebase_stamp_network_time),
      .stamp_rxparse_start        (stamp_rxparse_start),
      .rxparse_stamp_verdict      (rxparse_stamp_verdict),
      .stamp_flood_sync           (stamp_flood_sync),
      .txins_stamp_state          (txins_state),
      .stamp_txins_event          (stamp_txins_event),
      .regs_stamp_pop             (regs_stamp_pop),
      .stamp_regs_head            (stamp_regs_head),
      .stamp_regs_events          (stamp_regs_events)
  );

  // RX parser
  cty_rxparse u_rxparse (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .regs_rxparse_enable  (regs_enable),
      .regs_rxparse_template(regs_template),
      .radio_rxparse_valid  (radio_tsu_rx_valid),
      .radio_rxparse_phr    (radio_tsu_rx_phr),
      .radio_rxparse_data   (radio_tsu_rx_data),
      .stamp_rxparse_start  (stamp_rxparse_start),
      .rxparse_stamp_verdict(rxparse_stamp_verdict)
  );

  // Flood protocol
  cty_flood u_flood (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .regs_flood_enable       (regs_enable),
      .regs_flood_cfg          (regs_flood_cfg),
      .stamp_flood_sync        (stamp_flood_sync),
      .flood_all_epoch         (flood_epoch),
      .flood_timebase_root     (flood_timebase_root),
      .flood_timebase_new_epoch(flood_timebase_new_epoch),
      .flood_regress_point     (flood_regress_point),
      .regress_flood_fit       (regress_fit_event),
      .timebase_flood_fit      (timebase_flood_fit),
      .timebase_flood_state    (timebase_flood_state),
      .flood_txins_req_valid   (flood_txins_req_valid),
      .flood_txins_req         (flood_txins_req),
      .txins_flood_req_ready   (txins_flood_req_ready),
      .txins_flood_state       (txins_state),
      .flood_regs_status       (flood_regs_status),
      .flood_regs_events       (flood_regs_events)
  );

  // TX frame builder
  cty_txins u_txins (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .regs_txins_template  (regs_template),
      .regs_txins_cfg       (regs_txins_cfg),
      .flood_txins_req_valid(flood_txins_req_valid),
      .flood_txins_req      (flood_txins_req),
      .txins_flood_req_ready(txins_flood_req_ready),
      .txins_radio_valid    (tsu_radio_tx_valid),
      .txins_radio_data     (tsu_radio_tx_data),
      .radio_txins_ready    (radio_tsu_tx_ready),
      .stamp_txins_event    (stamp_txins_event),
      .txins_all_state      (txins_state)
  );

  // Least-squares fit
  cty_regress u_regress (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .regs_regress_cfg      (regs_regress_cfg),
      .timebase_regress_local(timebase_local),
      .flood_regress_point   (flood_regress_point),
      .flood_regress_epoch   (flood_epoch),
      .regress_timebase_fit  (regress_timebase_fit),
      .regress_all_fit       (regress_fit_event),
      .regress_regs_points   (regress_regs_points)
  );

  // TSCH time port
  // The sync-frame strobe is the registered good-sync event that cty_stamp
  // hands to cty_flood, so it does not depend on the flood rules.
  assign tsu_tsch_network_time = timebase_tsch_time.network_time;
  assign tsu_tsch_sync = timebase_tsch_time.sync;
  assign tsu_tsch_step = timebase_tsch_time.step;
  assign tsu_tsch_sync_frame = stamp_flood_sync.valid;

endmodule
