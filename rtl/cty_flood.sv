// Clarity-TSU flood protocol

module cty_flood
  import cty_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic       regs_flood_enable,
    input flood_cfg_t regs_flood_cfg,

    // Received syncs and regression points
    input  sync_rx_t               stamp_flood_sync,
    output logic     [EPOCH_W-1:0] flood_all_epoch,
    output logic                   flood_timebase_root,
    output logic                   flood_timebase_new_epoch,
    output point_t                 flood_regress_point,

    // Fit outcomes and timebase state
    // The regression only drops, the timebase only applies, and lock alone
    // never gates a relay, so those bits are left unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input fit_event_t  regress_flood_fit,
    input fit_event_t  timebase_flood_fit,
    input sync_state_t timebase_flood_state,
    /* verilator lint_on UNUSEDSIGNAL */

    // TX request
    output logic      flood_txins_req_valid,
    output tx_req_t   flood_txins_req,
    input  logic      txins_flood_req_ready,
    // The frame end events alone track the frame, so active is left unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_state_t txins_flood_state,
    /* verilator lint_on UNUSEDSIGNAL */

    // Status and events
    output flood_status_t flood_regs_status,
    output flood_events_t flood_regs_events
);

  localparam int unsigned LFSR_W = 16;
  localparam int unsigned SLOT_W = (1 << BACKOFF_EXP_W) - 1;
  localparam int unsigned ACCEPT_W = 4;
  localparam int unsigned START_STEPS = 34;
  localparam int unsigned START_W = $clog2(START_STEPS + 1);
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 16'hB400;
  localparam int unsigned PARENT_W = NODE_ID_W + HOP_W;
  localparam int unsigned LAST_W = HOP_W + CORR_W;
  localparam int unsigned RELAY_W = NODE_ID_W + SEQ_W;
  localparam int unsigned REFUSAL_W = 2;

  // Compare by a ripple borrow, which maps to fewer cells than the carry
  // lookahead that synthesis builds for a relational operator.
  function automatic logic below(logic [TIMER_W-1:0] a, logic [TIMER_W-1:0] b);
    logic borrow;
    borrow = 1'b0;
    for (int unsigned i = 0; i < TIMER_W; i++) begin
      borrow = (!a[i] && b[i]) || (!(a[i] ^ b[i]) && borrow);
    end
    return borrow;
  endfunction

  // Test a sequence for newer than another in serial arithmetic
  function automatic logic newer(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic borrow;
    borrow = below(TIMER_W'(a[SEQ_W-2:0]), TIMER_W'(b[SEQ_W-2:0]));
    return (a != b) && !(a[SEQ_W-1] ^ b[SEQ_W-1] ^ borrow);
  endfunction

  // State registers
  logic                                 enable_q;
  role_e                                role_q;
  role_e                                role_d;
  logic          [       NODE_ID_W-1:0] root_id_q;
  logic          [       NODE_ID_W-1:0] root_id_d;
  logic          [           SEQ_W-1:0] seq_q;
  logic          [           SEQ_W-1:0] seq_d;
  logic          [           SEQ_W-1:0] sent_seq_q;
  logic          [       NODE_ID_W-1:0] parent_q;
  logic          [           HOP_W-1:0] parent_hop_q;
  logic          [         EPOCH_W-1:0] epoch_q;
  logic                                 new_epoch_q;
  logic          [      POINT_ID_W-1:0] point_id_q;
  logic          [        ACCEPT_W-1:0] accepted_q;
  logic          [           HOP_W-1:0] last_hop_q;
  corr_t                                last_corr_q;
  logic          [         TIMER_W-1:0] timer_q;
  logic          [         TIMER_W-1:0] timer_d;
  logic          [TIMER_UNIT_SHIFT-1:0] prescale_q;
  logic          [         START_W-1:0] start_q;
  logic          [          LFSR_W-1:0] lfsr_q;
  logic          [          LFSR_W-1:0] lfsr_d;

  // Last committed relay
  logic                                 relay_known_q;
  logic          [       NODE_ID_W-1:0] relay_root_q;
  logic          [           SEQ_W-1:0] relay_seq_q;
  logic          [       REFUSAL_W-1:0] refusals_q;

  // Point register
  logic                                 point_valid_q;
  stamp_t                               point_x_q;

  // Send slot
  logic                                 slot_valid_q;
  logic                                 slot_valid_d;
  logic                                 slot_fit_q;
  logic                                 flight_q;
  logic                                 retry_ok_q;
  logic                                 raised_q;
  logic          [         RETRY_W-1:0] retries_q;
  logic          [          SLOT_W-1:0] backoff_slots_q;
  logic          [          SLOT_W-1:0] backoff_slots_d;
  logic          [  BACKOFF_UNIT_W-1:0] backoff_unit_q;
  logic          [  BACKOFF_UNIT_W-1:0] backoff_unit_d;

  flood_events_t                        events_d;
  flood_events_t                        events_q;

  // Enable edges and start-up
  // The LFSR steps through the start-up so that the first stagger depends on
  // every bit of the node ID, and no sync is taken until it ends.
  logic                                 enable_rise;
  logic                                 enable_fall;
  logic                                 starting;
  logic                                 start_last;

  assign enable_rise = regs_flood_enable && !enable_q;
  assign enable_fall = !regs_flood_enable && enable_q;
  assign starting = start_q != '0;
  assign start_last = start_q == START_W'(1);

  // Timer thresholds
  logic               unit_boundary;
  logic [TIMER_W-1:0] timer_limit;
  logic               timer_due;
  logic               parent_stale;

  assign unit_boundary = &prescale_q;
  assign timer_limit = (role_q == ROLE_ROOT) ? regs_flood_cfg.sync_period : regs_flood_cfg.root_timeout;
  assign timer_due = !below(timer_q, timer_limit);
  // Halve the timer rather than double the period, so that no adder is needed
  // and a period of 2^23 units or more never makes the parent stale.
  assign parent_stale = !below({1'b0, timer_q[TIMER_W-1:1]}, regs_flood_cfg.sync_period);

  // Compare the received sync
  // A sync that meets an offered request that is not taken is ignored, because
  // the request is formed from the state that the sync would change. In
  // cty_tsu the TX unit is always ready when a request is offered.
  logic                   slot_hold;
  sync_fields_t           sync_fields;
  logic                   sync_in;
  logic                   root_own;
  logic                   root_lower;
  logic                   root_same;
  logic                   seq_newer;
  logic                   seq_same;
  logic                   from_parent;
  logic                   hop_not_worse;
  logic                   hop_better;
  logic         [HOP_W:0] relay_hop;
  logic                   relay_repeat;
  logic                   relay_allowed;

  assign sync_fields = stamp_flood_sync.fields;
  assign sync_in = stamp_flood_sync.valid && regs_flood_enable && enable_q && !starting
      && !slot_hold && (sync_fields.hop < regs_flood_cfg.hop_limit);
  assign root_own = sync_fields.root == regs_flood_cfg.node_id;
  assign root_lower = below(TIMER_W'(sync_fields.root), TIMER_W'(root_id_q));
  assign root_same = sync_fields.root == root_id_q;
  assign seq_newer = newer(sync_fields.seq, seq_q);
  assign seq_same = sync_fields.seq == seq_q;
  assign from_parent = sync_fields.src == parent_q;
  assign hop_better = below(TIMER_W'(sync_fields.hop), TIMER_W'(parent_hop_q));
  assign hop_not_worse = hop_better || (sync_fields.hop == parent_hop_q);
  // A taken sync has its hop below the limit, so equality ends the relay
  assign relay_hop = {1'b0, sync_fields.hop} + 1'b1;
  // Refuse every sequence of the remembered root that is not newer, so a late
  // copy is not relayed twice however long it was delayed.
  assign relay_repeat = relay_known_q && (sync_fields.root == relay_root_q) && !newer(
      sync_fields.seq, relay_seq_q
  );
  assign relay_allowed = (relay_hop != {1'b0, regs_flood_cfg.hop_limit}) && !relay_repeat;

  // Classify the received sync
  logic sync_adopt;
  logic sync_accept;
  logic sync_drop;
  logic sync_switch;
  logic sync_take;

  always_comb begin
    sync_adopt  = 1'b0;
    sync_accept = 1'b0;
    sync_drop   = 1'b0;
    sync_switch = 1'b0;
    if (sync_in) begin
      if (!stamp_flood_sync.stamp_found || root_own) begin
        sync_drop = 1'b1;
      end else if (role_q == ROLE_UNSYNCED || root_lower) begin
        sync_adopt = 1'b1;
      end else if (role_q == ROLE_ROOT || !root_same) begin
        sync_drop = 1'b1;
      end else if (seq_newer) begin
        sync_accept = from_parent || hop_not_worse || parent_stale;
      end else if (seq_same) begin
        sync_switch = hop_better;
      end else begin
        sync_drop = 1'b1;
      end
    end
  end

  assign sync_take = sync_adopt || sync_accept;

  // Offer the request
  logic request_taken;
  logic backoff_expired;
  logic release_ok;

  assign backoff_expired = backoff_slots_q == '0;
  assign release_ok = backoff_expired && slot_fit_q
      && (role_q == ROLE_ROOT || timebase_flood_state.in_sync);
  assign flood_txins_req_valid = slot_valid_q && !flight_q && (raised_q || release_ok);

  // Form the request from the state of the newest accepted sync. Every change
  // of that state replaces or drops the slot, so the request and its retries
  // keep their contents.
  always_comb begin
    if (role_q == ROLE_ROOT) begin
      flood_txins_req.root = regs_flood_cfg.node_id;
      flood_txins_req.hop  = '0;
      flood_txins_req.corr = '0;
    end else begin
      flood_txins_req.root = root_id_q;
      flood_txins_req.hop  = last_hop_q + 1'b1;
      flood_txins_req.corr = last_corr_q;
    end
    flood_txins_req.seq = seq_q;
  end
  assign slot_hold = flood_txins_req_valid && !txins_flood_req_ready;
  assign request_taken = flood_txins_req_valid && txins_flood_req_ready;

  // Role changes
  logic             promote_ready;
  logic [SEQ_W-1:0] seq_base;
  logic [SEQ_W-1:0] seq_next;
  logic             epoch_step;
  logic             timer_restart;
  logic             stagger_load;
  logic             root_sync;

  assign promote_ready = regs_flood_cfg.root_eligible && timebase_flood_state.in_sync && below(
      TIMER_W'(regs_flood_cfg.node_id), TIMER_W'(root_id_q)
  ) && accepted_q[ACCEPT_W-1];

  // Continue from the newer of the accepted and the own root sequence
  assign seq_base = newer(sent_seq_q, seq_q) ? sent_seq_q : seq_q;
  assign seq_next = seq_base + 1'b1;

  always_comb begin
    role_d        = role_q;
    epoch_step    = 1'b0;
    timer_restart = 1'b0;
    stagger_load  = 1'b0;
    root_sync     = 1'b0;

    if (enable_fall) begin
      role_d     = ROLE_UNSYNCED;
      epoch_step = 1'b1;
    end else if (enable_rise || starting) begin
      // Hold the timer at zero until the start-up ends
      timer_restart = 1'b1;
      stagger_load  = start_last;
    end else if (sync_take) begin
      role_d        = ROLE_FOLLOWER;
      epoch_step    = sync_adopt;
      timer_restart = 1'b1;
    end else if (regs_flood_enable && !slot_hold && !sync_switch) begin
      // Timeouts, election, promotion and the root period wait while a
      // request is offered and not taken, so the offered frame stays intact.
      case (role_q)
        ROLE_FOLLOWER: begin
          if (promote_ready || (timer_due && regs_flood_cfg.root_eligible)) begin
            role_d    = ROLE_ROOT;
            root_sync = 1'b1;
          end else if (timer_due) begin
            role_d       = ROLE_UNSYNCED;
            stagger_load = 1'b1;
          end
          epoch_step    = promote_ready || timer_due;
          timer_restart = promote_ready || timer_due;
        end
        ROLE_UNSYNCED: begin
          if (regs_flood_cfg.root_eligible && timer_due && backoff_expired) begin
            role_d        = ROLE_ROOT;
            root_sync     = 1'b1;
            epoch_step    = 1'b1;
            timer_restart = 1'b1;
          end
        end
        ROLE_ROOT: begin
          if (timer_due) begin
            root_sync     = 1'b1;
            timer_restart = 1'b1;
          end
        end
        default: begin
          role_d = ROLE_UNSYNCED;
        end
      endcase
    end
  end

  // Root ID and sequence follow an accepted sync or the own root
  logic root_load;
  logic parent_load;

  assign root_load = sync_take || root_sync;
  assign parent_load = sync_take || sync_switch;
  assign root_id_d = sync_take ? sync_fields.root : regs_flood_cfg.node_id;
  assign seq_d = sync_take ? sync_fields.seq : seq_next;

  // Count units since the last restart
  logic timer_load;

  assign timer_load = timer_restart || (unit_boundary && (timer_q != '1));
  assign timer_d = timer_restart ? '0 : timer_q + 1'b1;

  // Draw from the LFSR
  logic [LFSR_W-1:0] lfsr_draw;
  logic [SLOT_W-1:0] backoff_mask;
  logic              relay_write;
  logic              slot_write;
  logic              slot_drop;
  logic              fit_applied;
  logic              fit_unsynced;
  logic              fit_dropped;
  logic              retry_allowed;
  logic              retries_left;
  logic              retry_start;
  logic              retry_fail;
  logic              draw_en;
  logic              lfsr_load;

  assign lfsr_draw = {lfsr_q[LFSR_W-2:0], ^(lfsr_q & LFSR_TAPS)};
  assign lfsr_d = enable_rise ? ((regs_flood_cfg.node_id == '0) ? LFSR_W'(1) : regs_flood_cfg.node_id)
      : lfsr_draw;

  always_comb begin
    for (int unsigned i = 0; i < SLOT_W; i++) begin
      backoff_mask[i] = i < 32'(regs_flood_cfg.backoff_exp);
    end
  end

  // Replace, cancel or retry the slot
  assign fit_applied = timebase_flood_fit.applied && (timebase_flood_fit.epoch == epoch_q)
      && (timebase_flood_fit.id == point_id_q);
  // Drop a relay whose fit left the node out of sync, since nothing later
  // would release it.
  assign fit_unsynced = fit_applied && !timebase_flood_state.in_sync && slot_valid_q && !slot_fit_q;
  assign fit_dropped = regress_flood_fit.dropped && (regress_flood_fit.epoch == epoch_q)
      && (regress_flood_fit.id == point_id_q) && slot_valid_q && !slot_fit_q;
  assign relay_write = sync_take && relay_allowed;
  assign slot_write = relay_write || root_sync;
  assign slot_drop = !slot_hold && (epoch_step || sync_take || fit_dropped || fit_unsynced);
  assign retry_allowed = flight_q && txins_flood_state.aborted && retry_ok_q && !slot_write
      && !slot_drop && regs_flood_enable && enable_q;
  assign retries_left = retries_q < regs_flood_cfg.max_retries;
  assign retry_start = retry_allowed && retries_left;
  assign retry_fail = retry_allowed && !retries_left;
  assign draw_en = relay_write || retry_start || stagger_load;
  assign lfsr_load = enable_rise || starting || draw_en;

  always_comb begin
    if (slot_write) begin
      slot_valid_d = 1'b1;
    end else if (slot_drop) begin
      slot_valid_d = 1'b0;
    end else if (retry_start) begin
      slot_valid_d = 1'b1;
    end else if (request_taken) begin
      slot_valid_d = 1'b0;
    end else begin
      slot_valid_d = slot_valid_q;
    end
  end

  // Count the backoff in exact ticks
  logic backoff_load;
  logic backoff_count;
  logic backoff_step;
  logic unit_last;

  // Hold a relay's drawn backoff until its own fit has applied. Siblings apply
  // their fits in the same cycle, and a count from the frame would end before
  // the fit and send them together.
  assign backoff_load = slot_write || retry_start || stagger_load;
  assign backoff_count = regs_flood_enable && !backoff_expired
      && ((role_q == ROLE_UNSYNCED) ? timer_due : slot_fit_q);
  assign unit_last = backoff_unit_q[BACKOFF_UNIT_W-1:1] == '0;
  assign backoff_step = backoff_load || (backoff_count && unit_last);
  assign backoff_slots_d = backoff_load ? (root_sync ? '0 : (lfsr_draw[SLOT_W-1:0] & backoff_mask))
      : backoff_slots_q - 1'b1;

  // Reload the unit whenever the count stands, because a relay count may
  // start long after its load.
  always_comb begin
    if (backoff_load || !backoff_count || unit_last) begin
      backoff_unit_d = regs_flood_cfg.backoff_unit;
    end else begin
      backoff_unit_d = backoff_unit_q - 1'b1;
    end
  end

  // Collect events
  always_comb begin
    events_d.root_change = epoch_step;
    events_d.sync_accept = sync_take;
    events_d.sync_drop   = sync_drop;
    events_d.tx_fail     = retry_fail;
    events_d.tx_done     = txins_flood_state.done;
    events_d.cca_abort   = txins_flood_state.aborted;
  end

  // Role, prescaler and start-up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q    <= 1'b0;
      role_q      <= ROLE_UNSYNCED;
      prescale_q  <= '0;
      start_q     <= '0;
      events_q    <= '0;
      new_epoch_q <= 1'b0;
    end else begin
      enable_q    <= regs_flood_enable;
      role_q      <= role_d;
      new_epoch_q <= epoch_step;
      prescale_q  <= prescale_q + 1'b1;
      events_q    <= events_d;
      if (!regs_flood_enable) begin
        start_q <= '0;
      end else if (enable_rise) begin
        start_q <= START_W'(START_STEPS);
      end else if (starting) begin
        start_q <= start_q - 1'b1;
      end
    end
  end

  // Root and sequence groups
  cty_gated_reg #(
      .WIDTH(NODE_ID_W)
  ) u_root_id (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (root_load),
      .d    (root_id_d),
      .q    (root_id_q)
  );

  cty_gated_reg #(
      .WIDTH(SEQ_W)
  ) u_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (root_load),
      .d    (seq_d),
      .q    (seq_q)
  );

  cty_gated_reg #(
      .WIDTH(SEQ_W)
  ) u_sent_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (root_sync),
      .d    (seq_next),
      .q    (sent_seq_q)
  );

  cty_gated_reg #(
      .WIDTH(PARENT_W)
  ) u_parent (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (parent_load),
      .d    ({sync_fields.src, sync_fields.hop}),
      .q    ({parent_q, parent_hop_q})
  );

  cty_gated_reg #(
      .WIDTH(EPOCH_W)
  ) u_epoch (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (epoch_step),
      .d    (epoch_q + 1'b1),
      .q    (epoch_q)
  );

  cty_gated_reg #(
      .WIDTH(TIMER_W)
  ) u_timer (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (timer_load),
      .d    (timer_d),
      .q    (timer_q)
  );

  // Accepted points
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
    end else if (sync_adopt) begin
      accepted_q <= ACCEPT_W'(1);
    end else if (sync_accept && !accepted_q[ACCEPT_W-1]) begin
      accepted_q <= accepted_q + 1'b1;
    end
  end

  cty_gated_reg #(
      .WIDTH(POINT_ID_W)
  ) u_point_id (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sync_take),
      .d    (point_id_q + 1'b1),
      .q    (point_id_q)
  );

  cty_gated_reg #(
      .WIDTH(LAST_W)
  ) u_last (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sync_take),
      .d    ({sync_fields.hop, sync_fields.corr}),
      .q    ({last_hop_q, last_corr_q})
  );

  // Load the point stamp every cycle because only the valid bit qualifies it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_valid_q <= 1'b0;
      point_x_q     <= '0;
    end else begin
      point_valid_q <= sync_take;
      point_x_q     <= stamp_flood_sync.stamp;
    end
  end

  // Send slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q   <= 1'b0;
      slot_fit_q     <= 1'b0;
      flight_q       <= 1'b0;
      retry_ok_q     <= 1'b0;
      raised_q       <= 1'b0;
      retries_q      <= '0;
      backoff_unit_q <= '0;
    end else begin
      slot_valid_q   <= slot_valid_d;
      raised_q       <= slot_hold;
      backoff_unit_q <= backoff_unit_d;

      if (request_taken) begin
        flight_q <= 1'b1;
      end else if (txins_flood_state.done || txins_flood_state.aborted
                   || txins_flood_state.rejected) begin
        flight_q <= 1'b0;
      end

      // Keep the committed frame for a retry until something replaces it
      if (request_taken) begin
        retry_ok_q <= !slot_write && !slot_drop;
      end else if (slot_write || slot_drop || txins_flood_state.done
                   || txins_flood_state.aborted || txins_flood_state.rejected) begin
        retry_ok_q <= 1'b0;
      end

      if (slot_write) begin
        slot_fit_q <= root_sync;
        retries_q  <= '0;
      end else begin
        if (fit_applied) slot_fit_q <= 1'b1;
        if (retry_start) retries_q <= retries_q + 1'b1;
      end
    end
  end

  cty_gated_reg #(
      .WIDTH(SLOT_W)
  ) u_backoff_slots (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (backoff_step),
      .d    (backoff_slots_d),
      .q    (backoff_slots_q)
  );

  cty_gated_reg #(
      .WIDTH(LFSR_W)
  ) u_lfsr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (lfsr_load),
      .d    (lfsr_d),
      .q    (lfsr_q)
  );

  // Remember the last committed relay across epochs
  logic relay_commit;
  logic relay_forget;

  assign relay_commit = request_taken && (role_q != ROLE_ROOT);
  // Forget the relay at the fourth refusal in a row of one epoch, because a
  // restarted root sends sequences that the memory would refuse for up to half
  // the sequence space. An adoption is an epoch step and starts a new count.
  assign relay_forget = sync_take && relay_repeat && !epoch_step && (&refusals_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relay_known_q <= 1'b0;
    end else if (relay_commit) begin
      relay_known_q <= 1'b1;
    end else if (relay_forget) begin
      relay_known_q <= 1'b0;
    end
  end

  // Count refusals since the last allowed sync, committed relay or epoch step
  // The refusal of an adopting sync is the first of its epoch, so the count
  // of late copies never carries over from an earlier adoption.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refusals_q <= '0;
    end else if (relay_commit || (sync_take && !relay_repeat)) begin
      refusals_q <= '0;
    end else if (sync_take) begin
      refusals_q <= epoch_step ? REFUSAL_W'(1) : refusals_q + 1'b1;
    end else if (epoch_step) begin
      refusals_q <= '0;
    end
  end

  cty_gated_reg #(
      .WIDTH(RELAY_W)
  ) u_relay (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (relay_commit),
      .d    ({root_id_q, seq_q}),
      .q    ({relay_root_q, relay_seq_q})
  );

  // Outputs
  assign flood_all_epoch = epoch_q;
  assign flood_timebase_root = role_q == ROLE_ROOT;
  assign flood_timebase_new_epoch = new_epoch_q;

  assign flood_regress_point.valid = point_valid_q;
  assign flood_regress_point.epoch = epoch_q;
  assign flood_regress_point.id = point_id_q;
  assign flood_regress_point.x = point_x_q;
  // The time field is still held in the cycle of the point, because the RX
  // parser keeps the fields until the next frame's first PSDU byte.
  assign flood_regress_point.t = sync_fields.time_field;

  assign flood_regs_status.role = role_q;
  assign flood_regs_status.root = root_id_q;
  assign flood_regs_status.hop = (role_q == ROLE_FOLLOWER) ? parent_hop_q + 1'b1 : '0;
  assign flood_regs_status.last_hop = last_hop_q;
  assign flood_regs_status.last_corr = last_corr_q;

  assign flood_regs_events = events_q;

endmodule
