// TSCH slot sequencer

module cty_tsch_seq
  import cty_tsch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input seq_cfg_t regs_seq_cfg,
    input logic     tsu_tsch_sync,

    // Slot clock, whose ASN and prefetch strobe go unused here
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_state_t  slot_all_state,
    input  slot_events_t slot_all_events,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         slot_seq_fire,
    input  nt_t          slot_seq_instant,
    output instant_req_t seq_slot_instant,

    // Plan and outcome, reading only the frame length of a descriptor
    /* verilator lint_off UNUSEDSIGNAL */
    input  plan_t                   txq_seq_plan,
    input  logic                    txq_seq_plan_valid,
    input  logic                    txq_seq_tsu_abort,
    input  desc_t    [NUM_DESC-1:0] txq_all_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output outcome_t                seq_txq_outcome,

    // TX source
    output tx_req_t    seq_tx_req,
    output logic       seq_tx_abort,
    input  tx_status_t tx_seq_status,

    // RX events, whose ACK correction field is formed here instead
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_event_t   rx_seq_event,
    /* verilator lint_on UNUSEDSIGNAL */
    output rx_context_t seq_rx_context,
    output logic        seq_rx_hold,

    // TSU frame strobes
    input  logic tsu_tsch_tx_valid,
    output logic tsch_tsu_tx_start,
    output logic tsch_tsu_cca_abort,

    // Radio
    input  logic                 radio_tsch_tx_start,
    input  logic                 radio_tsch_cca_abort,
    output logic [CHANNEL_W-1:0] tsch_radio_channel,
    output logic                 tsch_radio_rx_on,
    output logic                 tsch_radio_tx_cca,

    output seq_regs_events_t seq_regs_events
);

  // Keep 20 bits of the correction, because anything wider saturates
  localparam int unsigned CORR_W = 20;
  // The SFD of the cell's frame and the expected SFD both lie within
  // US_TICKS x (2^17 - 2) + RX_LATENCY ticks of the slot start, which is
  // below 2^26, so their difference is exact in 27 bits
  localparam int unsigned SPAN_W = 27;
  localparam int unsigned CORR_COUNT_W = $clog2(SPAN_W);
  localparam logic [CORR_W-1:0] CORR_CLAMP_HIGH = {1'b0, {(CORR_W - 1) {1'b1}}};
  localparam logic [CORR_W-1:0] CORR_CLAMP_LOW = {1'b1, {(CORR_W - 1) {1'b0}}};

  typedef enum logic [4:0] {
    SEQ_IDLE,
    SEQ_START,
    SEQ_TX_WAIT,
    SEQ_TX_SEND,
    SEQ_TX_END,
    SEQ_ACK_OPEN,
    SEQ_ACK_WINDOW,
    SEQ_ACK_RX,
    SEQ_RX_OPEN,
    SEQ_RX_WINDOW,
    SEQ_RX_FRAME,
    SEQ_RX_CORR,
    SEQ_RX_ARM,
    SEQ_RX_LIMIT,
    SEQ_ACK_WAIT,
    SEQ_ACK_SEND,
    SEQ_TAIL
  } seq_state_e;

  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_DESC,
    OWNER_ACK,
    OWNER_TSU
  } owner_e;

  typedef enum logic [1:0] {
    BASE_SLOT,
    BASE_INSTANT,
    BASE_SFD
  } base_select_e;

  // Slot plan as kept here
  typedef struct packed {
    logic                  has_cell;
    logic                  slotframe;
    logic                  rx;
    logic                  shared;
    logic                  frame;
    logic                  tsu;
    logic [DESC_IDX_W-1:0] desc;
  } slot_plan_t;

  localparam int unsigned PLAN_W = $bits(slot_plan_t);

  seq_state_e                      state_q;
  seq_state_e                      state_d;
  owner_e                          owner_q;
  owner_e                          owner_d;
  slot_plan_t                      next_q;
  logic         [   CHANNEL_W-1:0] next_channel_q;
  logic                            next_valid_q;
  logic                            next_drop_q;
  slot_plan_t                      current_q;
  logic                            cell_q;
  logic                            wait_q;
  logic                            fire_q;
  logic                            started_q;
  logic                            started_d;
  logic                            done_seen_q;
  logic                            done_d;
  logic                            tx_end_q;

  // Frame of the RX cell
  logic         [      SPAN_W-1:0] sfd_q;
  logic                            hold_q;
  logic                            hold_d;
  logic                            nack_q;
  logic         [       DSN_W-1:0] ack_dsn_q;
  logic         [SHORT_ADDR_W-1:0] ack_dst_q;

  // Serial correction state
  logic         [CORR_COUNT_W-1:0] corr_count_q;
  logic                            corr_carry_q;
  logic         [      CORR_W-1:0] corr_low_q;
  logic                            corr_sign_q;
  logic                            corr_wide_q;

  // Radio control
  logic                            rx_on_q;
  logic         [   CHANNEL_W-1:0] channel_q;
  logic                            tx_cca_q;
  outcome_t                        outcome_q;
  logic                            slot_cut_q;

  logic                            fire;
  logic                            slot_end;
  logic                            new_slot;
  logic                            stop_event;
  logic                            scan_active;
  logic                            scan_listen;
  logic                            sfd;
  logic                            frame_end;
  logic                            cell_frame;
  logic                            cell_end;
  logic                            cell_ended;
  logic                            ack_hold;
  logic                            ack_match;
  logic                            lead_cca;
  logic                            corr_last;
  logic                            corr_bit;
  logic                            corr_carry;

  // Actions of the cycle
  logic                            request;
  base_select_e                    request_base;
  ts_select_e                      request_offset;
  logic         [     PHR_LEN_W:0] request_bytes;
  lead_select_e                    request_lead;
  logic                            prepare;
  tx_source_e                      prepare_source;
  logic                            send;
  logic                            abort;
  logic                            corr_start;
  logic                            result;
  outcome_e                        result_kind;
  logic signed  [   CORR_US_W-1:0] result_corr;
  logic                            cut;
  logic                            load;
  logic                            drop_want;
  logic                            drop_emit;
  logic                            tsu_refuse_q;

  // Decode the slot clock and radio events
  always_comb begin
    fire = fire_q;
    stop_event = slot_all_events.stopped || slot_all_events.time_lost;
    slot_end = slot_all_events.slot_start || stop_event;
    new_slot = slot_all_events.slot_start && !stop_event;
    scan_active = regs_seq_cfg.scan && !slot_all_state.running && !slot_all_state.pending;
    sfd = rx_seq_event.sfd;
    frame_end = rx_seq_event.end_frame;
    // Only the first frame end after the SFD of the cell's frame is its own.
    // A later frame is handled outside the cell.
    cell_frame = (state_q == SEQ_RX_FRAME) || (state_q == SEQ_RX_CORR) ||
        (state_q == SEQ_RX_ARM) || (state_q == SEQ_RX_LIMIT);
    cell_end = cell_frame && frame_end && !hold_q;
    cell_ended = hold_q || cell_end;
    ack_hold = hold_q || (cell_end && rx_seq_event.ack_needed);
    ack_match = rx_seq_event.good && rx_seq_event.ack_frame &&
        (rx_seq_event.ack_dsn == tx_seq_status.dsn);
    lead_cca = current_q.shared && regs_seq_cfg.cca_enable;
    started_d = started_q || radio_tsch_tx_start;
    done_d = done_seen_q || tx_seq_status.done;
  end

  // Subtract the SFD time from the expected SFD time, LSB first
  always_comb begin
    logic [SPAN_W-1:0] expected_span;
    logic              expected;
    logic              actual;
    expected_span = slot_seq_instant[SPAN_W-1:0];
    expected = expected_span[corr_count_q];
    actual = !sfd_q[0];
    corr_bit = expected ^ actual ^ corr_carry_q;
    corr_carry = (expected && actual) || (expected && corr_carry_q) || (actual && corr_carry_q);
    corr_last = corr_count_q == CORR_COUNT_W'(SPAN_W - 1);
  end

  // Step the slot sequence
  always_comb begin
    state_d = state_q;
    owner_d = owner_q;
    request = 1'b0;
    request_base = BASE_SLOT;
    request_offset = TS_NONE;
    request_bytes = '0;
    request_lead = LEAD_NONE;
    prepare = 1'b0;
    prepare_source = SOURCE_NONE;
    send = 1'b0;
    abort = 1'b0;
    corr_start = 1'b0;
    result = 1'b0;
    result_kind = OUTCOME_NOT_SENT;
    result_corr = '0;
    cut = 1'b0;
    load = 1'b0;

    case (state_q)
      SEQ_IDLE: ;

      // Prepare the frame or open the RX window
      SEQ_START: begin
        state_d = SEQ_IDLE;
        if (current_q.frame) begin
          if (tx_seq_status.busy) begin
            result = 1'b1;
          end else begin
            prepare = 1'b1;
            prepare_source = current_q.tsu ? SOURCE_TSU : SOURCE_DESC;
            request = 1'b1;
            request_offset = TS_TX_OFFSET;
            request_lead = lead_cca ? LEAD_CCA : LEAD_TX;
            state_d = SEQ_TX_WAIT;
          end
        end else if (current_q.has_cell && current_q.rx) begin
          request = 1'b1;
          request_offset = TS_RX_OFFSET;
          state_d = SEQ_RX_OPEN;
        end
      end

      // Send at the TX instant if in sync
      SEQ_TX_WAIT: begin
        if (fire) begin
          if (tsu_tsch_sync && (!current_q.tsu || tsu_tsch_tx_valid)) begin
            send = 1'b1;
            owner_d = current_q.tsu ? OWNER_TSU : OWNER_DESC;
            state_d = SEQ_TX_SEND;
            if (!current_q.tsu) begin
              request = 1'b1;
              request_offset = TS_TX_OFFSET;
              request_bytes = (PHR_LEN_W + 1)'(txq_all_desc[current_q.desc].length) +
                  (PHR_LEN_W + 1)'(FCS_BYTES + 1);
            end
          end else begin
            abort   = 1'b1;
            result  = !current_q.tsu || tsu_tsch_tx_valid;
            state_d = SEQ_IDLE;
          end
        end
      end

      // Wait for the radio to start and take the whole frame
      // The TX end instant may fire before the last byte is taken. It stays
      // the instant on offer, so the ACK window is timed from it.
      SEQ_TX_SEND: begin
        if (radio_tsch_cca_abort && !started_q) begin
          abort = 1'b1;
          owner_d = OWNER_NONE;
          result = 1'b1;
          result_kind = OUTCOME_CCA_BUSY;
          state_d = SEQ_IDLE;
        end else if (started_d && done_d) begin
          owner_d = OWNER_NONE;
          if (current_q.tsu || !tx_seq_status.ar) begin
            result = 1'b1;
            result_kind = OUTCOME_SENT;
            state_d = SEQ_IDLE;
          end else if (tx_end_q || fire) begin
            request = 1'b1;
            request_base = BASE_INSTANT;
            request_offset = TS_RX_ACK_DELAY;
            state_d = SEQ_ACK_OPEN;
          end else begin
            state_d = SEQ_TX_END;
          end
        end
      end

      SEQ_TX_END: begin
        if (fire) begin
          request = 1'b1;
          request_base = BASE_INSTANT;
          request_offset = TS_RX_ACK_DELAY;
          state_d = SEQ_ACK_OPEN;
        end
      end

      // Listen for the ACK
      SEQ_ACK_OPEN: begin
        if (fire) begin
          request = 1'b1;
          request_base = BASE_INSTANT;
          request_offset = TS_ACK_WAIT;
          state_d = SEQ_ACK_WINDOW;
        end
      end

      SEQ_ACK_WINDOW: begin
        if (sfd) begin
          request = 1'b1;
          request_base = BASE_SFD;
          request_offset = TS_MAX_ACK;
          state_d = SEQ_ACK_RX;
        end else if (fire) begin
          result = 1'b1;
          result_kind = OUTCOME_NO_ACK;
          state_d = SEQ_IDLE;
        end
      end

      SEQ_ACK_RX: begin
        if (frame_end) begin
          result = 1'b1;
          result_kind = OUTCOME_NO_ACK;
          if (ack_match && !rx_seq_event.ack_nack) begin
            result_kind = OUTCOME_ACK_OK;
            result_corr = rx_seq_event.ack_corr;
          end
          state_d = SEQ_IDLE;
        end else if (fire) begin
          result = 1'b1;
          result_kind = OUTCOME_NO_ACK;
          state_d = SEQ_IDLE;
        end
      end

      // Listen for a frame in an RX cell
      SEQ_RX_OPEN: begin
        if (fire) begin
          request = 1'b1;
          request_base = BASE_INSTANT;
          request_offset = TS_RX_END;
          state_d = SEQ_RX_WINDOW;
        end
      end

      SEQ_RX_WINDOW: begin
        if (sfd) begin
          request = 1'b1;
          request_offset = TS_TX_OFFSET;
          state_d = SEQ_RX_FRAME;
        end else if (fire) begin
          state_d = SEQ_IDLE;
        end
      end

      // Wait for the expected SFD instant, then form the correction
      SEQ_RX_FRAME: begin
        if (cell_end && !rx_seq_event.ack_needed) state_d = SEQ_IDLE;
        else if (fire) begin
          corr_start = 1'b1;
          state_d = SEQ_RX_CORR;
        end
      end

      SEQ_RX_CORR: begin
        if (cell_end && !rx_seq_event.ack_needed) state_d = SEQ_IDLE;
        else if (corr_last) state_d = SEQ_RX_ARM;
      end

      // Time the ACK, or bound the frame by MAX_TX
      SEQ_RX_ARM: begin
        if (cell_end && !rx_seq_event.ack_needed) begin
          state_d = SEQ_IDLE;
        end else if (cell_ended) begin
          prepare = 1'b1;
          prepare_source = SOURCE_ACK;
          request = 1'b1;
          request_base = BASE_SFD;
          request_offset = TS_TX_ACK_DELAY;
          request_bytes = (PHR_LEN_W + 1)'(rx_seq_event.phr_len) + 1'b1;
          request_lead = LEAD_TX;
          state_d = SEQ_ACK_WAIT;
        end else begin
          request = 1'b1;
          request_base = BASE_SFD;
          request_offset = TS_MAX_TX;
          state_d = SEQ_RX_LIMIT;
        end
      end

      SEQ_RX_LIMIT: begin
        if (cell_end) begin
          state_d = SEQ_IDLE;
          if (rx_seq_event.ack_needed) begin
            prepare = 1'b1;
            prepare_source = SOURCE_ACK;
            request = 1'b1;
            request_base = BASE_SFD;
            request_offset = TS_TX_ACK_DELAY;
            request_bytes = (PHR_LEN_W + 1)'(rx_seq_event.phr_len) + 1'b1;
            request_lead = LEAD_TX;
            state_d = SEQ_ACK_WAIT;
          end
        end else if (fire) begin
          state_d = SEQ_IDLE;
        end
      end

      // Send the ACK at its instant if in sync
      SEQ_ACK_WAIT: begin
        if (fire) begin
          if (tsu_tsch_sync) begin
            send = 1'b1;
            owner_d = OWNER_ACK;
            state_d = SEQ_ACK_SEND;
          end else begin
            abort   = 1'b1;
            state_d = SEQ_IDLE;
          end
        end
      end

      SEQ_ACK_SEND: begin
        if (radio_tsch_cca_abort && !started_q) begin
          abort   = 1'b1;
          owner_d = OWNER_NONE;
          state_d = SEQ_IDLE;
        end else if (started_d && done_d) begin
          owner_d = OWNER_NONE;
          state_d = SEQ_IDLE;
        end
      end

      // Let a cut frame finish by its last byte or by cca_abort
      SEQ_TAIL: begin
        if (radio_tsch_cca_abort && !started_q) begin
          abort = 1'b1;
          owner_d = OWNER_NONE;
          result = owner_q == OWNER_DESC;
          result_kind = OUTCOME_CCA_BUSY;
          state_d = SEQ_IDLE;
        end else if (started_d && done_d) begin
          owner_d = OWNER_NONE;
          result = owner_q == OWNER_DESC;
          result_kind = tx_seq_status.ar ? OUTCOME_NO_ACK : OUTCOME_SENT;
          state_d = SEQ_IDLE;
        end
      end

      default: state_d = SEQ_IDLE;
    endcase

    // Cut the slot at its end
    // A frame on air finishes in SEQ_TAIL. Anything not yet on air is
    // withdrawn, and an ACK window that has not ended counts as no ACK.
    if (slot_end && (state_q != SEQ_IDLE)) begin
      cut = 1'b1;
      request = 1'b0;
      prepare = 1'b0;
      send = 1'b0;
      corr_start = 1'b0;
      case (state_q)
        SEQ_START: begin
          result  = current_q.frame;
          state_d = SEQ_IDLE;
        end
        SEQ_TX_WAIT: begin
          abort = 1'b1;
          result = 1'b1;
          result_kind = OUTCOME_NOT_SENT;
          state_d = SEQ_IDLE;
        end
        SEQ_TX_SEND, SEQ_ACK_SEND: begin
          if (state_d == SEQ_TX_SEND || state_d == SEQ_ACK_SEND) begin
            state_d = SEQ_TAIL;
          end else if (state_d != SEQ_IDLE) begin
            result = 1'b1;
            result_kind = OUTCOME_NO_ACK;
            state_d = SEQ_IDLE;
          end
        end
        SEQ_TX_END, SEQ_ACK_OPEN, SEQ_ACK_WINDOW: begin
          result = 1'b1;
          result_kind = OUTCOME_NO_ACK;
          state_d = SEQ_IDLE;
        end
        SEQ_ACK_RX: begin
          if (!frame_end) begin
            result = 1'b1;
            result_kind = OUTCOME_NO_ACK;
          end
          state_d = SEQ_IDLE;
        end
        SEQ_ACK_WAIT: begin
          abort   = 1'b1;
          state_d = SEQ_IDLE;
        end
        SEQ_TAIL: ;
        default:  state_d = SEQ_IDLE;
      endcase
    end

    // Start the next slot unless a frame is still on air
    if (new_slot && (state_d != SEQ_TAIL)) begin
      load = 1'b1;
      state_d = SEQ_START;
    end

    // Hold the cell frame's fields until its ACK is sent or dropped
    hold_d = ack_hold && (state_d != SEQ_IDLE) && !load;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= SEQ_IDLE;
      owner_q     <= OWNER_NONE;
      wait_q      <= 1'b0;
      fire_q      <= 1'b0;
      started_q   <= 1'b0;
      done_seen_q <= 1'b0;
      tx_end_q    <= 1'b0;
      hold_q      <= 1'b0;
    end else begin
      state_q <= state_d;
      owner_q <= owner_d;
      if (request) wait_q <= 1'b1;
      else if (slot_seq_fire) wait_q <= 1'b0;
      // Act on a fire in the next cycle, because the slot clock withholds a
      // fire in the cycle of a new request, and a request made from the
      // fire itself would close a loop
      fire_q      <= slot_seq_fire && wait_q;
      started_q   <= !send && (owner_d != OWNER_NONE) && started_d;
      done_seen_q <= !send && (owner_d != OWNER_NONE) && done_d;
      tx_end_q    <= (state_q == SEQ_TX_SEND) && (tx_end_q || fire);
      hold_q      <= hold_d;
    end
  end

  // Keep the SFD time of the cell's frame
  // The register trails the RX parser by a cycle, so at an sfd event it holds
  // the SFD time of that frame even if the next SFD has come. It keeps the
  // low bits only, which is all the instant service compares, and rotates
  // once around while the correction reads it bit by bit.
  cty_gated_reg #(
      .WIDTH(SPAN_W)
  ) u_sfd (
      .clk(clk),
      .rst_n(rst_n),
      .en((state_q == SEQ_RX_CORR) || (!cell_frame && !((state_q == SEQ_RX_WINDOW) && sfd))),
      .d    ((state_q == SEQ_RX_CORR) ? {sfd_q[0], sfd_q[SPAN_W-1:1]} : rx_seq_event.sfd_time[SPAN_W-1:0]),
      .q(sfd_q)
  );

  // Keep the ACK fields that the next frame overwrites in the RX parser
  // The parser holds the PHR length and the rest of the destination while
  // seq_rx_hold is high.
  cty_gated_reg #(
      .WIDTH(1 + DSN_W + SHORT_ADDR_W)
  ) u_ack (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (cell_end),
      .d    ({rx_seq_event.ack.nack, rx_seq_event.ack.dsn, rx_seq_event.ack.dst[SHORT_ADDR_W-1:0]}),
      .q    ({nack_q, ack_dsn_q, ack_dst_q})
  );

  // Hold the plan of the next slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_drop_q  <= 1'b0;
    end else begin
      if (txq_seq_plan_valid) begin
        next_valid_q <= 1'b1;
        next_drop_q  <= stop_event || !(slot_all_state.running || slot_all_state.pending);
      end else if (drop_emit || (load && !next_drop_q)) begin
        next_valid_q <= 1'b0;
        next_drop_q  <= 1'b0;
      end else if (drop_want) begin
        next_drop_q <= 1'b1;
      end
    end
  end

  cty_gated_reg #(
      .WIDTH(PLAN_W + CHANNEL_W)
  ) u_next (
      .clk(clk),
      .rst_n(rst_n),
      .en(txq_seq_plan_valid),
      .d({
        txq_seq_plan.slot_cell.valid,
        txq_seq_plan.slot_cell.slotframe,
        txq_seq_plan.slot_cell.rx,
        txq_seq_plan.slot_cell.shared,
        txq_seq_plan.frame,
        txq_seq_plan.tsu,
        txq_seq_plan.desc,
        txq_seq_plan.slot_cell.channel
      }),
      .q({next_q, next_channel_q})
  );

  // Take the plan at the slot start
  cty_gated_reg #(
      .WIDTH(PLAN_W)
  ) u_current (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load),
      .d    (next_valid_q && !next_drop_q ? next_q : '0),
      .q    (current_q)
  );

  // Count the correction bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_count_q <= '0;
      corr_carry_q <= 1'b0;
      corr_sign_q  <= 1'b0;
      corr_wide_q  <= 1'b0;
    end else if (corr_start) begin
      corr_count_q <= '0;
      corr_carry_q <= 1'b1;
      corr_wide_q  <= 1'b0;
    end else if (state_q == SEQ_RX_CORR) begin
      corr_count_q <= corr_count_q + 1'b1;
      corr_carry_q <= corr_carry;
      if (corr_count_q >= CORR_COUNT_W'(CORR_W))
        corr_wide_q <= corr_wide_q || (corr_bit != corr_low_q[CORR_W-1]);
      if (corr_last) corr_sign_q <= corr_bit;
    end
  end

  cty_gated_reg #(
      .WIDTH(CORR_W)
  ) u_corr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((state_q == SEQ_RX_CORR) && (corr_count_q < CORR_COUNT_W'(CORR_W))),
      .d    ({corr_bit, corr_low_q[CORR_W-1:1]}),
      .q    (corr_low_q)
  );

  // Drive the radio control lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_on_q    <= 1'b0;
      channel_q  <= '0;
      tx_cca_q   <= 1'b0;
      slot_cut_q <= 1'b0;
      cell_q     <= 1'b0;
    end else begin
      rx_on_q <= (state_d == SEQ_ACK_WINDOW) || (state_d == SEQ_ACK_RX) ||
          (state_d == SEQ_RX_WINDOW) || (state_d == SEQ_RX_LIMIT) ||
          (((state_d == SEQ_RX_FRAME) || (state_d == SEQ_RX_CORR) ||
            (state_d == SEQ_RX_ARM)) && !cell_ended);
      if (load && next_valid_q && !next_drop_q && next_q.has_cell) channel_q <= next_channel_q;
      if (prepare) tx_cca_q <= (prepare_source != SOURCE_ACK) && lead_cca;
      slot_cut_q <= cut;
      // Keep the cell of the slot in progress for the RX metadata
      if (load) cell_q <= next_valid_q && !next_drop_q && next_q.has_cell;
      else if (slot_end) cell_q <= 1'b0;
    end
  end

  // Report one outcome per planned host frame
  // A TSU frame gets no outcome and is refused where a host frame would get
  // NOT_SENT. The current slot goes first on the outcome port, so a dropped
  // next plan waits a cycle if both fall in one cycle.
  always_comb begin
    drop_want = next_valid_q && (next_drop_q || stop_event || (new_slot && !load));
    drop_emit = drop_want && (next_q.tsu || !next_q.frame || !result || current_q.tsu);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_q    <= '0;
      tsu_refuse_q <= 1'b0;
    end else begin
      outcome_q.valid <= 1'b0;
      tsu_refuse_q <= (result && current_q.tsu && (result_kind == OUTCOME_NOT_SENT)) ||
          (drop_emit && next_q.frame && next_q.tsu);
      if (result && !current_q.tsu) begin
        outcome_q.valid <= 1'b1;
        outcome_q.tsu <= 1'b0;
        outcome_q.desc <= current_q.desc;
        outcome_q.shared <= current_q.shared;
        outcome_q.kind <= result_kind;
        outcome_q.corr <= result_corr;
      end else if (drop_emit) begin
        outcome_q.valid <= next_q.frame && !next_q.tsu;
        outcome_q.tsu <= 1'b0;
        outcome_q.desc <= next_q.desc;
        outcome_q.shared <= next_q.shared;
        outcome_q.kind <= OUTCOME_NOT_SENT;
        outcome_q.corr <= '0;
      end
    end
  end

  // Form the instant request
  always_comb begin
    seq_slot_instant.valid = request;
    case (request_base)
      BASE_INSTANT: seq_slot_instant.base = slot_seq_instant;
      BASE_SFD: seq_slot_instant.base = {slot_all_state.slot_start[NT_W-1:SPAN_W], sfd_q};
      default: seq_slot_instant.base = slot_all_state.slot_start;
    endcase
    seq_slot_instant.offset = request_offset;
    seq_slot_instant.bytes  = request_bytes;
    seq_slot_instant.lead   = request_lead;
  end

  // Form the TX request
  always_comb begin
    logic [CORR_W-1:0] corr;
    corr = corr_low_q;
    if (corr_wide_q) corr = corr_sign_q ? CORR_CLAMP_LOW : CORR_CLAMP_HIGH;
    seq_tx_req.valid = prepare;
    seq_tx_req.send = send;
    seq_tx_req.source = prepare_source;
    seq_tx_req.desc = current_q.desc;
    seq_tx_req.ack.dsn = ack_dsn_q;
    seq_tx_req.ack.dst_ext = rx_seq_event.ack.dst_ext;
    seq_tx_req.ack.dst = {rx_seq_event.ack.dst[EXT_ADDR_W-1:SHORT_ADDR_W], ack_dst_q};
    seq_tx_req.ack.nack = nack_q;
    seq_tx_req.ack.corr_ticks = {{(NT_W - CORR_W) {corr_sign_q}}, corr};
  end

  // Route the radio strobes to the owner of the TX port
  assign tsch_tsu_tx_start = radio_tsch_tx_start && (owner_q == OWNER_TSU);
  assign tsch_tsu_cca_abort = (radio_tsch_cca_abort && (owner_q == OWNER_TSU)) ||
      txq_seq_tsu_abort || tsu_refuse_q;
  assign seq_tx_abort = abort;

  assign seq_txq_outcome = outcome_q;
  // Scan drives the receiver from the configuration directly
  // A frame still on air after a stop keeps its channel until it is done.
  assign scan_listen = scan_active && (owner_q == OWNER_NONE);
  assign tsch_radio_channel = scan_listen ? regs_seq_cfg.scan_channel : channel_q;
  assign tsch_radio_rx_on = rx_on_q || scan_listen;

  // Record the slot context of a received frame
  assign seq_rx_context.scan = scan_active;
  assign seq_rx_context.slotframe = cell_q && current_q.slotframe;
  assign seq_rx_context.channel = tsch_radio_channel;
  assign seq_rx_hold = ack_hold;
  assign tsch_radio_tx_cca = tx_cca_q;
  assign seq_regs_events.slot_cut = slot_cut_q;

endmodule
