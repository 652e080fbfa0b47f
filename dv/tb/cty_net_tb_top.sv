// TSU and TSCH network testbench harness

`timescale 1ns / 1fs

module cty_net_tb_top #(
    parameter int unsigned NODES = 5
) (
    // Clocks and resets
    input logic clk  [NODES],
    input logic rst_n[NODES],

    // TSU host APB3
    input  logic        psel        [NODES],
    input  logic        penable     [NODES],
    input  logic        pwrite      [NODES],
    input  logic [11:0] paddr       [NODES],
    input  logic [31:0] pwdata      [NODES],
    output logic [31:0] prdata      [NODES],
    output logic        pready      [NODES],
    output logic        pslverr     [NODES],
    output logic        tsu_host_irq[NODES],

    // TSCH host APB3
    input  logic        tsch_psel     [NODES],
    input  logic        tsch_penable  [NODES],
    input  logic        tsch_pwrite   [NODES],
    input  logic [11:0] tsch_paddr    [NODES],
    input  logic [31:0] tsch_pwdata   [NODES],
    output logic [31:0] tsch_prdata   [NODES],
    output logic        tsch_pready   [NODES],
    output logic        tsch_pslverr  [NODES],
    output logic        tsch_host_irq [NODES],

    // Radio RX, one set of nets per node seen by both blocks
    input logic       radio_tsch_sfd     [NODES],
    input logic [5:0] radio_tsu_sfd_phase[NODES],
    input logic       radio_tsch_rx_valid[NODES],
    input logic       radio_tsch_rx_phr  [NODES],
    input logic [7:0] radio_tsch_rx_data [NODES],

    // Radio channel and TX
    output logic [3:0] tsch_radio_channel  [NODES],
    output logic       tsch_radio_rx_on    [NODES],
    output logic       tsch_radio_tx_cca   [NODES],
    output logic       tsch_radio_tx_valid [NODES],
    output logic [7:0] tsch_radio_tx_data  [NODES],
    input  logic       radio_tsch_tx_ready [NODES],
    input  logic       radio_tsch_tx_start [NODES],
    input  logic       radio_tsch_cca_abort[NODES],

    // Observed internal nets
    output logic        tsu_pin_pulse        [NODES],
    output logic [47:0] tsu_tsch_network_time[NODES],
    output logic        tsu_tsch_sync        [NODES],
    output logic        tsu_tsch_step        [NODES],
    output logic        tsu_tsch_sync_frame  [NODES],
    output logic        tsu_tsch_tx_valid    [NODES],
    output logic        tsch_tsu_tx_ready    [NODES],
    output logic        tsch_tsu_tx_start    [NODES],
    output logic        tsch_tsu_cca_abort   [NODES]
);

  for (genvar i = 0; i < NODES; i++) begin : g_node
    logic [7:0] tsu_tsch_tx_data;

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
        .radio_tsu_sfd        (radio_tsch_sfd[i]),
        .radio_tsu_sfd_phase  (radio_tsu_sfd_phase[i]),
        .radio_tsu_rx_valid   (radio_tsch_rx_valid[i]),
        .radio_tsu_rx_phr     (radio_tsch_rx_phr[i]),
        .radio_tsu_rx_data    (radio_tsch_rx_data[i]),
        .tsu_radio_tx_valid   (tsu_tsch_tx_valid[i]),
        .tsu_radio_tx_data    (tsu_tsch_tx_data),
        .radio_tsu_tx_ready   (tsch_tsu_tx_ready[i]),
        .radio_tsu_tx_start   (tsch_tsu_tx_start[i]),
        .radio_tsu_cca_abort  (tsch_tsu_cca_abort[i]),
        .tsu_pin_pulse        (tsu_pin_pulse[i]),
        .tsu_tsch_network_time(tsu_tsch_network_time[i]),
        .tsu_tsch_sync        (tsu_tsch_sync[i]),
        .tsu_tsch_step        (tsu_tsch_step[i]),
        .tsu_tsch_sync_frame  (tsu_tsch_sync_frame[i])
    );

    cty_tsch u_tsch (
        .clk                  (clk[i]),
        .rst_n                (rst_n[i]),
        .psel                 (tsch_psel[i]),
        .penable              (tsch_penable[i]),
        .pwrite               (tsch_pwrite[i]),
        .paddr                (tsch_paddr[i]),
        .pwdata               (tsch_pwdata[i]),
        .prdata               (tsch_prdata[i]),
        .pready               (tsch_pready[i]),
        .pslverr              (tsch_pslverr[i]),
        .tsch_host_irq        (tsch_host_irq[i]),
        .tsu_tsch_network_time(tsu_tsch_network_time[i]),
        .tsu_tsch_sync        (tsu_tsch_sync[i]),
        .tsu_tsch_step        (tsu_tsch_step[i]),
        .tsu_tsch_sync_frame  (tsu_tsch_sync_frame[i]),
        .tsu_tsch_tx_valid    (tsu_tsch_tx_valid[i]),
        .tsu_tsch_tx_data     (tsu_tsch_tx_data),
        .tsch_tsu_tx_ready    (tsch_tsu_tx_ready[i]),
        .tsch_tsu_tx_start    (tsch_tsu_tx_start[i]),
        .tsch_tsu_cca_abort   (tsch_tsu_cca_abort[i]),
        .radio_tsch_sfd       (radio_tsch_sfd[i]),
        .radio_tsch_rx_valid  (radio_tsch_rx_valid[i]),
        .radio_tsch_rx_phr    (radio_tsch_rx_phr[i]),
        .radio_tsch_rx_data   (radio_tsch_rx_data[i]),
        .tsch_radio_channel   (tsch_radio_channel[i]),
        .tsch_radio_rx_on     (tsch_radio_rx_on[i]),
        .tsch_radio_tx_cca    (tsch_radio_tx_cca[i]),
        .tsch_radio_tx_valid  (tsch_radio_tx_valid[i]),
        .tsch_radio_tx_data   (tsch_radio_tx_data[i]),
        .radio_tsch_tx_ready  (radio_tsch_tx_ready[i]),
        .radio_tsch_tx_start  (radio_tsch_tx_start[i]),
        .radio_tsch_cca_abort (radio_tsch_cca_abort[i])
    );
  end

endmodule
