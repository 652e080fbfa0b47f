// TSCH TX byte source

module cty_tsch_tx
  import cty_tsch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [US_TICKS_W-1:0] regs_us_ticks,

    // Only the ASN of the slot state and the length and ASN offset of a
    // descriptor are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_state_t                slot_all_state,
    input desc_t       [NUM_DESC-1:0] txq_all_desc,
    /* verilator lint_on UNUSEDSIGNAL */


    // Requests from the sequencer
    input  tx_req_t    seq_tx_req,
    input  logic       seq_tx_abort,
    output tx_status_t tx_seq_status,

    // Packet RAM reads
    output ram_req_t  tx_mem_req,
    input  logic      mem_tx_grant,
    input  ram_data_t mem_all_rdata,

    // TSU frames
    input  logic              tsu_tsch_tx_valid,
    input  logic [BYTE_W-1:0] tsu_tsch_tx_data,
    output logic              tsch_tsu_tx_ready,

    // Radio TX
    output logic              tsch_radio_tx_valid,
    output logic [BYTE_W-1:0] tsch_radio_tx_data,
    input  logic              radio_tsch_tx_ready
);

  localparam int unsigned CRC_W = FCS_BYTES * BYTE_W;
  localparam int unsigned WORD_IDX_W = $clog2(TX_BUF_WORDS);
  localparam int unsigned FETCH_W = WORD_IDX_W + 1;
  localparam int unsigned REST_W = RAM_DATA_W - BYTE_W;
  localparam int unsigned ASN_BYTES = ASN_W / BYTE_W;
  localparam int unsigned SPACE_W = 2;

  // Enhanced ACK: type 2, PAN ID compression, IE present, version 2, no
  // source address, and a short or extended destination
  localparam logic [2*BYTE_W-1:0] ACK_FC_SHORT = 16'h2A42;
  localparam logic [2*BYTE_W-1:0] ACK_FC_EXT = 16'h2E42;
  // Header IE descriptor: length 2, element ID 0x1E (time correction), type 0
  localparam logic [2*BYTE_W-1:0] ACK_IE_TIME = 16'h0F02;
  localparam int unsigned ACK_HEAD_BYTES = 3;
  localparam int unsigned SHORT_BYTES = SHORT_ADDR_W / BYTE_W;
  localparam int unsigned EXT_BYTES = EXT_ADDR_W / BYTE_W;
  localparam int unsigned ACK_TAIL_BYTES = 4;

  // The divider takes the low DIV_W bits of the correction. A larger
  // correction saturates for every US_TICKS, because 2^19 / 255 > 2047.
  localparam int unsigned DIV_W = 20;
  localparam int unsigned DIV_COUNT_W = $clog2(DIV_W + 1);
  localparam logic [CORR_US_W-1:0] CORR_MAX = {1'b0, {(CORR_US_W - 1) {1'b1}}};
  localparam logic [PHR_LEN_W-1:0] PHR_PASS_LAST = {{(PHR_LEN_W - 1) {1'b1}}, 1'b0};
  localparam logic [CORR_US_W-1:0] CORR_MIN = {1'b1, {(CORR_US_W - 1) {1'b0}}};

  // Negate x when negate is set, as the ones' complement plus one with a
  // ripple carry, which is short enough for these widths and smaller than a
  // lookahead adder
  function automatic logic [DIV_W-1:0] negate_if(logic [DIV_W-1:0] x, logic negate);
    logic [DIV_W-1:0] result;
    logic             carry;
    carry = negate;
    for (int i = 0; i < DIV_W; i++) begin
      result[i] = x[i] ^ negate ^ carry;
      carry = carry && (x[i] != negate);
    end
    return result;
  endfunction

  typedef enum logic [2:0] {
    TX_IDLE,
    TX_PREPARE,
    TX_READY,
    TX_PHR,
    TX_BODY,
    TX_FCS,
    TX_PASS
  } tx_phase_e;

  tx_phase_e                    phase_q;
  tx_phase_e                    phase_d;
  tx_source_e                   source_q;
  logic       [ DESC_IDX_W-1:0] desc_q;
  logic                         send_q;
  logic       [  PHR_LEN_W-1:0] count_q;
  logic       [  PHR_LEN_W-1:0] count_d;
  logic                         phr_seen_q;
  logic                         done_q;
  logic       [      CRC_W-1:0] crc_q;
  logic       [      CRC_W-1:0] crc_next;
  logic                         ar_q;
  logic       [      DSN_W-1:0] dsn_q;
  asn_t                         asn_q;

  // Word fetch state
  logic       [    FETCH_W-1:0] fetch_q;
  logic                         request_q;
  logic                         arriving_q;
  logic       [    SPACE_W-1:0] space_q;
  logic       [ RAM_DATA_W-1:0] next_q;
  logic                         next_valid_q;
  logic       [     REST_W-1:0] current_q;

  // Correction divider state
  logic       [      DIV_W-1:0] quotient_q;
  logic       [      DIV_W-1:0] quotient_d;
  logic       [ US_TICKS_W-1:0] remainder_q;
  logic       [ US_TICKS_W-1:0] remainder_d;
  logic       [DIV_COUNT_W-1:0] div_count_q;
  logic                         div_sign_q;
  logic                         div_range_q;

  logic                         prepare;
  logic                         abort;
  logic                         sending;
  logic                         take;
  logic                         first_take;
  logic                         prepared;
  logic                         send_now;
  tx_phase_e                    start_phase;
  logic                         body_empty;
  logic                         body_end;
  logic       [  PHR_LEN_W-1:0] count_next;
  logic       [     BYTE_W-1:0] phr;
  logic       [     BYTE_W-1:0] desc_byte;
  logic       [     BYTE_W-1:0] ack_byte;
  logic       [     BYTE_W-1:0] data;
  logic                         pass_last;
  logic                         more_words;
  logic                         request_set;
  logic                         div_step;
  logic       [  CORR_US_W-1:0] corr_us;

  // Frame fields of the descriptor
  logic       [  PHR_LEN_W-1:0] desc_length;
  logic       [  PHR_LEN_W-1:0] desc_asn_offset;

  // ASN field position, one flag per byte after the first
  logic       [  ASN_BYTES-2:0] asn_next_q;
  logic                         asn_start;
  logic       [  ASN_BYTES-1:0] asn_select;

  // Decode the request and the byte handshake
  always_comb begin
    prepare = seq_tx_req.valid && (phase_q == TX_IDLE);
    abort = seq_tx_abort;
    sending = (phase_q == TX_PHR) || (phase_q == TX_BODY) || (phase_q == TX_FCS);
    tsch_radio_tx_valid = sending || ((phase_q == TX_PASS) && tsu_tsch_tx_valid);
    tsch_tsu_tx_ready = (phase_q == TX_PASS) && radio_tsch_tx_ready;
    take = tsch_radio_tx_valid && radio_tsch_tx_ready && !abort;
    first_take = take && (phase_q == TX_BODY) && (source_q == SOURCE_DESC) && (count_q[1:0] == '0);
  end

  // Select the descriptor fields
  always_comb begin
    desc_length = '0;
    desc_asn_offset = '0;
    for (int d = 0; d < NUM_DESC; d++) begin
      if (desc_q == DESC_IDX_W'(d)) begin
        desc_length = desc_length | txq_all_desc[d].length;
        desc_asn_offset = desc_asn_offset | txq_all_desc[d].asn_offset;
      end
    end
  end

  // Size the frame
  // The body ends when the next count reaches the number of body bytes.
  always_comb begin
    count_next = count_q + 1'b1;
    body_empty = (source_q != SOURCE_ACK) && (desc_length == '0);
    if (source_q == SOURCE_ACK) begin
      phr = seq_tx_req.ack.dst_ext ? BYTE_W'(ACK_HEAD_BYTES + EXT_BYTES + ACK_TAIL_BYTES + FCS_BYTES) :
          BYTE_W'(ACK_HEAD_BYTES + SHORT_BYTES + ACK_TAIL_BYTES + FCS_BYTES);
      body_end = count_next == PHR_LEN_W'(phr - BYTE_W'(FCS_BYTES));
    end else begin
      phr = {1'b0, desc_length} + BYTE_W'(FCS_BYTES);
      body_end = count_next == desc_length;
    end
  end

  // Follow the ASN field through the frame
  // Its first byte is found by comparing the count with ASN_OFFSET, and a
  // flag per later byte moves along as the bytes are taken.
  assign asn_start  = (desc_asn_offset != '0) && (count_q == desc_asn_offset);
  assign asn_select = {asn_next_q, asn_start};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) asn_next_q <= '0;
    else if (prepare) asn_next_q <= '0;
    else if (take && (phase_q == TX_BODY)) asn_next_q <= {asn_next_q[ASN_BYTES-3:0], asn_start};
  end

  // Pick a frame byte from the word buffers, with the ASN over its field
  always_comb begin
    logic [RAM_DATA_W-1:0] word;
    word = {current_q, next_q[BYTE_W-1:0]};
    desc_byte = '0;
    for (int lane = 0; lane < RAM_BYTES_PER_WORD; lane++) begin
      if ((count_q[1:0] == 2'(lane)) && (asn_select == '0)) begin
        desc_byte = desc_byte | word[BYTE_W*lane+:BYTE_W];
      end
    end
    for (int i = 0; i < ASN_BYTES; i++) begin
      if (asn_select[i]) desc_byte = desc_byte | asn_q[BYTE_W*i+:BYTE_W];
    end
  end

  // Build the Enhanced ACK byte
  // Each byte position is decoded once, and the address bytes beyond the
  // second and the IE bytes of a short address move with the address mode.
  always_comb begin
    logic [              15:0] position;
    logic                      ext;
    logic [      2*BYTE_W-1:0] content;
    logic [ACK_TAIL_BYTES-1:0] tail;
    ext = seq_tx_req.ack.dst_ext;
    content = {seq_tx_req.ack.nack, (2 * BYTE_W - CORR_US_W - 1)'(0), corr_us};
    for (int i = 0; i < 16; i++) position[i] = count_q[3:0] == 4'(i);
    for (int t = 0; t < ACK_TAIL_BYTES; t++) begin
      tail[t] = ext ? position[ACK_HEAD_BYTES+EXT_BYTES+t] : position[ACK_HEAD_BYTES+SHORT_BYTES+t];
    end
    ack_byte = '0;
    if (position[0]) ack_byte = ack_byte | ACK_FC_SHORT[BYTE_W-1:0];
    if (position[1])
      ack_byte = ack_byte | (ext ? ACK_FC_EXT[2*BYTE_W-1:BYTE_W] : ACK_FC_SHORT[2*BYTE_W-1:BYTE_W]);
    if (position[2]) ack_byte = ack_byte | seq_tx_req.ack.dsn;
    for (int j = 0; j < EXT_BYTES; j++) begin
      if (position[ACK_HEAD_BYTES+j] && (ext || (j < SHORT_BYTES))) begin
        ack_byte = ack_byte | seq_tx_req.ack.dst[BYTE_W*j+:BYTE_W];
      end
    end
    if (tail[0]) ack_byte = ack_byte | ACK_IE_TIME[BYTE_W-1:0];
    if (tail[1]) ack_byte = ack_byte | ACK_IE_TIME[2*BYTE_W-1:BYTE_W];
    if (tail[2]) ack_byte = ack_byte | content[BYTE_W-1:0];
    if (tail[3]) ack_byte = ack_byte | content[2*BYTE_W-1:BYTE_W];
  end

  // Select the outgoing byte
  always_comb begin
    case (phase_q)
      TX_PHR:  data = phr;
      TX_BODY: data = (source_q == SOURCE_ACK) ? ack_byte : desc_byte;
      TX_FCS:  data = crc_q[BYTE_W-1:0];
      TX_PASS: data = tsu_tsch_tx_data;
      default: data = '0;
    endcase
    tsch_radio_tx_data = data;
  end

  cty_crc16 u_crc16 (
      .crc_in (crc_q),
      .data   (data),
      .crc_out(crc_next)
  );

  // Step through the frame
  always_comb begin
    case (source_q)
      SOURCE_DESC: prepared = next_valid_q || body_empty;
      SOURCE_ACK:  prepared = div_count_q == '0;
      default:     prepared = 1'b1;
    endcase
    send_now = send_q || seq_tx_req.send;
    start_phase = (source_q == SOURCE_TSU) ? TX_PASS : TX_PHR;
    // A TSU frame counts up from the complement of its PHR length, so that
    // the count shares the incrementer of the other frames.
    pass_last = phr_seen_q ? (count_q == PHR_PASS_LAST) : (tsu_tsch_tx_data[PHR_LEN_W-1:0] == '0);

    phase_d = phase_q;
    count_d = count_q;
    unique case (phase_q)
      TX_IDLE: if (prepare) phase_d = TX_PREPARE;
      TX_PREPARE: if (prepared) phase_d = send_now ? start_phase : TX_READY;
      TX_READY: if (seq_tx_req.send) phase_d = start_phase;
      TX_PHR: begin
        if (take) phase_d = body_empty ? TX_FCS : TX_BODY;
        count_d = '0;
      end
      TX_BODY: begin
        if (take) count_d = count_next;
        if (take && body_end) begin
          phase_d = TX_FCS;
          count_d = '0;
        end
      end
      TX_FCS: begin
        if (take) count_d = count_next;
        if (take && count_q[0]) phase_d = TX_IDLE;
      end
      TX_PASS: begin
        if (take) count_d = phr_seen_q ? count_next : ~tsu_tsch_tx_data[PHR_LEN_W-1:0];
        if (take && pass_last) phase_d = TX_IDLE;
      end
    endcase
    if (abort) phase_d = TX_IDLE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q    <= TX_IDLE;
      count_q    <= '0;
      send_q     <= 1'b0;
      phr_seen_q <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      phase_q    <= phase_d;
      count_q    <= count_d;
      send_q     <= (phase_d == TX_PREPARE) && (send_q || seq_tx_req.send);
      phr_seen_q <= (phase_q == TX_PASS) && (phr_seen_q || take);
      done_q     <= (phase_q != TX_IDLE) && (phase_d == TX_IDLE) && !abort;
    end
  end

  // Latch the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_q <= SOURCE_NONE;
      desc_q   <= '0;
    end else if (prepare) begin
      source_q <= seq_tx_req.source;
      desc_q   <= seq_tx_req.desc;
    end
  end

  // Run the FCS over the frame bytes as sent
  // The FCS bytes run through it as well, which shifts the high byte down.
  cty_gated_reg #(
      .WIDTH(CRC_W)
  ) u_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (prepare || (take && ((phase_q == TX_BODY) || (phase_q == TX_FCS)))),
      .d    (prepare ? '0 : crc_next),
      .q    (crc_q)
  );

  // Keep the ASN of the slot in which the frame starts
  // A frame cut at the slot end finishes in the next slot, and its ASN field
  // may come after that slot start.
  cty_gated_reg #(
      .WIDTH(ASN_W)
  ) u_asn (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (seq_tx_req.send && (source_q == SOURCE_DESC)),
      .d    (slot_all_state.asn),
      .q    (asn_q)
  );

  // Capture AR and DSN as sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_q <= 1'b0;
    else if (prepare) ar_q <= 1'b0;
    else if (take && (phase_q == TX_BODY) && (source_q == SOURCE_DESC) && (count_q == '0))
      ar_q <= data[5];
  end

  cty_gated_reg #(
      .WIDTH(DSN_W)
  ) u_dsn (
      .clk(clk),
      .rst_n(rst_n),
      .en(take && (phase_q == TX_BODY) && (source_q == SOURCE_DESC) && (count_q == PHR_LEN_W'(2))),
      .d(data),
      .q(dsn_q)
  );

  // Fetch the next word as soon as its buffer frees
  // The request is raised in the cycle after the first byte of a word is
  // taken, so a word arrives in time at one byte per cycle with one cycle of
  // grant wait.
  always_comb begin
    more_words = {fetch_q, 2'b00} < {1'b0, desc_length};
    request_set = (source_q == SOURCE_DESC) && !request_q && !arriving_q &&
        (!next_valid_q || first_take) && more_words && (space_q == '0) && !abort &&
        ((phase_q == TX_PREPARE) || (phase_q == TX_READY) || (phase_q == TX_PHR) ||
         (phase_q == TX_BODY));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q  <= 1'b0;
      arriving_q <= 1'b0;
      space_q    <= '0;
      fetch_q    <= '0;
    end else begin
      if (abort) request_q <= 1'b0;
      else if (request_set) request_q <= 1'b1;
      else if (mem_tx_grant) request_q <= 1'b0;
      arriving_q <= request_q && mem_tx_grant;
      if (request_q && mem_tx_grant) space_q <= SPACE_W'(2);
      else if (space_q != '0) space_q <= space_q - 1'b1;
      if (prepare) fetch_q <= '0;
      else if (request_q && mem_tx_grant) fetch_q <= fetch_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_valid_q <= 1'b0;
    else if (prepare || abort) next_valid_q <= 1'b0;
    else if (arriving_q) next_valid_q <= 1'b1;
    else if (first_take) next_valid_q <= 1'b0;
  end

  cty_gated_reg #(
      .WIDTH(RAM_DATA_W)
  ) u_next (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (arriving_q),
      .d    (mem_all_rdata),
      .q    (next_q)
  );

  cty_gated_reg #(
      .WIDTH(REST_W)
  ) u_current (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (first_take),
      .d    (next_q[RAM_DATA_W-1:BYTE_W]),
      .q    (current_q)
  );

  assign tx_mem_req.valid = request_q;
  assign tx_mem_req.write = 1'b0;
  assign tx_mem_req.addr = ram_addr_t'(TX_BUF_BASE) + ram_addr_t'({desc_q, fetch_q[WORD_IDX_W-1:0]});
  assign tx_mem_req.data = '0;

  // Divide the correction magnitude by US_TICKS, one quotient bit a cycle
  always_comb begin
    logic signed [      NT_W-1:0] corr;
    logic        [     DIV_W-1:0] magnitude;
    logic        [  US_TICKS_W:0] shifted;
    logic        [US_TICKS_W+1:0] trial;
    corr = seq_tx_req.ack.corr_ticks;
    magnitude = negate_if(corr[DIV_W-1:0], corr[NT_W-1]);
    div_step = div_count_q != '0;
    shifted = {remainder_q, quotient_q[DIV_W-1]};
    // Subtract with a ripple borrow, which fits the cycle at this width
    begin
      logic borrow;
      borrow = 1'b0;
      for (int i = 0; i <= US_TICKS_W + 1; i++) begin
        logic a;
        logic b;
        a = (i <= US_TICKS_W) ? shifted[i] : 1'b0;
        b = (i < US_TICKS_W) ? regs_us_ticks[i] : 1'b0;
        trial[i] = a ^ b ^ borrow;
        borrow = (!a && (b || borrow)) || (b && borrow);
      end
    end
    quotient_d  = {quotient_q[DIV_W-2:0], !trial[US_TICKS_W+1]};
    remainder_d = trial[US_TICKS_W+1] ? shifted[US_TICKS_W-1:0] : trial[US_TICKS_W-1:0];
    if (prepare) begin
      quotient_d  = magnitude;
      remainder_d = '0;
    end
  end

  cty_gated_reg #(
      .WIDTH(DIV_W + US_TICKS_W)
  ) u_divider (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (prepare || div_step),
      .d    ({quotient_d, remainder_d}),
      .q    ({quotient_q, remainder_q})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_count_q <= '0;
      div_sign_q  <= 1'b0;
      div_range_q <= 1'b0;
    end else if (prepare) begin
      div_count_q <= (seq_tx_req.source == SOURCE_ACK) ? DIV_COUNT_W'(DIV_W) : '0;
      div_sign_q <= seq_tx_req.ack.corr_ticks[NT_W-1];
      div_range_q <= (seq_tx_req.ack.corr_ticks[NT_W-1:DIV_W-1] == '0) ||
          (seq_tx_req.ack.corr_ticks[NT_W-1:DIV_W-1] == '1);
    end else if (div_step) begin
      div_count_q <= div_count_q - 1'b1;
    end
  end

  // Saturate the quotient to 12 signed bits
  always_comb begin
    logic overflow;
    overflow = !div_range_q || (quotient_q[DIV_W-1:CORR_US_W-1] != '0);
    if (overflow) corr_us = div_sign_q ? CORR_MIN : CORR_MAX;
    else corr_us = CORR_US_W'(negate_if(DIV_W'(quotient_q[CORR_US_W-1:0]), div_sign_q));
  end

  assign tx_seq_status.busy = phase_q != TX_IDLE;
  assign tx_seq_status.done = done_q;
  assign tx_seq_status.ar   = ar_q;
  assign tx_seq_status.dsn  = dsn_q;

endmodule
