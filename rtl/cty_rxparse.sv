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
  localparam int unsigned INDEX_W = TMPL_LEN_W;

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_WAIT_PHR,
    RX_BODY
  } rx_state_e;

  rx_state_e                 state_q;
  rx_state_e                 state_d;
  logic      [    TAG_W-1:0] tag_q;
  logic      [PHR_LEN_W-1:0] left_q;
  logic      [PHR_LEN_W-1:0] left_d;
  logic      [  INDEX_W-1:0] index_q;
  logic                      length_ok_q;
  logic      [    CRC_W-1:0] crc_q;
  logic      [    CRC_W-1:0] crc_next;
  logic                      match_q;
  logic      [PAYLOAD_W-1:0] payload_q;
  logic      [NODE_ID_W-1:0] source_q;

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
  logic                      header_byte;
  logic                      header_mismatch;
  logic                      payload_byte;
  logic                      source_byte;

  // Classify the cycle
  always_comb begin
    start = regs_rxparse_enable && stamp_rxparse_start.valid;
    truncate = start && (state_q != RX_IDLE);
    phr_byte = regs_rxparse_enable && radio_rxparse_valid && radio_rxparse_phr &&
        (start || (state_q == RX_WAIT_PHR));
    body_byte = regs_rxparse_enable && radio_rxparse_valid && !start && (state_q == RX_BODY);
    last_byte = body_byte && (left_q == PHR_LEN_W'(1));
    phr_short = phr_byte && (radio_rxparse_data[PHR_LEN_W-1:0] < PHR_LEN_W'(MIN_PHR_LEN));
  end

  // Compare the header under the mask
  always_comb begin
    header_byte = body_byte && (index_q < regs_rxparse_template.len);
    header_mismatch = header_byte && regs_rxparse_template.mask[index_q[TMPL_IDX_W-1:0]] &&
        (radio_rxparse_data != regs_rxparse_template.bytes[index_q[TMPL_IDX_W-1:0]]);
    payload_byte = body_byte && (left_q > PHR_LEN_W'(FCS_BYTES));
    source_byte = body_byte && (index_q <= INDEX_W'(regs_rxparse_template.src_offset) + 1'b1);
  end

  // Check the template
  always_comb begin
    template_ok = (regs_rxparse_template.len >= TMPL_LEN_W'(TMPL_MIN_LEN)) &&
        (regs_rxparse_template.len <= TMPL_LEN_W'(TMPL_BYTES));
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

  // Count the bytes left in the frame
  always_comb begin
    left_d = left_q;
    if (phr_byte) left_d = radio_rxparse_data[PHR_LEN_W-1:0];
    else if (body_byte) left_d = left_q - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RX_IDLE;
      left_q  <= '0;
    end else begin
      state_q <= state_d;
      left_q  <= left_d;
    end
  end

  // Index the header, holding at the top so that the source never shifts again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) index_q <= '0;
    else if (phr_byte) index_q <= '0;
    else if (body_byte && (index_q != '1)) index_q <= index_q + 1'b1;
  end

  // Capture the tag and the PHR length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_q <= '0;
    else if (start) tag_q <= stamp_rxparse_start.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) length_ok_q <= 1'b0;
    else if (phr_byte) begin
      length_ok_q <= radio_rxparse_data[PHR_LEN_W-1:0] ==
          PHR_LEN_W'(regs_rxparse_template.len) + PHR_LEN_W'(SYNC_EXTRA_BYTES);
    end
  end

  // Run the FCS and the header match
  cty_gated_reg #(
      .WIDTH(CRC_W)
  ) u_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (phr_byte || body_byte),
      .d    (phr_byte ? '0 : crc_next),
      .q    (crc_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) match_q <= 1'b0;
    else if (phr_byte) match_q <= 1'b1;
    else if (header_mismatch) match_q <= 1'b0;
  end

  // Shift the payload in, LSB first
  cty_gated_reg #(
      .WIDTH(PAYLOAD_W)
  ) u_payload (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (payload_byte),
      .d    ({radio_rxparse_data, payload_q[PAYLOAD_W-1:BYTE_W]}),
      .q    (payload_q)
  );

  // Shift the header in up to the source address
  cty_gated_reg #(
      .WIDTH(NODE_ID_W)
  ) u_source (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (source_byte),
      .d    ({radio_rxparse_data, source_q[NODE_ID_W-1:BYTE_W]}),
      .q    (source_q)
  );

  // Register the verdict of a complete frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q      <= 1'b0;
      verdict_ok_q   <= 1'b0;
      verdict_sync_q <= 1'b0;
    end else begin
      verdict_q      <= last_byte || phr_short;
      verdict_ok_q   <= last_byte && (crc_next == '0);
      verdict_sync_q <= last_byte && (crc_next == '0) && length_ok_q && template_ok && match_q;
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
    rxparse_stamp_verdict.fields.src = source_q;
    rxparse_stamp_verdict.fields.root = payload_q[PAY_ROOT_OFFSET*BYTE_W+:NODE_ID_W];
    rxparse_stamp_verdict.fields.seq = payload_q[PAY_SEQ_OFFSET*BYTE_W+:SEQ_W];
    rxparse_stamp_verdict.fields.hop = payload_q[PAY_HOP_OFFSET*BYTE_W+:HOP_W];
    rxparse_stamp_verdict.fields.time_field = payload_q[PAY_TIME_OFFSET*BYTE_W+:AIR_TIME_W];
    rxparse_stamp_verdict.fields.corr = payload_q[PAY_CORR_OFFSET*BYTE_W+:CORR_W];
  end

endmodule
