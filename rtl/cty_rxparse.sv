// RX frame parser

module cty_rxparse
  import cty_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      regs_rxparse_enable,
    input template_t regs_rxparse_template,

    input logic              radio_rxparse_valid,
    input logic              radio_rxparse_phr,
    input logic [BYTE_W-1:0] radio_rxparse_data,

    input  rx_start_t stamp_rxparse_start,
    output verdict_t  rxparse_stamp_verdict
);

  localparam int unsigned CRC_W = FCS_BYTES * BYTE_W;
  localparam int unsigned PAYLOAD_W = PAY_BYTES * BYTE_W;
  localparam int unsigned MIN_PHR_LEN = FCS_BYTES;

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_WAIT_PHR,
    RX_BODY
  } rx_state_e;

  rx_state_e                 state_q;
  rx_state_e                 state_d;
  logic      [    TAG_W-1:0] tag_q;
  logic      [PHR_LEN_W-1:0] length_q;
  logic      [PHR_LEN_W-1:0] count_q;
  logic      [PHR_LEN_W-1:0] count_d;
  logic      [    CRC_W-1:0] crc_q;
  logic      [    CRC_W-1:0] crc_next;
  logic                      match_q;
  logic      [PAYLOAD_W-1:0] payload_q;
  logic      [   BYTE_W-1:0] source_lo_q;
  logic      [   BYTE_W-1:0] source_hi_q;

  logic                      verdict_q;
  logic                      verdict_ok_q;
  logic                      verdict_sync_q;

  logic                      start;
  logic                      truncate;
  logic                      phr_byte;
  logic                      body_byte;
  logic                      last_byte;
  logic                      phr_short;
  logic                      template_ok;
  logic                      length_ok;
  logic                      header_byte;
  logic                      header_mismatch;
  logic                      payload_byte;
  logic      [PHR_LEN_W-1:0] source_index;

  // Classify the cycle
  always_comb begin
    start = regs_rxparse_enable && stamp_rxparse_start.valid;
    truncate = start && (state_q != RX_IDLE);
    phr_byte = regs_rxparse_enable && radio_rxparse_valid && radio_rxparse_phr &&
        (start || (state_q == RX_WAIT_PHR));
    body_byte = regs_rxparse_enable && radio_rxparse_valid && !start && (state_q == RX_BODY);
    last_byte = body_byte && (count_q + 1'b1 == length_q);
    phr_short = phr_byte && (radio_rxparse_data[PHR_LEN_W-1:0] < PHR_LEN_W'(MIN_PHR_LEN));
  end

  // Compare the header under the mask
  always_comb begin
    header_byte = body_byte && (count_q < PHR_LEN_W'(regs_rxparse_template.len));
    header_mismatch = header_byte && regs_rxparse_template.mask[count_q[TMPL_IDX_W-1:0]] &&
        (radio_rxparse_data != regs_rxparse_template.bytes[count_q[TMPL_IDX_W-1:0]]);
    payload_byte = body_byte && (count_q < length_q - PHR_LEN_W'(FCS_BYTES));
    source_index = PHR_LEN_W'(regs_rxparse_template.src_offset);
  end

  // Check the template and the sync length
  always_comb begin
    template_ok = (regs_rxparse_template.len >= TMPL_LEN_W'(TMPL_MIN_LEN)) &&
        (regs_rxparse_template.len <= TMPL_LEN_W'(TMPL_BYTES));
    length_ok = length_q == PHR_LEN_W'(regs_rxparse_template.len) + PHR_LEN_W'(SYNC_EXTRA_BYTES);
  end

  cty_crc16 u_crc16 (
      .crc_in (crc_q),
      .data   (radio_rxparse_data),
      .crc_out(crc_next)
  );

  // Frame state
  always_comb begin
    state_d = state_q;
    if (phr_byte) state_d = phr_short ? RX_IDLE : RX_BODY;
    else if (start) state_d = RX_WAIT_PHR;
    else if (last_byte) state_d = RX_IDLE;
    if (!regs_rxparse_enable) state_d = RX_IDLE;
  end

  always_comb begin
    count_d = count_q;
    if (phr_byte) count_d = '0;
    else if (body_byte) count_d = count_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RX_IDLE;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
    end
  end

  // Capture the tag and the PHR length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_q <= '0;
    else if (start) tag_q <= stamp_rxparse_start.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) length_q <= '0;
    else if (phr_byte) length_q <= radio_rxparse_data[PHR_LEN_W-1:0];
  end

  // Run the FCS and the header match
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) crc_q <= '0;
    else if (phr_byte) crc_q <= '0;
    else if (body_byte) crc_q <= crc_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) match_q <= 1'b0;
    else if (phr_byte) match_q <= 1'b1;
    else if (header_mismatch) match_q <= 1'b0;
  end

  // Shift the payload in, LSB first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) payload_q <= '0;
    else if (payload_byte) payload_q <= {radio_rxparse_data, payload_q[PAYLOAD_W-1:BYTE_W]};
  end

  // Capture the source address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_lo_q <= '0;
      source_hi_q <= '0;
    end else begin
      if (body_byte && (count_q == source_index)) source_lo_q <= radio_rxparse_data;
      if (body_byte && (count_q == source_index + 1'b1)) source_hi_q <= radio_rxparse_data;
    end
  end

  // Register the verdict of a complete frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q      <= 1'b0;
      verdict_ok_q   <= 1'b0;
      verdict_sync_q <= 1'b0;
    end else begin
      verdict_q      <= last_byte || phr_short;
      verdict_ok_q   <= last_byte && (crc_next == '0);
      verdict_sync_q <= last_byte && (crc_next == '0) && length_ok && template_ok && match_q;
    end
  end

  // Present the verdict
  // A truncation is reported in the cycle of the new start, which never
  // meets a registered verdict because that frame was already complete.
  always_comb begin
    rxparse_stamp_verdict.valid = regs_rxparse_enable && (verdict_q || truncate);
    rxparse_stamp_verdict.tag = tag_q;
    rxparse_stamp_verdict.fcs_ok = verdict_q && verdict_ok_q;
    rxparse_stamp_verdict.is_sync = verdict_q && verdict_sync_q;
    rxparse_stamp_verdict.fields.src = {source_hi_q, source_lo_q};
    rxparse_stamp_verdict.fields.root = payload_q[PAY_ROOT_OFFSET*BYTE_W+:NODE_ID_W];
    rxparse_stamp_verdict.fields.seq = payload_q[PAY_SEQ_OFFSET*BYTE_W+:SEQ_W];
    rxparse_stamp_verdict.fields.hop = payload_q[PAY_HOP_OFFSET*BYTE_W+:HOP_W];
    rxparse_stamp_verdict.fields.time_field = payload_q[PAY_TIME_OFFSET*BYTE_W+:AIR_TIME_W];
    rxparse_stamp_verdict.fields.corr = payload_q[PAY_CORR_OFFSET*BYTE_W+:CORR_W];
  end

endmodule
