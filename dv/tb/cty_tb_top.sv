// Multi-node testbench harness

`timescale 1ns / 1fs

module cty_tb_top
  import cty_pkg::*;
#(
    parameter int unsigned NODES = 2
) (
    // Clocks and resets
    input logic clk  [NODES],
    input logic rst_n[NODES],

    // Host APB3
    input  logic                  psel        [NODES],
    input  logic                  penable     [NODES],
    input  logic                  pwrite      [NODES],
    input  logic [APB_ADDR_W-1:0] paddr       [NODES],
    input  logic [APB_DATA_W-1:0] pwdata      [NODES],
    output logic [APB_DATA_W-1:0] prdata      [NODES],
    output logic                  pready      [NODES],
    output logic                  pslverr     [NODES],
    output logic                  tsu_host_irq[NODES],

    // Radio RX
    input logic               radio_tsu_sfd      [NODES],
    input logic [PHASE_W-1:0] radio_tsu_sfd_phase[NODES],
    input logic               radio_tsu_rx_valid [NODES],
    input logic               radio_tsu_rx_phr   [NODES],
    input logic [ BYTE_W-1:0] radio_tsu_rx_data  [NODES],

    // Radio TX
    output logic              tsu_radio_tx_valid [NODES],
    output logic [BYTE_W-1:0] tsu_radio_tx_data  [NODES],
    input  logic              radio_tsu_tx_ready [NODES],
    input  logic              radio_tsu_tx_start [NODES],
    input  logic              radio_tsu_cca_abort[NODES],

    // Pulse outputs
    output logic tsu_pin_pulse[NODES],

    // TSCH time ports
    output logic [LOCAL_W-1:0] tsu_tsch_network_time[NODES],
    output logic               tsu_tsch_sync        [NODES],
    output logic               tsu_tsch_step        [NODES],
    output logic               tsu_tsch_sync_frame  [NODES]
);

  for (genvar i = 0; i < NODES; i++) begin : g_node
    cty_tsu u_tsu (
        .clk                  (clk[i]),
        .rst_n                (rst_n[i]),
        .psel                 (psel[i]),
        .penable              (penable[i]),
        .pwrite               (pwrite[i]),
        .paddr                (paddr[i]),
        .pwdata               (pwdata[i]),
        .prdata               (prdata[i]),
        .pready               (pready[i]),
        .pslverr              (pslverr[i]),
        .tsu_host_irq         (tsu_host_irq[i]),
        .radio_tsu_sfd        (radio_tsu_sfd[i]),
        .radio_tsu_sfd_phase  (radio_tsu_sfd_phase[i]),
        .radio_tsu_rx_valid   (radio_tsu_rx_valid[i]),
        .radio_tsu_rx_phr     (radio_tsu_rx_phr[i]),
        .radio_tsu_rx_data    (radio_tsu_rx_data[i]),
        .tsu_radio_tx_valid   (tsu_radio_tx_valid[i]),
        .tsu_radio_tx_data    (tsu_radio_tx_data[i]),
        .radio_tsu_tx_ready   (radio_tsu_tx_ready[i]),
        .radio_tsu_tx_start   (radio_tsu_tx_start[i]),
        .radio_tsu_cca_abort  (radio_tsu_cca_abort[i]),
        .tsu_pin_pulse        (tsu_pin_pulse[i]),
        .tsu_tsch_network_time(tsu_tsch_network_time[i]),
        .tsu_tsch_sync        (tsu_tsch_sync[i]),
        .tsu_tsch_step        (tsu_tsch_step[i]),
        .tsu_tsch_sync_frame  (tsu_tsch_sync_frame[i])
    );
  end

endmodule
