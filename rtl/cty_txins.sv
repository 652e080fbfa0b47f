// TX sync frame builder

module cty_txins
  import cty_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The compare mask and source offset only matter on RX
    /* verilator lint_off UNUSEDSIGNAL */
    input template_t  regs_txins_template,
    /* verilator lint_on UNUSEDSIGNAL */
    input txins_cfg_t regs_txins_cfg,

    input  logic    flood_txins_req_valid,
    input  tx_req_t flood_txins_req,
    output logic    txins_flood_req_ready,

    output logic              txins_radio_valid,
    output logic [BYTE_W-1:0] txins_radio_data,
    input  logic              radio_txins_ready,

    input  tx_stamp_t stamp_txins_event,
    output tx_state_t txins_all_state
);

  localparam int unsigned CRC_W = FCS_BYTES * BYTE_W;
  localparam int unsigned IDS_W = PAY_TIME_OFFSET * BYTE_W;
  localparam int unsigned FIELDS_W = IDS_W + CORR_W;
  localparam int unsigned TIME_BYTES = AIR_TIME_W / BYTE_W;
  localparam int unsigned CORR_BYTES = CORR_W / BYTE_W;
  localparam int unsigned COMP_SHIFT = AIR_FRAC_W - PHASE_W;

  typedef enum logic [2:0] {
    TX_IDLE,
    TX_REJECT,
    TX_PHR,
    TX_HEADER,
    TX_IDS,
    TX_TIME,
    TX_CORR,
    TX_FCS
  } tx_phase_e;

  tx_phase_e                  phase_q;
  tx_phase_e                  phase_d;
  logic      [TMPL_IDX_W-1:0] count_q;
  logic      [TMPL_IDX_W-1:0] header_last_q;
  logic      [  FIELDS_W-1:0] fields_q;
  air_time_t                  time_q;
  logic                       time_have_q;
  logic                       carry_q;
  logic      [     CRC_W-1:0] crc_q;
  logic      [     CRC_W-1:0] crc_next;
  logic                       ready_q;
  logic                       done_q;
  logic                       aborted_q;

  logic                       request_take;
  logic                       template_ok;
  logic                       sending;
  logic                       byte_take;
  logic                       field_last;
  logic                       arithmetic;
  logic      [    BYTE_W-1:0] time_byte;
  logic      [    BYTE_W-1:0] ids_byte;
  logic      [    BYTE_W-1:0] corr_byte;
  logic      [    CORR_W-1:0] compensation;
  logic      [    BYTE_W-1:0] operand;
  logic      [    BYTE_W-1:0] addend;
  logic      [      BYTE_W:0] sum;
  logic      [    BYTE_W-1:0] data;

  // Check the template
  always_comb begin
    template_ok = (regs_txins_template.len >= TMPL_LEN_W'(TMPL_MIN_LEN)) &&
        (regs_txins_template.len <= TMPL_LEN_W'(TMPL_BYTES));
    request_take = flood_txins_req_valid && ready_q;
  end

  // Gate the byte stream
  // The time field waits until the cycle after the TX time capture.
  always_comb begin
    sending = (phase_q != TX_IDLE) && (phase_q != TX_REJECT);
    txins_radio_valid = sending && !((phase_q == TX_TIME) && !time_have_q);
    byte_take = txins_radio_valid && radio_txins_ready && !stamp_txins_event.abort;
  end

  // Find the last byte of each field
  always_comb begin
    case (phase_q)
      TX_HEADER: field_last = count_q == header_last_q;
      TX_IDS:    field_last = count_q == TMPL_IDX_W'(PAY_TIME_OFFSET - 1);
      TX_TIME:   field_last = count_q == TMPL_IDX_W'(TIME_BYTES - 1);
      TX_CORR:   field_last = count_q == TMPL_IDX_W'(CORR_BYTES - 1);
      TX_FCS:    field_last = count_q == TMPL_IDX_W'(FCS_BYTES - 1);
      default:   field_last = 1'b1;
    endcase
  end

  // Add the hop compensation, LSB first
  always_comb begin
    time_byte = time_q[BYTE_W*count_q[2:0]+:BYTE_W];
    ids_byte = fields_q[BYTE_W*count_q[2:0]+:BYTE_W];
    corr_byte = fields_q[IDS_W+BYTE_W*count_q[1:0]+:BYTE_W];
    compensation = CORR_W'({regs_txins_cfg.hop_comp, COMP_SHIFT'(0)});
    arithmetic = (phase_q == TX_TIME) || (phase_q == TX_CORR);
    case (phase_q)
      TX_TIME: operand = time_byte;
      TX_CORR: operand = corr_byte;
      default: operand = ids_byte;
    endcase
    addend = '0;
    if (arithmetic && (count_q < TMPL_IDX_W'(CORR_BYTES)))
      addend = compensation[BYTE_W*count_q[1:0]+:BYTE_W];
    sum = {1'b0, operand} + {1'b0, addend} + (BYTE_W + 1)'(carry_q);
  end

  // Select the outgoing byte
  always_comb begin
    case (phase_q)
      TX_PHR: data = BYTE_W'(PHR_LEN_W'(header_last_q) + PHR_LEN_W'(SYNC_EXTRA_BYTES + 1));
      TX_HEADER:
      data = (count_q == TMPL_IDX_W'(MAC_SEQ_OFFSET)) ?
          fields_q[PAY_SEQ_OFFSET*BYTE_W+:BYTE_W] : regs_txins_template.bytes[count_q];
      TX_IDS, TX_TIME, TX_CORR: data = sum[BYTE_W-1:0];
      TX_FCS: data = crc_q[BYTE_W-1:0];
      default: data = '0;
    endcase
    txins_radio_data = data;
  end

  cty_crc16 u_crc16 (
      .crc_in (crc_q),
      .data   (data),
      .crc_out(crc_next)
  );

  // Step through the frame
  always_comb begin
    phase_d = phase_q;
    unique case (phase_q)
      TX_IDLE:   if (request_take) phase_d = template_ok ? TX_PHR : TX_REJECT;
      TX_REJECT: phase_d = TX_IDLE;
      TX_PHR:    if (byte_take) phase_d = TX_HEADER;
      TX_HEADER: if (byte_take && field_last) phase_d = TX_IDS;
      TX_IDS:    if (byte_take && field_last) phase_d = TX_TIME;
      TX_TIME:   if (byte_take && field_last) phase_d = TX_CORR;
      TX_CORR:   if (byte_take && field_last) phase_d = TX_FCS;
      TX_FCS:    if (byte_take && field_last) phase_d = TX_IDLE;
    endcase
    if (sending && stamp_txins_event.abort) phase_d = TX_IDLE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= TX_IDLE;
      ready_q   <= 1'b0;
      done_q    <= 1'b0;
      aborted_q <= 1'b0;
    end else begin
      phase_q   <= phase_d;
      ready_q   <= phase_d == TX_IDLE;
      done_q    <= byte_take && (phase_q == TX_FCS) && field_last;
      aborted_q <= sending && stamp_txins_event.abort;
    end
  end

  // Count bytes within a field
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else if (request_take || (byte_take && field_last)) count_q <= '0;
    else if (byte_take) count_q <= count_q + 1'b1;
  end

  // Latch the request
  cty_gated_reg #(
      .WIDTH(TMPL_IDX_W + FIELDS_W)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .en(request_take),
      .d({
        TMPL_IDX_W'(regs_txins_template.len - 1'b1),
        flood_txins_req.corr,
        flood_txins_req.hop,
        flood_txins_req.seq,
        flood_txins_req.root
      }),
      .q({header_last_q, fields_q})
  );

  // Latch the TX time
  cty_gated_reg #(
      .WIDTH(AIR_TIME_W)
  ) u_time (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (stamp_txins_event.time_valid),
      .d    (stamp_txins_event.time_field),
      .q    (time_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_have_q <= 1'b0;
    else if (request_take) time_have_q <= 1'b0;
    else if (stamp_txins_event.time_valid && sending) time_have_q <= 1'b1;
  end

  // Carry between bytes of a sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) carry_q <= 1'b0;
    else if (request_take) carry_q <= 1'b0;
    else if (byte_take) carry_q <= arithmetic && !field_last && sum[BYTE_W];
  end

  // Run the FCS over the bytes as sent
  // The FCS bytes run through it as well, which shifts the high byte down.
  cty_gated_reg #(
      .WIDTH(CRC_W)
  ) u_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (request_take || (byte_take && (phase_q != TX_PHR))),
      .d    (request_take ? '0 : crc_next),
      .q    (crc_q)
  );

  assign txins_flood_req_ready = ready_q;
  assign txins_all_state.active = sending;
  assign txins_all_state.done = done_q;
  assign txins_all_state.aborted = aborted_q;
  assign txins_all_state.rejected = phase_q == TX_REJECT;

endmodule
