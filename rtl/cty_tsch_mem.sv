// Packet RAM and its arbiter

module cty_tsch_mem
  import cty_tsch_pkg::*;
(
    input logic clk,
    // The arbiter holds no state, and every requester is reset at its source
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    // Requests by priority
    input ram_req_t rx_mem_req,
    input ram_req_t tx_mem_req,
    input ram_req_t sched_mem_req,
    input ram_req_t regs_mem_req,

    // Grants in the cycle of the access
    output logic mem_rx_grant,
    output logic mem_tx_grant,
    output logic mem_sched_grant,
    output logic mem_regs_grant,

    // Read data in the cycle after a read grant
    output ram_data_t mem_all_rdata
);

  ram_req_t mem_ram_req;

  // Grant by fixed priority
  assign mem_rx_grant = rx_mem_req.valid;
  assign mem_tx_grant = tx_mem_req.valid && !rx_mem_req.valid;
  assign mem_sched_grant = sched_mem_req.valid && !rx_mem_req.valid && !tx_mem_req.valid;
  assign mem_regs_grant = regs_mem_req.valid && !rx_mem_req.valid && !tx_mem_req.valid &&
      !sched_mem_req.valid;

  // Pass the granted request to the RAM
  always_comb begin
    if (rx_mem_req.valid) mem_ram_req = rx_mem_req;
    else if (tx_mem_req.valid) mem_ram_req = tx_mem_req;
    else if (sched_mem_req.valid) mem_ram_req = sched_mem_req;
    else mem_ram_req = regs_mem_req;
  end

  // Write whole words, because every port writes 32 bits
  cty_tsch_ram u_ram (
      .clk           (clk),
      .mem_ram_enable(mem_ram_req.valid),
      .mem_ram_write (mem_ram_req.write),
      .mem_ram_addr  (mem_ram_req.addr),
      .mem_ram_mask  ('1),
      .mem_ram_wdata (mem_ram_req.data),
      .ram_mem_rdata (mem_all_rdata)
  );

endmodule
