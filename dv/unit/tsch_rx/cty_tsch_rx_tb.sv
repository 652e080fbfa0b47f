// TSCH RX unit harness

module cty_tsch_rx_tb
  import cty_tsch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Address filter and latency
    input logic [    PAN_ID_W-1:0] cfg_pan_id,
    input logic [SHORT_ADDR_W-1:0] cfg_short_addr,
    input logic [  EXT_ADDR_W-1:0] cfg_ext_addr,
    input logic                    cfg_promiscuous,
    input logic [RX_LATENCY_W-1:0] cfg_rx_latency,

    // Host release, TSU strobe and slot context
    input  logic [NUM_RX_BUF-1:0] release_mask,
    input  logic [           1:0] nt_advance,
    output nt_t                   network_time,
    input  logic                  sync_frame,
    input  asn_t                  asn,
    input  logic                  slot_running,
    input  logic                  context_scan,
    input  logic                  context_slotframe,
    input  logic [ CHANNEL_W-1:0] context_channel,

    // Radio RX
    input logic              sfd,
    input logic              rx_valid,
    input logic              rx_phr,
    input logic [BYTE_W-1:0] rx_data,

    // Sequencer events
    output logic                         ev_sfd,
    output nt_t                          ev_sfd_time,
    output logic        [ PHR_LEN_W-1:0] ev_phr_len,
    output logic                         ev_end,
    output logic                         ev_good,
    output logic                         ev_ack_frame,
    output logic        [     DSN_W-1:0] ev_ack_dsn,
    output logic                         ev_ack_nack,
    output logic signed [ CORR_US_W-1:0] ev_ack_corr,
    output logic                         ev_ack_needed,
    output logic        [     DSN_W-1:0] ev_req_dsn,
    output logic                         ev_req_dst_ext,
    output logic        [EXT_ADDR_W-1:0] ev_req_dst,
    output logic                         ev_req_nack,
    output logic                         ev_req_corr_zero,

    // Duplicate table, written by the test like the host
    input  logic                               nbr_write,
    input  logic [             2:0]            nbr_index,
    input  logic [SHORT_ADDR_W-1:0]            nbr_key,
    input  logic                               nbr_valid,
    output logic                               query_valid,
    output logic                               record_valid,
    output logic [             2:0]            record_index,
    output logic [       DSN_W-1:0]            record_dsn,
    output logic [     NUM_NBR-1:0]            nbr_record_valid,
    output logic [     NUM_NBR-1:0][DSN_W-1:0] nbr_dsn,

    // Packet RAM
    output logic      mem_valid,
    output ram_addr_t mem_addr,
    output ram_data_t mem_data,
    input  ram_addr_t ram_read_addr,
    output ram_data_t ram_read_data,

    // Buffers and events
    output logic [NUM_RX_BUF-1:0] full,
    output logic                  ev_ready,
    output logic                  ev_overflow,
    output logic                  ev_drop
);

  addr_cfg_t                          addr_cfg;
  slot_state_t                        slot_state;
  rx_context_t                        slot_context;
  rx_event_t                          rx_event;
  dup_query_t                         query;
  dup_answer_t                        answer;
  dup_record_t                        record;
  ram_req_t                           mem_req;
  rx_regs_events_t                    events;
  nt_t                                nt_q;

  logic            [SHORT_ADDR_W-1:0] key_q         [  NUM_NBR];
  logic                               valid_q       [  NUM_NBR];
  logic                               record_valid_q[  NUM_NBR];
  logic            [       DSN_W-1:0] dsn_q         [  NUM_NBR];
  ram_data_t                          ram_q         [RAM_WORDS];

  // Pack the inputs
  always_comb begin
    addr_cfg.pan_id = cfg_pan_id;
    addr_cfg.short_addr = cfg_short_addr;
    addr_cfg.ext_addr = cfg_ext_addr;
    addr_cfg.promiscuous = cfg_promiscuous;
    slot_state.running = slot_running;
    slot_state.pending = 1'b0;
    slot_state.asn = asn;
    slot_state.slot_start = '0;
    slot_context.scan = context_scan;
    slot_context.slotframe = context_slotframe;
    slot_context.channel = context_channel;
  end

  // Advance network time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) nt_q <= '0;
    else nt_q <= nt_q + NT_W'(nt_advance);
  end

  assign network_time = nt_q;

  cty_tsch_rx u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_addr_cfg        (addr_cfg),
      .regs_rx_latency      (cfg_rx_latency),
      .regs_rx_release      (release_mask),
      .tsu_tsch_network_time(nt_q),
      .tsu_tsch_sync_frame  (sync_frame),
      .slot_all_state       (slot_state),
      .seq_rx_context       (slot_context),
      .seq_rx_hold          (1'b0),
      .radio_tsch_sfd       (sfd),
      .radio_tsch_rx_valid  (rx_valid),
      .radio_tsch_rx_phr    (rx_phr),
      .radio_tsch_rx_data   (rx_data),
      .rx_seq_event         (rx_event),
      .rx_txq_dup_query     (query),
      .txq_rx_dup_answer    (answer),
      .rx_txq_dup_record    (record),
      .rx_mem_req           (mem_req),
      .mem_rx_grant         (mem_req.valid),
      .rx_regs_full         (full),
      .rx_regs_events       (events)
  );

  // Answer the duplicate query from the neighbor table
  always_comb begin
    answer = '0;
    for (int n = NUM_NBR - 1; n >= 0; n--) begin
      if (valid_q[n] && (key_q[n] == query.key)) begin
        answer.known = 1'b1;
        answer.index = 3'(n);
        answer.duplicate = record_valid_q[n] && (dsn_q[n] == query.dsn);
      end
    end
  end

  // Write the neighbor table; a host write wins over a record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_NBR; n++) begin
        key_q[n] <= '0;
        valid_q[n] <= 1'b0;
        record_valid_q[n] <= 1'b0;
        dsn_q[n] <= '0;
      end
    end else begin
      if (record.valid) begin
        record_valid_q[record.index] <= 1'b1;
        dsn_q[record.index] <= record.dsn;
      end
      if (nbr_write) begin
        key_q[nbr_index] <= nbr_key;
        valid_q[nbr_index] <= nbr_valid;
        record_valid_q[nbr_index] <= 1'b0;
      end
    end
  end

  // Model the packet RAM, granting RX in every cycle
  always_ff @(posedge clk) begin
    if (mem_req.valid && mem_req.write) ram_q[mem_req.addr] <= mem_req.data;
  end

  assign ram_read_data = ram_q[ram_read_addr];

  // Flatten the outputs
  always_comb begin
    ev_sfd = rx_event.sfd;
    ev_sfd_time = rx_event.sfd_time;
    ev_phr_len = rx_event.phr_len;
    ev_end = rx_event.end_frame;
    ev_good = rx_event.good;
    ev_ack_frame = rx_event.ack_frame;
    ev_ack_dsn = rx_event.ack_dsn;
    ev_ack_nack = rx_event.ack_nack;
    ev_ack_corr = rx_event.ack_corr;
    ev_ack_needed = rx_event.ack_needed;
    ev_req_dsn = rx_event.ack.dsn;
    ev_req_dst_ext = rx_event.ack.dst_ext;
    ev_req_dst = rx_event.ack.dst;
    ev_req_nack = rx_event.ack.nack;
    ev_req_corr_zero = rx_event.ack.corr_ticks == '0;
    query_valid = query.valid;
    record_valid = record.valid;
    record_index = record.index;
    record_dsn = record.dsn;
    mem_valid = mem_req.valid;
    mem_addr = mem_req.addr;
    mem_data = mem_req.data;
    ev_ready = events.rx_ready;
    ev_overflow = events.rx_overflow;
    ev_drop = events.rx_drop;
    for (int n = 0; n < NUM_NBR; n++) begin
      nbr_record_valid[n] = record_valid_q[n];
      nbr_dsn[n] = dsn_q[n];
    end
  end

endmodule
