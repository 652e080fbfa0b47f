// TSCH multi-node testbench harness

`timescale 1ns / 1fs

module cty_tsch_tb_top #(
    parameter int unsigned NODES = 2
) (
    // Clocks and resets
    input logic clk  [NODES],
    input logic rst_n[NODES],

    // Host APB3
    input  logic        psel         [NODES],
    input  logic        penable      [NODES],
    input  logic        pwrite       [NODES],
    input  logic [11:0] paddr        [NODES],
    input  logic [31:0] pwdata       [NODES],
    output logic [31:0] prdata       [NODES],
    output logic        pready       [NODES],
    output logic        pslverr      [NODES],
    output logic        tsch_host_irq[NODES],

    // Time port model controls
    input logic [47:0] tb_nt_offset    [NODES],
    input logic        tb_sync         [NODES],
    input logic        tb_sync_frame   [NODES],

    // Time port as the block sees it
    output logic [47:0] tsu_tsch_network_time[NODES],
    output logic        tsu_tsch_sync        [NODES],
    output logic        tsu_tsch_step        [NODES],
    output logic        tsu_tsch_sync_frame  [NODES],

    // TSU TX frame source
    input  logic       tsu_tsch_tx_valid [NODES],
    input  logic [7:0] tsu_tsch_tx_data  [NODES],
    output logic       tsch_tsu_tx_ready [NODES],
    output logic       tsch_tsu_tx_start [NODES],
    output logic       tsch_tsu_cca_abort[NODES],

    // Radio RX
    input logic       radio_tsch_sfd     [NODES],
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
    input  logic       radio_tsch_cca_abort[NODES]
);

  // Ideal network time is counted in ticks of 12.5 ns of simulation time, so
  // every node sees the same time, as TSU-synced nodes do.
  localparam longint unsigned TICK_FS = 64'd12_500_000;
  localparam longint unsigned FS_PER_NS = 64'd1_000_000;

  for (genvar i = 0; i < NODES; i++) begin : g_node
    logic [47:0] offset_applied_q;
    logic [47:0] network_time_q;
    logic        step_q;
    logic        sync_q;

    // Sample ideal time at this node's edge, and apply an offset change as a
    // step together with its first value
    always_ff @(posedge clk[i]) begin
      network_time_q   <= 48'(longint'($realtime * real'(FS_PER_NS) + 0.5) / TICK_FS)
                          + tb_nt_offset[i];
      step_q           <= tb_nt_offset[i] != offset_applied_q;
      offset_applied_q <= tb_nt_offset[i];
      sync_q           <= tb_sync[i];
    end

    assign tsu_tsch_network_time[i] = network_time_q;
    assign tsu_tsch_step[i]         = step_q;
    assign tsu_tsch_sync[i]         = sync_q;

    // Drive the sync frame strobe right after the edge, as a flop would
    assign tsu_tsch_sync_frame[i]   = tb_sync_frame[i];

    cty_tsch u_tsch (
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
        .tsch_host_irq        (tsch_host_irq[i]),
        .tsu_tsch_network_time(tsu_tsch_network_time[i]),
        .tsu_tsch_sync        (tsu_tsch_sync[i]),
        .tsu_tsch_step        (tsu_tsch_step[i]),
        .tsu_tsch_sync_frame  (tsu_tsch_sync_frame[i]),
        .tsu_tsch_tx_valid    (tsu_tsch_tx_valid[i]),
        .tsu_tsch_tx_data     (tsu_tsch_tx_data[i]),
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
