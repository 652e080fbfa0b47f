// Stamp queue formal harness

module cty_stamp_formal
  import cty_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       regs_enable,
    input stamp_cfg_t regs_stamp_cfg,
    input template_t  regs_template,

    input logic               radio_sfd,
    input logic [PHASE_W-1:0] radio_phase,
    input logic               radio_rx_valid,
    input logic               radio_rx_phr,
    input logic [ BYTE_W-1:0] radio_rx_data,
    input logic               radio_tx_start,
    input logic               radio_cca_abort,

    input local_t    timebase_local,
    input air_time_t timebase_network_time,
    input tx_state_t txins_state,
    input logic      regs_stamp_pop
);

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_PENDING,
    ENTRY_READY
  } model_state_e;

  typedef logic [QUEUE_DEPTH-1:0] mask_t;

  rx_start_t     stamp_rxparse_start;
  verdict_t      rxparse_stamp_verdict;
  sync_rx_t      stamp_flood_sync;
  tx_stamp_t     stamp_txins_event;
  queue_head_t   stamp_regs_head;
  stamp_events_t stamp_regs_events;

  cty_stamp u_stamp (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_stamp_enable          (regs_enable),
      .regs_stamp_cfg             (regs_stamp_cfg),
      .radio_stamp_sfd            (radio_sfd),
      .radio_stamp_phase          (radio_phase),
      .radio_stamp_tx_start       (radio_tx_start),
      .radio_stamp_cca_abort      (radio_cca_abort),
      .timebase_stamp_local       (timebase_local),
      .timebase_stamp_network_time(timebase_network_time),
      .stamp_rxparse_start        (stamp_rxparse_start),
      .rxparse_stamp_verdict      (rxparse_stamp_verdict),
      .stamp_flood_sync           (stamp_flood_sync),
      .txins_stamp_state          (txins_state),
      .stamp_txins_event          (stamp_txins_event),
      .regs_stamp_pop             (regs_stamp_pop),
      .stamp_regs_head            (stamp_regs_head),
      .stamp_regs_events          (stamp_regs_events)
  );

  cty_rxparse u_rxparse (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_rxparse_enable  (regs_enable),
      .regs_rxparse_template(regs_template),
      .radio_rxparse_valid  (radio_rx_valid),
      .radio_rxparse_phr    (radio_rx_phr),
      .radio_rxparse_data   (radio_rx_data),
      .stamp_rxparse_start  (stamp_rxparse_start),
      .rxparse_stamp_verdict(rxparse_stamp_verdict)
  );

  logic                     init_q = 1'b1;
  logic                     captured_q;
  logic         [      3:0] sent_q;
  logic                     active_q;
  logic                     started_q;
  logic                     ended_q;
  logic                     sfd_q;
  logic                     regs_enable_q;

  // Queue events as the unit takes them
  logic                     rx_take;
  logic                     tx_allocate;
  logic                     abort_take;
  logic                     verdict_take;
  mask_t                    rx_select;
  mask_t                    tx_select;

  // Reference queue
  model_state_e             model_state_q    [QUEUE_DEPTH];
  logic                     model_tx_q       [QUEUE_DEPTH];
  logic         [TAG_W-1:0] model_tag_q      [QUEUE_DEPTH];
  logic         [TAG_W-1:0] model_count_q;
  logic                     model_written_q  [QUEUE_DEPTH];
  mask_t                    model_older_q    [QUEUE_DEPTH];
  mask_t                    model_ready;
  mask_t                    model_head;
  mask_t                    model_hit;
  mask_t                    model_available;
  mask_t                    model_ready_left;
  mask_t                    model_rx_oldest;
  mask_t                    model_tx_oldest;
  mask_t                    parse_entry;
  mask_t                    start_entry;
  logic                     parse_busy;

  assign parse_busy   = (u_rxparse.state_q != 0) || u_rxparse.verdict_q;
  assign rx_take      = u_stamp.rx_take;
  assign tx_allocate  = u_stamp.tx_allocate;
  assign abort_take   = u_stamp.abort_take;
  assign verdict_take = u_stamp.verdict_take;
  assign rx_select    = u_stamp.rx_select;
  assign tx_select    = u_stamp.tx_select;

  // Test for exactly one set bit
  function automatic logic one_hot(mask_t mask);
    return (mask != '0) && ((mask & (mask - 1'b1)) == '0);
  endfunction

  // Pick the oldest entry of a mask by allocation order
  function automatic mask_t oldest(mask_t mask, mask_t older[QUEUE_DEPTH]);
    mask_t result;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      result[i] = mask[i];
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (j != i && mask[j] && older[j][i]) result[i] = 1'b0;
      end
    end
    return result;
  endfunction

  // Apply the pop, then the frame outcomes, as the specification orders them
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      model_ready[i] = model_state_q[i] == ENTRY_READY;
      model_hit[i] = verdict_take && (model_state_q[i] == ENTRY_PENDING) && !model_tx_q[i] &&
          (model_tag_q[i] == rxparse_stamp_verdict.tag);
    end
    model_head = oldest(model_ready, model_older_q);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      model_available[i] = (model_state_q[i] == ENTRY_FREE) ||
          (regs_stamp_pop && model_head[i]) || (model_hit[i] && !rxparse_stamp_verdict.fcs_ok) ||
          (abort_take && (model_state_q[i] == ENTRY_PENDING) && model_tx_q[i]);
      model_ready_left[i] = (model_ready[i] && !(regs_stamp_pop && model_head[i])) ||
          (model_hit[i] && rxparse_stamp_verdict.fcs_ok) ||
          (txins_state.done && (model_state_q[i] == ENTRY_PENDING) && model_tx_q[i]);
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      parse_entry[i] = (model_state_q[i] == ENTRY_PENDING) && !model_tx_q[i] &&
          (model_tag_q[i] == u_rxparse.tag_q);
      start_entry[i] = (model_state_q[i] == ENTRY_PENDING) && !model_tx_q[i] &&
          (model_tag_q[i] == stamp_rxparse_start.tag);
    end
    model_rx_oldest = oldest(model_ready_left, model_older_q);
    model_tx_oldest = oldest(model_ready_left & ~rx_select, model_older_q);
  end

  // Follow the reference queue, taking the free entry that the unit chose
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        model_state_q[i]   <= ENTRY_FREE;
        model_tx_q[i]      <= 1'b0;
        model_tag_q[i]     <= '0;
        model_written_q[i] <= 1'b0;
        model_older_q[i]   <= '0;
      end
    end else begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (!regs_enable) begin
          model_state_q[i] <= ENTRY_FREE;
        end else if (rx_select[i] || tx_select[i]) begin
          model_state_q[i]   <= ENTRY_PENDING;
          model_tx_q[i]      <= tx_select[i];
          model_tag_q[i]     <= tx_select[i] ? '0 : model_count_q;
          model_written_q[i] <= 1'b0;
          for (int j = 0; j < QUEUE_DEPTH; j++) begin
            if (j != i) begin
              model_older_q[i][j] <= rx_select[i] && tx_select[j];
              model_older_q[j][i] <= !(rx_select[i] && tx_select[j]);
            end
          end
        end else if (model_ready_left[i]) begin
          model_state_q[i] <= ENTRY_READY;
        end else if (model_available[i]) begin
          model_state_q[i] <= ENTRY_FREE;
        end
        if (u_stamp.stamp_write[i]) model_written_q[i] <= 1'b1;
      end
    end
  end

  // Tag every RX SFD taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_count_q <= '0;
    else if (rx_take) model_count_q <= model_count_q + 1'b1;
  end

  // Count the bytes from the time field to the FCS that follow the TX time
  localparam int unsigned TAIL_BYTES = (AIR_TIME_W + CORR_W) / BYTE_W + FCS_BYTES;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured_q <= 1'b0;
      sent_q     <= '0;
    end else if (!txins_state.active || abort_take) begin
      captured_q <= 1'b0;
      sent_q     <= '0;
    end else if (stamp_txins_event.time_valid) begin
      captured_q <= 1'b1;
      sent_q     <= '0;
    end else if (captured_q && (sent_q != '1)) begin
      sent_q <= sent_q + 1'b1;
    end
  end

  // Remember whether the attempt was started and how it ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      started_q     <= 1'b0;
      ended_q       <= 1'b0;
      sfd_q         <= 1'b0;
      regs_enable_q <= 1'b0;
    end else begin
      active_q      <= txins_state.active;
      started_q     <= txins_state.active && !abort_take && (started_q || u_stamp.tx_take);
      ended_q       <= txins_state.done || abort_take;
      sfd_q         <= radio_sfd;
      regs_enable_q <= regs_enable;
    end
  end

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // Start in reset and end a TX frame only after its time was sent
  always_comb begin
    if (init_q) assume (!rst_n);

    // Keep RX SFDs two cycles apart. The interface allows them back to back,
    // and then a TX stamp whose write keeps waiting can be lost.
    if (sfd_q) assume (!radio_sfd);
    if (active_q && !txins_state.active) assume (ended_q || !started_q);
    if (txins_state.done)
      assume (txins_state.active && captured_q && (sent_q >= 4'(TAIL_BYTES - 1)));
  end

  // Check the queue against the reference
  always_comb begin
    if (rst_n && !init_q) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        assert (2'(u_stamp.entry_state_q[i]) == 2'(model_state_q[i]));
        if (model_state_q[i] != ENTRY_FREE) begin
          assert (u_stamp.entry_tx_q[i] == model_tx_q[i]);
          assert (u_stamp.entry_tag_q[i] == model_tag_q[i]);
        end
        if (u_stamp.stamp_write[i]) assert ((model_state_q[i] == ENTRY_PENDING) || tx_select[i]);
        if (model_state_q[i] == ENTRY_READY) assert (model_written_q[i]);
      end
      if (verdict_take) assert (one_hot(model_hit));
      assert (u_stamp.head_select == model_head);
      if (rx_take) begin
        assert (one_hot(rx_select));
        if (model_available != '0)
          assert ((rx_select & ~model_available) == '0);
          else assert (rx_select == model_rx_oldest);
      end
      if (tx_allocate) begin
        assert (one_hot(tx_select));
        if ((model_available & ~rx_select) != '0)
          assert ((tx_select & ~(model_available & ~rx_select)) == '0);
          else assert (tx_select == model_tx_oldest);
      end
    end
  end

  // Hold the invariants that make the check inductive
  always_comb begin
    if (rst_n && !init_q) begin
      assert (u_stamp.rx_tag_q == model_count_q);
      assert (started_q == u_stamp.tx_started_q);
      if (captured_q) assert (u_stamp.tx_captured_q);
      if (u_stamp.tx_captured_q) assert (u_stamp.tx_started_q && captured_q);
      if (u_stamp.tx_waiting_q) assert (u_stamp.tx_started_q && !u_stamp.tx_captured_q);
      if (u_stamp.tx_deferred_q) assert (sent_q == '0);
      if (stamp_rxparse_start.valid) begin
        assert (sfd_q);
        assert (stamp_rxparse_start.tag == model_count_q - 1'b1);
        assert (one_hot(start_entry));
      end
      if (parse_busy) begin
        assert (u_rxparse.tag_q == model_count_q - (stamp_rxparse_start.valid ? 2'd2 : 2'd1));
        assert (one_hot(parse_entry));
      end
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        assert (2'(model_state_q[i]) != 2'd3);
        if ((model_state_q[i] == ENTRY_PENDING) && !model_tx_q[i]) begin
          assert ((stamp_rxparse_start.valid && start_entry[i]) || (parse_busy && parse_entry[i]));
          assert (model_written_q[i] != u_stamp.rx_write_select_q[i]);
        end
        if (u_stamp.rx_write_select_q[i] && regs_enable_q)
          assert ((model_state_q[i] == ENTRY_PENDING) && !model_tx_q[i]);
        if ((model_state_q[i] == ENTRY_PENDING) && model_tx_q[i]) begin
          assert (u_stamp.tx_started_q && txins_state.active);
          assert (model_written_q[i] == (u_stamp.tx_captured_q && !u_stamp.tx_deferred_q));
        end
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          if ((j != i) && (model_state_q[i] == ENTRY_PENDING) &&
              (model_state_q[j] == ENTRY_PENDING) && (model_tx_q[i] == model_tx_q[j]))
            assert (!model_tx_q[i] && (model_tag_q[i] != model_tag_q[j]));
          if ((j != i) && (model_state_q[i] != ENTRY_FREE) && (model_state_q[j] != ENTRY_FREE)) begin
            assert (model_older_q[i][j] != model_older_q[j][i]);
            if (i < j) assert (u_stamp.older_q[i][j] == model_older_q[i][j]);
          end
          for (int k = 0; k < QUEUE_DEPTH; k++) begin
            if ((i != j) && (j != k) && (i != k) && (model_state_q[i] != ENTRY_FREE) &&
                (model_state_q[j] != ENTRY_FREE) && (model_state_q[k] != ENTRY_FREE) &&
                model_older_q[i][j] && model_older_q[j][k])
              assert (model_older_q[i][k]);
          end
        end
      end
    end
  end

endmodule
