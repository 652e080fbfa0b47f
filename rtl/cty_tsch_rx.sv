// TSCH RX parser and frame decision

module cty_tsch_rx
  import cty_tsch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration and buffer release
    input addr_cfg_t                    regs_addr_cfg,
    input logic      [RX_LATENCY_W-1:0] regs_rx_latency,
    input logic      [  NUM_RX_BUF-1:0] regs_rx_release,

    // TSU time port
    input nt_t  tsu_tsch_network_time,
    input logic tsu_tsch_sync_frame,

    // Slot context
    // Only the ASN and the running flag are recorded with a frame.
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_state_t slot_all_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input rx_context_t seq_rx_context,
    input logic        seq_rx_hold,

    // Radio RX
    input logic              radio_tsch_sfd,
    input logic              radio_tsch_rx_valid,
    input logic              radio_tsch_rx_phr,
    input logic [BYTE_W-1:0] radio_tsch_rx_data,

    // Sequencer events
    output rx_event_t rx_seq_event,

    // Duplicate test
    output dup_query_t  rx_txq_dup_query,
    input  dup_answer_t txq_rx_dup_answer,
    output dup_record_t rx_txq_dup_record,

    // Packet RAM
    // RX has the top priority at the arbiter, so the grant is only checked.
    output ram_req_t rx_mem_req,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     mem_rx_grant,
    /* verilator lint_on UNUSEDSIGNAL */

    // Buffer ownership and events
    output logic            [NUM_RX_BUF-1:0] rx_regs_full,
    output rx_regs_events_t                  rx_regs_events
);

  localparam int unsigned CRC_W = FCS_BYTES * BYTE_W;
  localparam int unsigned INDEX_W = PHR_LEN_W;
  localparam int unsigned ADDR_BYTES = EXT_ADDR_W / BYTE_W;
  localparam int unsigned LANE_W = $clog2(ADDR_BYTES);
  localparam int unsigned TC_HIGH_W = CORR_US_W - BYTE_W;
  localparam int unsigned SFD_BLOCK_W = 6;

  // Frame control codes
  localparam logic [2:0] TYPE_BEACON = 3'd0;
  localparam logic [2:0] TYPE_DATA = 3'd1;
  localparam logic [2:0] TYPE_ACK = 3'd2;
  localparam logic [2:0] TYPE_COMMAND = 3'd3;
  localparam logic [1:0] MODE_NONE = 2'd0;
  localparam logic [1:0] MODE_RESERVED = 2'd1;
  localparam logic [1:0] MODE_SHORT = 2'd2;
  localparam logic [1:0] MODE_EXT = 2'd3;
  localparam logic [1:0] VERSION_2015 = 2'd2;
  localparam logic [1:0] VERSION_RESERVED = 2'd3;

  // Header IE element IDs
  localparam logic [7:0] IE_TIME_CORRECTION = 8'h1E;
  localparam logic [7:0] IE_TERMINATION_1 = 8'h7E;
  localparam logic [7:0] IE_TERMINATION_2 = 8'h7F;
  localparam logic [INDEX_W-1:0] TIME_CORRECTION_LEN = 7'd2;

  // Short address values that name no node
  localparam logic [SHORT_ADDR_W-1:0] SHORT_NONE = 16'hFFFE;

  typedef struct packed {
    logic [1:0] src_mode;
    logic [1:0] version;
    logic [1:0] dst_mode;
    logic       ie_present;
    logic       dsn_suppress;
    logic       reserved;
    logic       pan_compress;
    logic       ack_request;
    logic       pending;
    logic       security;
    logic [2:0] frame_type;
  } frame_control_t;

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_WAIT_PHR,
    RX_BODY
  } rx_state_e;

  // Header fields in air order
  typedef enum logic [3:0] {
    FIELD_FC       = 4'd0,
    FIELD_DSN      = 4'd1,
    FIELD_DST_PAN  = 4'd2,
    FIELD_DST_ADDR = 4'd3,
    FIELD_SRC_PAN  = 4'd4,
    FIELD_SRC_ADDR = 4'd5,
    FIELD_IE_DESC  = 4'd6,
    FIELD_IE_BODY  = 4'd7,
    FIELD_PAYLOAD  = 4'd8
  } field_e;

  localparam int unsigned NUM_FIELDS = 9;

  // Subtract the RX latency from network time
  // The low bits take a ripple subtractor. The borrow out of them runs
  // through the upper bits in blocks, each of which passes it on when all its
  // bits are zero, which keeps the chain short without a full lookahead.
  function automatic nt_t sfd_from(nt_t now, logic [RX_LATENCY_W-1:0] latency);
    nt_t  result;
    logic borrow;
    logic block_borrow;
    borrow = 1'b0;
    for (int i = 0; i < RX_LATENCY_W; i++) begin
      result[i] = now[i] ^ latency[i] ^ borrow;
      borrow = (!now[i] && (latency[i] || borrow)) || (latency[i] && borrow);
    end
    block_borrow = borrow;
    for (int block = RX_LATENCY_W; block < NT_W; block += SFD_BLOCK_W) begin
      borrow = block_borrow;
      for (int i = block; i < block + SFD_BLOCK_W; i++) begin
        result[i] = now[i] ^ borrow;
        borrow = borrow && !now[i];
      end
      block_borrow = block_borrow && (now[block+:SFD_BLOCK_W] == '0);
    end
    return result;
  endfunction

  // The presence functions look at a few frame control bits only
  /* verilator lint_off UNUSEDSIGNAL */

  // Destination PAN ID presence, with the 2015 compression table for version 2
  function automatic logic dst_pan_present(frame_control_t fc);
    logic dst;
    logic src;
    logic both_ext;
    logic result;
    dst = fc.dst_mode[1];
    src = fc.src_mode[1];
    both_ext = (fc.dst_mode == MODE_EXT) && (fc.src_mode == MODE_EXT);
    if (fc.version != VERSION_2015) result = dst;
    else if (!dst && !src) result = fc.pan_compress;
    else if (!src) result = !fc.pan_compress;
    else if (!dst) result = 1'b0;
    else if (both_ext) result = !fc.pan_compress;
    else result = 1'b1;
    return result;
  endfunction

  // Source PAN ID presence
  function automatic logic src_pan_present(frame_control_t fc);
    logic both_ext;
    both_ext = (fc.dst_mode == MODE_EXT) && (fc.src_mode == MODE_EXT);
    if (fc.version == VERSION_2015 && both_ext) return 1'b0;
    return fc.src_mode[1] && !fc.pan_compress;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  rx_state_e                       state_q;
  rx_state_e                       state_d;
  logic           [   INDEX_W-1:0] length_q;
  logic           [   INDEX_W-1:0] index_q;
  logic           [     CRC_W-1:0] crc_q;
  logic           [     CRC_W-1:0] crc_next;
  nt_t                             sfd_time_q;

  // Header walk
  field_e                          field_q;
  field_e                          field_d;
  field_e                          field_next;
  logic           [   INDEX_W-1:0] field_index_q;
  logic           [   INDEX_W-1:0] field_last_index;
  logic           [   INDEX_W-1:0] body_len_q;
  logic           [NUM_FIELDS-1:0] present;
  frame_control_t                  fc_q;
  frame_control_t                  fc_now;
  logic           [     DSN_W-1:0] dsn_q;
  logic           [EXT_ADDR_W-1:0] src_q;
  logic           [    BYTE_W-1:0] ie_low_q;
  logic                            ie_tc_q;
  logic           [    BYTE_W-1:0] tc_low_q;
  logic           [ TC_HIGH_W-1:0] tc_high_q;
  logic                            tc_nack_q;
  logic                            tc_seen_q;
  logic                            addr_done_q;

  // Address filter
  logic                            pan_match_q;
  logic                            pan_broadcast_q;
  logic                            addr_match_q;
  logic                            addr_broadcast_q;
  logic           [    BYTE_W-1:0] reference;

  // Byte classes of the cycle
  logic                            phr_byte;
  logic                            phr_short;
  logic                            psdu_byte;
  logic                            mac_byte;
  logic                            src_byte;
  logic                            src_held_byte;
  logic                            last_byte;
  logic                            complete;
  logic                            truncate;
  logic                            frame_end;
  logic                            field_last;
  logic                            ie_end;
  logic           [   INDEX_W-1:0] ie_length;
  logic           [           7:0] ie_id;

  // Frame end pipeline
  logic                            sfd_1_q;
  logic                            sfd_2_q;
  logic                            end_1_q;
  logic                            good_1_q;
  logic                            end_2_q;
  logic                            good_2_q;
  logic                            ack_frame_2_q;
  logic                            ack_needed_2_q;
  logic                            nack_2_q;
  logic                            dst_ext_2_q;
  logic                            tc_2_q;
  logic           [ PHR_LEN_W-1:0] phr_len_2_q;
  logic                            deliver_2_q;
  logic                            overflow_2_q;
  logic                            drop_2_q;
  logic                            record_2_q;
  logic                            overflow_3_q;
  logic                            drop_3_q;

  // Frame decision
  logic                            header_ok;
  logic                            pan_ok;
  logic                            unicast;
  logic                            addr_ok;
  logic                            filter_ok;
  logic                            dsn_present;
  logic                            dsn_kept;
  logic                            data_or_command;
  logic                            keep;
  logic                            ack_request;
  logic                            ack_frame;
  logic                            duplicate;
  logic                            buf_rx_writable;
  logic                            buf_regs_ready;

  // Classify the byte of the cycle
  // A byte in the cycle of an SFD belongs to the frame before that SFD.
  always_comb begin
    phr_byte  = radio_tsch_rx_valid && radio_tsch_rx_phr && (state_q == RX_WAIT_PHR);
    phr_short = phr_byte && (radio_tsch_rx_data[PHR_LEN_W-1:0] < PHR_LEN_W'(FCS_BYTES));
    psdu_byte = radio_tsch_rx_valid && (state_q == RX_BODY);
    last_byte = psdu_byte && (index_q == length_q - 1'b1);
    mac_byte  = psdu_byte && ({1'b0, index_q} + (INDEX_W + 1)'(FCS_BYTES) < {1'b0, length_q});
    complete  = last_byte || phr_short;
    truncate  = radio_tsch_sfd && (state_q != RX_IDLE) && !complete;
    frame_end = complete || truncate;
  end

  // Frame state
  always_comb begin
    state_d = state_q;
    if (phr_byte) state_d = phr_short ? RX_IDLE : RX_BODY;
    if (last_byte) state_d = RX_IDLE;
    if (radio_tsch_sfd) state_d = RX_WAIT_PHR;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= RX_IDLE;
    else state_q <= state_d;
  end

  // Count the PSDU
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_q <= '0;
      index_q  <= '0;
    end else if (phr_byte) begin
      length_q <= radio_tsch_rx_data[PHR_LEN_W-1:0];
      index_q  <= '0;
    end else if (psdu_byte) begin
      index_q <= index_q + 1'b1;
    end
  end

  // Run the FCS over the PSDU
  cty_crc16 u_crc16 (
      .crc_in (crc_q),
      .data   (radio_tsch_rx_data),
      .crc_out(crc_next)
  );

  cty_gated_reg #(
      .WIDTH(CRC_W)
  ) u_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (phr_byte || psdu_byte),
      .d    (phr_byte ? '0 : crc_next),
      .q    (crc_q)
  );

  // Stamp the SFD in network time
  cty_gated_reg #(
      .WIDTH(NT_W)
  ) u_sfd_time (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (radio_tsch_sfd),
      .d    (sfd_from(tsu_tsch_network_time, regs_rx_latency)),
      .q    (sfd_time_q)
  );

  // Take the frame control as it arrives
  always_comb begin
    fc_now = fc_q;
    if (field_q == FIELD_FC && field_index_q[0]) fc_now = {radio_tsch_rx_data, fc_q[BYTE_W-1:0]};
    dsn_present = !((fc_now.version == VERSION_2015) && fc_now.dsn_suppress);
  end

  // Mark the fields that the frame control asks for
  // Header IEs are walked only in an unsecured ACK frame, the one place
  // where their content is used.
  always_comb begin
    logic ie_list;
    ie_list = (fc_now.version == VERSION_2015) && fc_now.ie_present && !fc_now.security &&
        (fc_now.frame_type == TYPE_ACK);
    present = '0;
    present[FIELD_DSN] = dsn_present;
    present[FIELD_DST_PAN] = dst_pan_present(fc_now);
    present[FIELD_DST_ADDR] = fc_now.dst_mode[1];
    present[FIELD_SRC_PAN] = src_pan_present(fc_now);
    present[FIELD_SRC_ADDR] = fc_now.src_mode[1];
    present[FIELD_IE_DESC] = ie_list;
    present[FIELD_PAYLOAD] = 1'b1;
  end

  // Find the next field present
  always_comb begin
    field_next = FIELD_PAYLOAD;
    for (int f = NUM_FIELDS - 1; f >= 0; f--) begin
      if (f > int'(field_q) && present[f]) field_next = field_e'(f);
    end
  end

  // Find the last byte of the field
  always_comb begin
    case (field_q)
      FIELD_FC, FIELD_DST_PAN, FIELD_SRC_PAN, FIELD_IE_DESC: field_last_index = 7'd1;
      FIELD_DSN: field_last_index = 7'd0;
      FIELD_DST_ADDR: field_last_index = (fc_q.dst_mode == MODE_EXT) ? 7'd7 : 7'd1;
      FIELD_SRC_ADDR: field_last_index = (fc_q.src_mode == MODE_EXT) ? 7'd7 : 7'd1;
      FIELD_IE_BODY: field_last_index = body_len_q - 1'b1;
      default: field_last_index = '1;
    endcase
    field_last = (field_q != FIELD_PAYLOAD) && (field_index_q == field_last_index);
  end

  // Decode the header IE descriptor
  always_comb begin
    ie_length = ie_low_q[INDEX_W-1:0];
    ie_id = {radio_tsch_rx_data[6:0], ie_low_q[7]};
    ie_end = radio_tsch_rx_data[7] || (ie_id == IE_TERMINATION_1) || (ie_id == IE_TERMINATION_2);
  end

  // Step through the header
  always_comb begin
    field_d = field_q;
    if (mac_byte && field_last) begin
      field_d = field_next;
      if (field_q == FIELD_IE_DESC) begin
        if (ie_end) field_d = FIELD_PAYLOAD;
        else if (ie_length != '0) field_d = FIELD_IE_BODY;
        else field_d = FIELD_IE_DESC;
      end
      if (field_q == FIELD_IE_BODY) field_d = FIELD_IE_DESC;
    end
    if (phr_byte) field_d = FIELD_FC;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_q       <= FIELD_FC;
      field_index_q <= '0;
    end else begin
      field_q <= field_d;
      if (phr_byte || (mac_byte && field_last)) field_index_q <= '0;
      else if (mac_byte && (field_q != FIELD_PAYLOAD)) field_index_q <= field_index_q + 1'b1;
    end
  end

  // Note the end of the addressing fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) addr_done_q <= 1'b0;
    else if (phr_byte) addr_done_q <= 1'b0;
    else if (mac_byte && field_last && (field_d > FIELD_SRC_ADDR)) addr_done_q <= 1'b1;
  end

  // Keep the frame control
  for (genvar lane = 0; lane < 2; lane++) begin : g_fc
    cty_gated_reg #(
        .WIDTH(BYTE_W)
    ) u_fc (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (mac_byte && (field_q == FIELD_FC) && (field_index_q[0] == 1'(lane))),
        .d    (radio_tsch_rx_data),
        .q    (fc_q[BYTE_W*lane+:BYTE_W])
    );
  end

  // Keep the sequence number
  cty_gated_reg #(
      .WIDTH(DSN_W)
  ) u_dsn (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (mac_byte && (field_q == FIELD_DSN)),
      .d    (radio_tsch_rx_data),
      .q    (dsn_q)
  );

  // Keep the source address, first byte lowest
  // The bytes above the duplicate key are held for the sequencer's ACK.
  always_comb begin
    src_byte = mac_byte && (field_q == FIELD_SRC_ADDR);
    src_held_byte = src_byte && !seq_rx_hold;
  end

  for (genvar lane = 0; lane < ADDR_BYTES; lane++) begin : g_src
    localparam logic HELD = lane >= SHORT_ADDR_W / BYTE_W;
    cty_gated_reg #(
        .WIDTH(BYTE_W)
    ) u_src (
        .clk(clk),
        .rst_n(rst_n),
        .en((HELD ? src_held_byte : src_byte) && (field_index_q[LANE_W-1:0] == LANE_W'(lane))),
        .d(radio_tsch_rx_data),
        .q(src_q[BYTE_W*lane+:BYTE_W])
    );
  end

  // Pick the own byte to compare with
  always_comb begin
    logic [ADDR_BYTES-1:0] lane;
    logic                  pan;
    logic                  short_addr;
    logic                  ext_addr;
    for (int i = 0; i < ADDR_BYTES; i++) lane[i] = field_index_q[LANE_W-1:0] == LANE_W'(i);
    pan = field_q == FIELD_DST_PAN;
    short_addr = (field_q == FIELD_DST_ADDR) && (fc_q.dst_mode != MODE_EXT);
    ext_addr = (field_q == FIELD_DST_ADDR) && (fc_q.dst_mode == MODE_EXT);
    reference = '0;
    for (int i = 0; i < PAN_ID_W / BYTE_W; i++) begin
      if (pan && lane[i]) reference = reference | regs_addr_cfg.pan_id[BYTE_W*i+:BYTE_W];
      if (short_addr && lane[i]) reference = reference | regs_addr_cfg.short_addr[BYTE_W*i+:BYTE_W];
    end
    for (int i = 0; i < ADDR_BYTES; i++) begin
      if (ext_addr && lane[i]) reference = reference | regs_addr_cfg.ext_addr[BYTE_W*i+:BYTE_W];
    end
  end

  // Compare the destination byte by byte
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pan_match_q      <= 1'b0;
      pan_broadcast_q  <= 1'b0;
      addr_match_q     <= 1'b0;
      addr_broadcast_q <= 1'b0;
    end else if (phr_byte) begin
      pan_match_q      <= 1'b1;
      pan_broadcast_q  <= 1'b1;
      addr_match_q     <= 1'b1;
      addr_broadcast_q <= 1'b1;
    end else if (mac_byte && (field_q == FIELD_DST_PAN)) begin
      if (radio_tsch_rx_data != reference) pan_match_q <= 1'b0;
      if (radio_tsch_rx_data != '1) pan_broadcast_q <= 1'b0;
    end else if (mac_byte && (field_q == FIELD_DST_ADDR)) begin
      if (radio_tsch_rx_data != reference) addr_match_q <= 1'b0;
      if (radio_tsch_rx_data != '1) addr_broadcast_q <= 1'b0;
    end
  end

  // Take the length of the next variable field
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_len_q <= '0;
      ie_tc_q    <= 1'b0;
    end else if (mac_byte && field_last && (field_q == FIELD_IE_DESC)) begin
      body_len_q <= ie_length;
      ie_tc_q    <= (ie_id == IE_TIME_CORRECTION) && (ie_length == TIME_CORRECTION_LEN);
    end
  end

  cty_gated_reg #(
      .WIDTH(BYTE_W)
  ) u_ie_low (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (mac_byte && (field_q == FIELD_IE_DESC) && !field_index_q[0]),
      .d    (radio_tsch_rx_data),
      .q    (ie_low_q)
  );

  // Take the first Time Correction IE
  cty_gated_reg #(
      .WIDTH(BYTE_W)
  ) u_tc_low (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (mac_byte && (field_q == FIELD_IE_BODY) && ie_tc_q && !tc_seen_q && !field_index_q[0]),
      .d    (radio_tsch_rx_data),
      .q    (tc_low_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_high_q <= '0;
      tc_nack_q <= 1'b0;
      tc_seen_q <= 1'b0;
    end else if (phr_byte) begin
      tc_seen_q <= 1'b0;
    end else if (mac_byte && (field_q == FIELD_IE_BODY) && ie_tc_q && !tc_seen_q && field_index_q[0]) begin
      tc_high_q <= radio_tsch_rx_data[TC_HIGH_W-1:0];
      tc_nack_q <= radio_tsch_rx_data[BYTE_W-1];
      tc_seen_q <= 1'b1;
    end
  end

  // Apply the address filter
  always_comb begin
    header_ok = addr_done_q && (fc_q.dst_mode != MODE_RESERVED) &&
        (fc_q.src_mode != MODE_RESERVED) && (fc_q.version != VERSION_RESERVED);
    pan_ok = !dst_pan_present(fc_q) || pan_match_q || pan_broadcast_q;
    unicast = addr_match_q && ((fc_q.dst_mode == MODE_EXT) ||
        ((fc_q.dst_mode == MODE_SHORT) && (regs_addr_cfg.short_addr < SHORT_NONE)));
    addr_ok = (fc_q.dst_mode == MODE_NONE) || unicast ||
        ((fc_q.dst_mode == MODE_SHORT) && addr_broadcast_q);
    filter_ok = header_ok && pan_ok && addr_ok;
    data_or_command = (fc_q.frame_type == TYPE_DATA) || (fc_q.frame_type == TYPE_COMMAND);
    dsn_kept = !((fc_q.version == VERSION_2015) && fc_q.dsn_suppress);
  end

  // Decide the frame
  always_comb begin
    keep = good_1_q && (regs_addr_cfg.promiscuous ||
        (filter_ok && (data_or_command || (fc_q.frame_type == TYPE_BEACON))));
    ack_request = good_1_q && filter_ok && data_or_command && fc_q.ack_request && unicast &&
        dsn_kept && fc_q.src_mode[1] && !seq_rx_context.scan;
    ack_frame = good_1_q && header_ok && (fc_q.frame_type == TYPE_ACK) &&
        (fc_q.version == VERSION_2015) && dsn_kept;
    duplicate = ack_request && txq_rx_dup_answer.known && txq_rx_dup_answer.duplicate;
  end

  // Ask the queue about the sender
  // The query is made again two cycles after the last byte, so that the
  // record is written against the same neighbor state that answers it.
  always_comb begin
    rx_txq_dup_query.valid = (end_1_q && ack_request) || record_2_q;
    rx_txq_dup_query.key   = src_q[SHORT_ADDR_W-1:0];
    rx_txq_dup_query.dsn   = dsn_q;
  end

  // Delay the SFD strobe
  // The strobe trails the SFD by as many cycles as end_frame trails the last
  // byte, so the events of consecutive frames never come out of order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfd_1_q <= 1'b0;
      sfd_2_q <= 1'b0;
    end else begin
      sfd_1_q <= radio_tsch_sfd;
      sfd_2_q <= sfd_1_q;
    end
  end

  // Register the frame end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_1_q  <= 1'b0;
      good_1_q <= 1'b0;
    end else begin
      end_1_q  <= frame_end;
      good_1_q <= last_byte && (crc_next == '0);
    end
  end

  // Register the decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_2_q        <= 1'b0;
      good_2_q       <= 1'b0;
      ack_frame_2_q  <= 1'b0;
      ack_needed_2_q <= 1'b0;
      nack_2_q       <= 1'b0;
      tc_2_q         <= 1'b0;
      deliver_2_q    <= 1'b0;
      overflow_2_q   <= 1'b0;
      drop_2_q       <= 1'b0;
      record_2_q     <= 1'b0;
    end else begin
      end_2_q <= end_1_q;
      good_2_q <= end_1_q && good_1_q;
      ack_frame_2_q <= end_1_q && ack_frame;
      ack_needed_2_q <= end_1_q && ack_request;
      nack_2_q <= end_1_q && ack_request && !duplicate && !buf_rx_writable;
      tc_2_q <= tc_seen_q;
      deliver_2_q <= end_1_q && keep && !duplicate && buf_rx_writable;
      overflow_2_q <= end_1_q && keep && !duplicate && !buf_rx_writable;
      drop_2_q <= end_1_q && (!good_1_q || (!keep && !(header_ok && (fc_q.frame_type == TYPE_ACK))));
      record_2_q <= end_1_q && ack_request && !duplicate && buf_rx_writable;
    end
  end

  // Register the ACK length and address mode, held for the sequencer's ACK
  cty_gated_reg #(
      .WIDTH(1 + PHR_LEN_W)
  ) u_ack_held (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (!seq_rx_hold),
      .d    ({fc_q.src_mode == MODE_EXT, length_q}),
      .q    ({dst_ext_2_q, phr_len_2_q})
  );

  // Present the sequencer events
  always_comb begin
    rx_seq_event.sfd = sfd_2_q;
    rx_seq_event.sfd_time = sfd_time_q;
    rx_seq_event.phr_len = phr_len_2_q;
    rx_seq_event.end_frame = end_2_q;
    rx_seq_event.good = good_2_q;
    rx_seq_event.ack_frame = ack_frame_2_q;
    rx_seq_event.ack_dsn = dsn_q;
    rx_seq_event.ack_nack = tc_2_q && tc_nack_q;
    rx_seq_event.ack_corr = tc_2_q ? {tc_high_q, tc_low_q} : '0;
    rx_seq_event.ack_needed = ack_needed_2_q;
    rx_seq_event.ack.dsn = dsn_q;
    rx_seq_event.ack.dst_ext = dst_ext_2_q;
    rx_seq_event.ack.dst = dst_ext_2_q ? src_q : EXT_ADDR_W'(src_q[SHORT_ADDR_W-1:0]);
    rx_seq_event.ack.nack = nack_2_q && !tsu_tsch_sync_frame;
    rx_seq_event.ack.corr_ticks = '0;
  end

  // Record the delivery of an acknowledged frame
  // A frame that the TSU reports as its own sync frame is not delivered.
  always_comb begin
    rx_txq_dup_record.valid = record_2_q && !tsu_tsch_sync_frame && txq_rx_dup_answer.known;
    rx_txq_dup_record.index = txq_rx_dup_answer.index;
    rx_txq_dup_record.dsn   = dsn_q;
  end

  // Register the drop and overflow events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_3_q <= 1'b0;
      drop_3_q     <= 1'b0;
    end else begin
      overflow_3_q <= overflow_2_q && !tsu_tsch_sync_frame;
      drop_3_q     <= drop_2_q && !tsu_tsch_sync_frame;
    end
  end

  assign rx_regs_events.rx_ready = buf_regs_ready;
  assign rx_regs_events.rx_overflow = overflow_3_q;
  assign rx_regs_events.rx_drop = drop_3_q;

  // RX buffer writer
  cty_tsch_rx_buf u_buf (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_rx_release (regs_rx_release),
      .slot_buf_asn    (slot_all_state.asn),
      .slot_buf_running(slot_all_state.running),
      .seq_buf_context (seq_rx_context),
      .rx_buf_phr      (phr_byte && !phr_short && !radio_tsch_sfd),
      .rx_buf_length   (radio_tsch_rx_data[PHR_LEN_W-1:0]),
      .rx_buf_sfd_time (sfd_time_q),
      .rx_buf_byte     (mac_byte),
      .rx_buf_index    (index_q),
      .rx_buf_data     (radio_tsch_rx_data),
      .rx_buf_end      (last_byte),
      .rx_buf_truncate (truncate),
      .rx_buf_decide   (end_2_q),
      .rx_buf_deliver  (deliver_2_q && !tsu_tsch_sync_frame),
      .rx_buf_ack      (ack_needed_2_q),
      .rx_buf_nack     (nack_2_q),
      .buf_rx_writable (buf_rx_writable),
      .rx_mem_req      (rx_mem_req),
      .rx_regs_full    (rx_regs_full),
      .buf_regs_ready  (buf_regs_ready)
  );

endmodule
