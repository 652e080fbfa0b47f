// SFD stamps and stamp queue

module cty_stamp
  import cty_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       regs_stamp_enable,
    input stamp_cfg_t regs_stamp_cfg,

    input logic               radio_stamp_sfd,
    input logic [PHASE_W-1:0] radio_stamp_phase,
    input logic               radio_stamp_tx_start,
    input logic               radio_stamp_cca_abort,

    input local_t    timebase_stamp_local,
    input air_time_t timebase_stamp_network_time,

    output rx_start_t stamp_rxparse_start,
    input  verdict_t  rxparse_stamp_verdict,
    output sync_rx_t  stamp_flood_sync,

    // The aborted and rejected events are meant for flood, stamp sees the abort itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_state_t txins_stamp_state,
    /* verilator lint_on UNUSEDSIGNAL */
    output tx_stamp_t stamp_txins_event,

    input  logic          regs_stamp_pop,
    output queue_head_t   stamp_regs_head,
    output stamp_events_t stamp_regs_events
);

  localparam int unsigned DELAY_W = CAL_W - PHASE_W;
  localparam int unsigned OFFSET_W = CAL_W + 1;
  localparam int unsigned FRACTION_SHIFT = AIR_FRAC_W - PHASE_W;

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_PENDING,
    ENTRY_READY
  } entry_state_e;

  typedef logic [QUEUE_DEPTH-1:0] entry_mask_t;
  typedef logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] age_matrix_t;

  // Queue entries
  entry_state_e                 entry_state_q     [QUEUE_DEPTH];
  logic                         entry_tx_q        [QUEUE_DEPTH];
  logic          [   TAG_W-1:0] entry_tag_q       [QUEUE_DEPTH];
  stamp_t                       entry_stamp_q     [QUEUE_DEPTH];

  // older_q[i][j], kept for i < j only, is set when entry i was allocated before entry j
  age_matrix_t                  older_q;

  entry_mask_t                  free_mask;
  entry_mask_t                  pending_mask;
  entry_mask_t                  ready_mask;
  entry_mask_t                  pending_tx_mask;
  entry_mask_t                  head_select;
  entry_mask_t                  pop_select;
  entry_mask_t                  verdict_hit;
  entry_mask_t                  available;
  entry_mask_t                  ready_left;
  entry_mask_t                  tx_available;
  entry_mask_t                  tx_ready_left;
  entry_mask_t                  rx_select;
  entry_mask_t                  tx_select;
  entry_mask_t                  becomes_ready;
  entry_mask_t                  becomes_free;
  entry_mask_t                  stamp_write;

  // RX capture
  logic          [   TAG_W-1:0] rx_tag_q;
  rx_start_t                    start_q;
  logic                         rx_take;
  logic          [OFFSET_W-1:0] rx_offset_d;
  logic          [OFFSET_W-1:0] rx_offset_q;
  entry_mask_t                  rx_write_select_q;
  logic                         rx_write;

  // TX capture
  logic                         tx_started_q;
  logic                         tx_captured_q;
  logic                         tx_waiting_q;
  logic                         tx_deferred_q;
  logic          [ DELAY_W-1:0] tx_count_q;
  logic          [ DELAY_W-1:0] tx_count_d;
  logic                         tx_count_load;
  logic                         tx_take;
  logic                         tx_allocate;
  logic                         abort_take;
  logic                         capture;
  logic                         tx_write;
  logic          [ DELAY_W-1:0] tx_delay;

  // Shared stamp adder
  logic          [ STAMP_W-1:0] stamp_base;
  logic          [ STAMP_W-1:0] stamp_operand;
  stamp_t                       write_stamp;
  stamp_t                       verdict_stamp;

  // Verdict and flood hand-over
  logic                         verdict_take;
  logic                         sync_valid_q;
  logic                         sync_found_q;
  stamp_t                       sync_stamp_q;

  // Events
  logic                         rx_overwrite;
  logic                         tx_overwrite;
  logic                         radio_error;
  stamp_events_t                events_q;

  // Pick the oldest entry of a mask
  function automatic entry_mask_t oldest_of(entry_mask_t mask, age_matrix_t older);
    entry_mask_t oldest;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      oldest[i] = mask[i];
      for (int unsigned j = 0; j < QUEUE_DEPTH; j++) begin
        if (j < i && mask[j] && older[j][i]) oldest[i] = 1'b0;
        if (j > i && mask[j] && !older[i][j]) oldest[i] = 1'b0;
      end
    end
    return oldest;
  endfunction

  // Pick the lowest entry of a mask
  function automatic entry_mask_t lowest_of(entry_mask_t mask);
    entry_mask_t lowest;
    logic        taken;
    taken = 1'b0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      lowest[i] = mask[i] && !taken;
      taken = taken || mask[i];
    end
    return lowest;
  endfunction

  // Decode entry states
  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      free_mask[i] = entry_state_q[i] == ENTRY_FREE;
      pending_mask[i] = entry_state_q[i] == ENTRY_PENDING;
      ready_mask[i] = entry_state_q[i] == ENTRY_READY;
      pending_tx_mask[i] = pending_mask[i] && entry_tx_q[i];
    end
  end

  // Sum the RX offset L_rx + 64 + p in the SFD cycle
  assign rx_offset_d = OFFSET_W'(ripple_add(
      AIR_TIME_W'(regs_stamp_cfg.rx_latency), AIR_TIME_W'({1'b1, radio_stamp_phase}), 1'b0
  ));

  // Compute the stamp to write
  // The RX stamp is written in the cycle after the SFD, so the local counter
  // has moved on by one tick and the offset holds 64 more than the phase. The
  // TX stamp is written in the capture cycle, where the local counter has
  // reached the whole ticks of the latency, so only the fraction is added. An
  // RX write in that cycle takes the adder, and the TX write then waits with
  // the tick taken back by the negative count of cycles waited.
  always_comb begin
    stamp_base = {timebase_stamp_local, PHASE_W'(0)};
    if (rx_write) begin
      stamp_operand = {{(STAMP_W - OFFSET_W) {1'b1}}, ~rx_offset_q};
    end else begin
      stamp_operand = {
        LOCAL_W'($signed(tx_deferred_q ? tx_count_q : '0)), regs_stamp_cfg.tx_latency[PHASE_W-1:0]
      };
    end
    write_stamp =
        STAMP_W'(ripple_add(AIR_TIME_W'(stamp_base), AIR_TIME_W'(stamp_operand), rx_write));

    tx_delay = regs_stamp_cfg.tx_latency[CAL_W-1:PHASE_W];
  end

  // Accept radio strobes
  // A cca_abort is taken up to and including the capture cycle and wins
  // over a tx_start in the same cycle.
  always_comb begin
    rx_take = radio_stamp_sfd && regs_stamp_enable;
    rx_write = start_q.valid;
    abort_take = radio_stamp_cca_abort && txins_stamp_state.active && !tx_captured_q;
    tx_take = radio_stamp_tx_start && txins_stamp_state.active && !tx_started_q && !abort_take;
    tx_allocate = tx_take && regs_stamp_enable;
    capture = (tx_take && (tx_delay == '0)) || (tx_waiting_q && (tx_count_q == '0));
    tx_write = ((capture && !abort_take) || tx_deferred_q) && !rx_write;
    radio_error = (radio_stamp_tx_start && !(txins_stamp_state.active && !tx_started_q)) ||
        (radio_stamp_cca_abort && !abort_take);
  end

  // Look up the verdict by tag
  always_comb begin
    verdict_take = rxparse_stamp_verdict.valid && regs_stamp_enable;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      verdict_hit[i] = pending_mask[i] && !entry_tx_q[i] &&
          (entry_tag_q[i] == rxparse_stamp_verdict.tag);
    end
  end

  // Settle the frame outcomes of this cycle
  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      becomes_ready[i] = (verdict_take && rxparse_stamp_verdict.fcs_ok && verdict_hit[i]) ||
          (txins_stamp_state.done && pending_tx_mask[i]);
      becomes_free[i] = (verdict_take && !rxparse_stamp_verdict.fcs_ok && verdict_hit[i]) ||
          (abort_take && pending_tx_mask[i]);
    end
  end

  // Allocate after the pop and the outcomes of this cycle, RX first
  always_comb begin
    head_select = oldest_of(ready_mask, older_q);
    pop_select  = regs_stamp_pop ? head_select : '0;
    available   = free_mask | pop_select | becomes_free;
    ready_left  = (ready_mask & ~pop_select) | becomes_ready;

    rx_select   = '0;
    if (rx_take)
      rx_select = (available != '0) ? lowest_of(available) : oldest_of(ready_left, older_q);
    rx_overwrite = rx_take && (available == '0);

    tx_available = available & ~rx_select;
    tx_ready_left = ready_left & ~rx_select;
    tx_select = '0;
    if (tx_allocate)
      tx_select = (tx_available != '0) ? lowest_of(
        tx_available
      ) : oldest_of(
        tx_ready_left, older_q
      );
    tx_overwrite = tx_allocate && (tx_available == '0);

    stamp_write  = rx_write_select_q | (tx_write ? (tx_select | pending_tx_mask) : '0);
  end

  // Update entry states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) entry_state_q[i] <= ENTRY_FREE;
    end else begin
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (!regs_stamp_enable) entry_state_q[i] <= ENTRY_FREE;
        else if (rx_select[i] || tx_select[i]) entry_state_q[i] <= ENTRY_PENDING;
        else if (becomes_ready[i]) entry_state_q[i] <= ENTRY_READY;
        else if (pop_select[i] || becomes_free[i]) entry_state_q[i] <= ENTRY_FREE;
      end
    end
  end

  // Write allocated entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        entry_tx_q[i]  <= 1'b0;
        entry_tag_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (rx_select[i] || tx_select[i]) begin
          entry_tx_q[i]  <= tx_select[i];
          entry_tag_q[i] <= tx_select[i] ? '0 : rx_tag_q;
        end
      end
    end
  end

  // Write the RX stamp after allocation and the TX stamp at capture
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_stamp
    cty_gated_reg #(
        .WIDTH(STAMP_W)
    ) u_stamp (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (stamp_write[i]),
        .d    (write_stamp),
        .q    (entry_stamp_q[i])
    );
  end

  // Age a new entry behind every other, RX ahead of TX
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        for (int unsigned j = i + 1; j < QUEUE_DEPTH; j++) begin
          if (rx_select[i] && tx_select[j]) older_q[i][j] <= 1'b1;
          else if (tx_select[i] && rx_select[j]) older_q[i][j] <= 1'b0;
          else if (rx_select[j] || tx_select[j]) older_q[i][j] <= 1'b1;
          else if (rx_select[i] || tx_select[i]) older_q[i][j] <= 1'b0;
        end
      end
    end
  end

  // Tag the frame and start the parser
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_tag_q <= '0;
      start_q  <= '0;
    end else begin
      start_q.valid <= rx_take;
      start_q.tag   <= rx_tag_q;
      if (rx_take) rx_tag_q <= TAG_W'(ripple_add(AIR_TIME_W'(rx_tag_q), '0, 1'b1));
    end
  end

  // Hold the offset and the entry for the RX write
  cty_gated_reg #(
      .WIDTH(OFFSET_W)
  ) u_rx_offset (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (rx_take),
      .d    (rx_offset_d),
      .q    (rx_offset_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_write_select_q <= '0;
    end else begin
      rx_write_select_q <= rx_select;
    end
  end

  // Count down to zero in the capture cycle, then below zero while the write waits
  assign tx_count_d = DELAY_W'(ripple_add(AIR_TIME_W'(tx_take ? tx_delay : tx_count_q), '1, 1'b0));
  assign tx_count_load = tx_take || tx_waiting_q || tx_deferred_q;

  cty_gated_reg #(
      .WIDTH(DELAY_W)
  ) u_tx_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (tx_count_load),
      .d    (tx_count_d),
      .q    (tx_count_q)
  );

  // Track the TX attempt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_started_q  <= 1'b0;
      tx_captured_q <= 1'b0;
      tx_waiting_q  <= 1'b0;
      tx_deferred_q <= 1'b0;
    end else begin
      tx_deferred_q <= ((capture && !abort_take) || tx_deferred_q) && rx_write;
      if (!txins_stamp_state.active || abort_take) begin
        tx_started_q  <= 1'b0;
        tx_captured_q <= 1'b0;
        tx_waiting_q  <= 1'b0;
      end else begin
        if (tx_take) tx_started_q <= 1'b1;
        if (capture) tx_captured_q <= 1'b1;
        if (tx_take) tx_waiting_q <= tx_delay != '0;
        else if (capture) tx_waiting_q <= 1'b0;
      end
    end
  end

  // Hand the TX network time with the latency fraction to txins
  // txins latches it in the capture cycle and sends it from the next.
  always_comb begin
    stamp_txins_event.time_valid = capture && !abort_take;
    stamp_txins_event.time_field = ripple_add(
      timebase_stamp_network_time,
      AIR_TIME_W'({
        regs_stamp_cfg.tx_latency[PHASE_W-1:0], FRACTION_SHIFT'(0)
      }),
      1'b0
    );
    stamp_txins_event.abort = abort_take;
  end

  // Hand a good sync frame and its stamp to flood
  // The stamp is taken with the verdict because an allocation in the same
  // cycle may overwrite the entry. The fields come straight from rxparse,
  // which holds them until the next frame's first PSDU byte.
  always_comb begin
    verdict_stamp = '0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      verdict_stamp = verdict_stamp | ({STAMP_W{verdict_hit[i]}} & entry_stamp_q[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_valid_q <= 1'b0;
      sync_found_q <= 1'b0;
      sync_stamp_q <= '0;
    end else begin
      sync_valid_q <= verdict_take && rxparse_stamp_verdict.fcs_ok && rxparse_stamp_verdict.is_sync;
      sync_found_q <= verdict_hit != '0;
      sync_stamp_q <= verdict_stamp;
    end
  end

  always_comb begin
    stamp_flood_sync.valid = sync_valid_q;
    stamp_flood_sync.stamp_found = sync_found_q;
    stamp_flood_sync.stamp = sync_stamp_q;
    stamp_flood_sync.fields = rxparse_stamp_verdict.fields;
  end

  // Register the events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q.entry_ready <= becomes_ready != '0;
      events_q.overflow <= rx_overwrite || tx_overwrite;
      events_q.fcs_error <= verdict_take && !rxparse_stamp_verdict.fcs_ok;
      events_q.radio_error <= radio_error;
    end
  end

  // Present the head
  always_comb begin
    stamp_regs_head = '0;
    stamp_regs_head.valid = head_select != '0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      stamp_regs_head.is_tx = stamp_regs_head.is_tx | (head_select[i] & entry_tx_q[i]);
      stamp_regs_head.tag = stamp_regs_head.tag | ({TAG_W{head_select[i]}} & entry_tag_q[i]);
      stamp_regs_head.stamp = stamp_regs_head.stamp |
          ({STAMP_W{head_select[i]}} & entry_stamp_q[i]);
    end
  end

  assign stamp_rxparse_start = start_q;
  assign stamp_regs_events   = events_q;

endmodule
