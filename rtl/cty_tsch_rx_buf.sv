// TSCH RX buffer writer

module cty_tsch_rx_buf
  import cty_tsch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host release and slot context
    input logic        [NUM_RX_BUF-1:0] regs_rx_release,
    input asn_t                         slot_buf_asn,
    input logic                         slot_buf_running,
    input rx_context_t                  seq_buf_context,

    // Frame from the parser
    input logic                 rx_buf_phr,
    input logic [PHR_LEN_W-1:0] rx_buf_length,
    input nt_t                  rx_buf_sfd_time,
    input logic                 rx_buf_byte,
    input logic [PHR_LEN_W-1:0] rx_buf_index,
    input logic [   BYTE_W-1:0] rx_buf_data,
    input logic                 rx_buf_end,
    input logic                 rx_buf_truncate,

    // Decision, two cycles after the last byte
    input  logic rx_buf_decide,
    input  logic rx_buf_deliver,
    input  logic rx_buf_ack,
    input  logic rx_buf_nack,
    output logic buf_rx_writable,

    // Packet RAM and buffer ownership
    output ram_req_t                  rx_mem_req,
    output logic     [NUM_RX_BUF-1:0] rx_regs_full,
    output logic                      buf_regs_ready
);

  localparam int unsigned LANES = RAM_BYTES_PER_WORD;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned WORD_W = $clog2(RX_BUF_WORDS);
  localparam int unsigned META_W = $clog2(RX_META_WORDS);
  localparam int unsigned GAP = 4;
  localparam int unsigned GAP_W = $clog2(GAP);
  // RX buffers from word 256, metadata from word 480
  localparam logic [RAM_ADDR_W-RX_BUF_IDX_W-WORD_W-1:0] DATA_PAGE = 1'b1;
  localparam logic [RAM_ADDR_W-RX_BUF_IDX_W-META_W-1:0] META_PAGE = 4'hF;

  typedef enum logic [1:0] {
    BUF_IDLE,
    BUF_FRAME,
    BUF_END,
    BUF_META
  } buf_state_e;

  // Metadata of the frame being written
  // The ASN is kept as it is and cleared on its way to the RAM when the
  // schedule was not running.
  typedef struct packed {
    nt_t                     sfd_time;
    logic                    running;
    asn_t                    asn;
    rx_context_t             slot;
    logic [PHR_LEN_W-1:0]    length;
    logic [RX_BUF_IDX_W-1:0] index;
  } meta_t;

  buf_state_e                    state_q;
  buf_state_e                    state_d;
  logic       [  NUM_RX_BUF-1:0] full_q;
  logic       [  NUM_RX_BUF-1:0] full_set;
  logic                          ready_q;
  meta_t                         meta_q;
  logic                          ack_q;
  logic                          nack_q;
  logic       [      BYTE_W-1:0] lane_q       [LANES];
  logic       [      WORD_W-1:0] word_q;
  logic                          word_full_q;
  logic                          dirty_q;
  logic       [       GAP_W-1:0] gap_q;
  logic       [      META_W-1:0] meta_index_q;

  logic                          free_any;
  logic       [RX_BUF_IDX_W-1:0] free_index;
  logic                          alloc;
  logic                          lane_last;
  logic                          partial_req;
  logic                          meta_req;
  logic                          meta_last;
  ram_data_t                     lanes;
  ram_data_t                     meta_word;

  // Find the lowest free buffer
  always_comb begin
    free_any   = 1'b0;
    free_index = '0;
    for (int b = NUM_RX_BUF - 1; b >= 0; b--) begin
      if (!full_q[b]) begin
        free_any   = 1'b1;
        free_index = RX_BUF_IDX_W'(b);
      end
    end
    alloc = rx_buf_phr && (state_q == BUF_IDLE) && free_any;
  end

  // Classify the cycle
  always_comb begin
    lane_last = rx_buf_byte && (rx_buf_index[LANE_W-1:0] == LANE_W'(LANES - 1));
    partial_req = (state_q == BUF_END) && rx_buf_decide && dirty_q;
    meta_req = (state_q == BUF_META) && (gap_q == '0);
    meta_last = meta_req && (meta_index_q == META_W'(RX_META_WORDS - 1));
  end

  // Writer state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      BUF_IDLE: if (alloc) state_d = BUF_FRAME;
      BUF_FRAME: begin
        if (rx_buf_truncate) state_d = BUF_IDLE;
        else if (rx_buf_end) state_d = BUF_END;
      end
      BUF_END:  if (rx_buf_decide) state_d = rx_buf_deliver ? BUF_META : BUF_IDLE;
      BUF_META: if (meta_last) state_d = BUF_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= BUF_IDLE;
    else state_q <= state_d;
  end

  assign buf_rx_writable = state_q == BUF_END;

  // Hold the metadata from the PHR on
  cty_gated_reg #(
      .WIDTH($bits(meta_t))
  ) u_meta (
      .clk(clk),
      .rst_n(rst_n),
      .en(alloc),
      .d({
        rx_buf_sfd_time,
        slot_buf_running,
        slot_buf_asn,
        seq_buf_context,
        rx_buf_length - PHR_LEN_W'(FCS_BYTES),
        free_index
      }),
      .q(meta_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q  <= 1'b0;
      nack_q <= 1'b0;
    end else if ((state_q == BUF_END) && rx_buf_decide) begin
      ack_q  <= rx_buf_ack;
      nack_q <= rx_buf_nack;
    end
  end

  // Gather four bytes per word
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cty_gated_reg #(
        .WIDTH(BYTE_W)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .en((state_q == BUF_FRAME) && rx_buf_byte && (rx_buf_index[LANE_W-1:0] == LANE_W'(lane))),
        .d(rx_buf_data),
        .q(lane_q[lane])
    );
  end

  // Track the word in the lanes
  // A full word goes out in the cycle after its fourth byte, before the
  // next byte can overwrite lane 0, and the last partial word goes out two
  // cycles after the last byte.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q      <= '0;
      word_full_q <= 1'b0;
      dirty_q     <= 1'b0;
    end else begin
      word_full_q <= (state_q == BUF_FRAME) && lane_last && !rx_buf_truncate;
      if ((state_q == BUF_FRAME) && rx_buf_byte) begin
        word_q  <= rx_buf_index[PHR_LEN_W-1:LANE_W];
        dirty_q <= !lane_last;
      end else if (alloc || partial_req) begin
        dirty_q <= 1'b0;
      end
    end
  end

  // Space the metadata words four cycles apart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q        <= '0;
      meta_index_q <= '0;
    end else if ((state_q == BUF_END) && rx_buf_decide) begin
      gap_q        <= GAP_W'(GAP - 1);
      meta_index_q <= '0;
    end else if (meta_req) begin
      gap_q        <= GAP_W'(GAP - 1);
      meta_index_q <= meta_index_q + 1'b1;
    end else if (state_q == BUF_META) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  // Form the RAM word, a frame word or one of the metadata words
  always_comb begin
    lanes = {lane_q[3], lane_q[2], lane_q[1], lane_q[0]};
    meta_word = '0;
    if (meta_index_q == 2'd0) begin
      meta_word[PHR_LEN_W-1:0] = meta_q.length;
      meta_word[7] = ack_q;
      meta_word[8] = nack_q;
      meta_word[9] = meta_q.slot.slotframe;
      meta_word[13:10] = meta_q.slot.channel;
      meta_word[14] = meta_q.slot.scan;
    end
    if ((meta_index_q == 2'd1) && meta_q.running) meta_word = meta_word | meta_q.asn[31:0];
    if ((meta_index_q == 2'd2) && meta_q.running)
      meta_word = meta_word | 32'(meta_q.asn[ASN_W-1:32]);
    if (meta_index_q == 2'd2) meta_word = meta_word | {meta_q.sfd_time[NT_W-1:32], 16'h0000};
    if (meta_index_q == 2'd3) meta_word = meta_word | meta_q.sfd_time[31:0];
  end

  // Drive the RAM request
  always_comb begin
    rx_mem_req.valid = word_full_q || partial_req || meta_req;
    rx_mem_req.write = 1'b1;
    if (meta_req) begin
      rx_mem_req.addr = {META_PAGE, meta_q.index, meta_index_q};
      rx_mem_req.data = meta_word;
    end else begin
      rx_mem_req.addr = {DATA_PAGE, meta_q.index, word_q};
      rx_mem_req.data = lanes;
    end
  end

  // Own the buffers
  // A release of a buffer that is not full is ignored, so a release meeting
  // the cycle that fills the same buffer leaves it full.
  always_comb begin
    full_set = '0;
    if (meta_last) full_set[meta_q.index] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q  <= '0;
      ready_q <= 1'b0;
    end else begin
      full_q  <= (full_q & ~regs_rx_release) | full_set;
      ready_q <= meta_last;
    end
  end

  assign rx_regs_full   = full_q;
  assign buf_regs_ready = ready_q;

endmodule
