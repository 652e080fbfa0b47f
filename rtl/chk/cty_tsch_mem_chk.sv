// Packet RAM arbiter checks

module cty_tsch_mem_chk
  import cty_tsch_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    // The RX request is never held, so only its valid bit is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input ram_req_t  rx_mem_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input ram_req_t  tx_mem_req,
    input ram_req_t  sched_mem_req,
    input ram_req_t  regs_mem_req,
    input logic      mem_rx_grant,
    input logic      mem_tx_grant,
    input logic      mem_sched_grant,
    input logic      mem_regs_grant,
    input ram_data_t mem_all_rdata,
    input ram_req_t  mem_ram_req
);

  // Qualify the properties with a sampled reset
  bit reset_seen;

  cty_chk_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  logic      regs_wait;
  logic      read_q;
  ram_addr_t read_addr_q;

  // Words written since reset, to check the read data of known words
  ram_data_t shadow_q    [RAM_WORDS];
  logic      known_q     [RAM_WORDS];

  assign regs_wait = regs_mem_req.valid && !mem_regs_grant;

  // Mirror the writes and remember the last read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= '{default: 1'b0};
      read_q  <= 1'b0;
    end else begin
      if (mem_ram_req.valid && mem_ram_req.write) begin
        shadow_q[mem_ram_req.addr] <= mem_ram_req.data;
        known_q[mem_ram_req.addr]  <= 1'b1;
      end
      read_q <= mem_ram_req.valid && !mem_ram_req.write;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_ram_req.valid && !mem_ram_req.write) read_addr_q <= mem_ram_req.addr;
  end

  // The reset properties sample the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // Grant nothing in reset
  a_grant_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |->
      !(mem_rx_grant || mem_tx_grant || mem_sched_grant || mem_regs_grant));

  // Grant one requester, the first by priority
  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      {mem_rx_grant, mem_tx_grant, mem_sched_grant, mem_regs_grant}
  ));

  a_grant_rx :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_rx_grant == rx_mem_req.valid);

  a_grant_tx :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_tx_grant == (tx_mem_req.valid && !rx_mem_req.valid));

  a_grant_sched :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_sched_grant == (sched_mem_req.valid && !rx_mem_req.valid && !tx_mem_req.valid));

  a_grant_regs :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_regs_grant == (regs_mem_req.valid && !rx_mem_req.valid && !tx_mem_req.valid &&
      !sched_mem_req.valid));

  // Access the RAM exactly for a grant
  a_ram_granted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_ram_req.valid == (mem_rx_grant || mem_tx_grant || mem_sched_grant || mem_regs_grant));

  // Hold a waiting request until it is granted
  a_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tx_mem_req.valid && !mem_tx_grant |=> tx_mem_req.valid && $stable(
      tx_mem_req
  ));

  a_sched_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sched_mem_req.valid && !mem_sched_grant |=> sched_mem_req.valid && $stable(
      sched_mem_req
  ));

  a_regs_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_wait |=> regs_mem_req.valid && $stable(
      regs_mem_req
  ));

  // Keep every engine to one access in any four cycles
  a_rx_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_rx_grant |=> !rx_mem_req.valid ##1 !rx_mem_req.valid ##1 !rx_mem_req.valid);

  a_tx_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_tx_grant |=> !tx_mem_req.valid ##1 !tx_mem_req.valid ##1 !tx_mem_req.valid);

  a_sched_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_sched_grant |=> !sched_mem_req.valid ##1 !sched_mem_req.valid ##1 !sched_mem_req.valid);

  // Grant the host within four cycles of its request
  a_regs_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_wait ##1 regs_wait ##1 regs_wait |=> !regs_wait);

  // Return the last word written to a read address
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_q && known_q[read_addr_q] |-> mem_all_rdata == shadow_q[read_addr_q]);

  // Hold the read data between reads, as the macro holds A_DOUT
  a_rdata_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !read_q |-> $stable(
      mem_all_rdata
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cty_tsch_mem cty_tsch_mem_chk u_mem_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rx_mem_req     (rx_mem_req),
    .tx_mem_req     (tx_mem_req),
    .sched_mem_req  (sched_mem_req),
    .regs_mem_req   (regs_mem_req),
    .mem_rx_grant   (mem_rx_grant),
    .mem_tx_grant   (mem_tx_grant),
    .mem_sched_grant(mem_sched_grant),
    .mem_regs_grant (mem_regs_grant),
    .mem_all_rdata  (mem_all_rdata),
    .mem_ram_req    (mem_ram_req)
);
