// Clarity-TSCH TX queue and neighbor table

module cty_tsch_txq
  import cty_tsch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration and host commands
    input txq_cfg_t   regs_txq_cfg,
    input desc_cmd_t  regs_txq_desc_cmd,
    input nbr_cmd_t   regs_txq_nbr_cmd,
    input lfsr_seed_t regs_txq_seed,

    // Scan needs no action here, and the slot time and the time loss strobe
    // are not used: a TSU frame is refused whenever the schedule does not run,
    // and the stop strobe covers a time loss.
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_cfg_t     regs_seq_cfg,
    input slot_state_t  slot_all_state,
    input slot_events_t slot_all_events,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         tsu_tsch_tx_valid,

    // Plan of the next slot
    input  cell_t      sched_txq_cell,
    output txq_offer_t txq_sched_offer,
    output plan_t      txq_seq_plan,
    output logic       txq_seq_plan_valid,
    output logic       txq_seq_tsu_abort,
    input  outcome_t   seq_txq_outcome,

    // Duplicate test and record, the answer is combinational
    /* verilator lint_off UNUSEDSIGNAL */
    input  dup_query_t  rx_txq_dup_query,
    /* verilator lint_on UNUSEDSIGNAL */
    output dup_answer_t txq_rx_dup_answer,
    input  dup_record_t rx_txq_dup_record,

    // Descriptor and neighbor state
    output desc_t [NUM_DESC-1:0] txq_all_desc,
    output nbr_t  [ NUM_NBR-1:0] txq_regs_nbr,
    output nbr_t                 txq_regs_nbr_any,
    output logic  [  LFSR_W-1:0] txq_regs_lfsr,
    output logic  [NUM_DESC-1:0] txq_regs_tx_done,
    output logic                 txq_regs_desc_refused
);

  localparam int unsigned QUEUES = NUM_NBR + 1;
  localparam int unsigned PAIRS = NUM_DESC * (NUM_DESC - 1) / 2;
  localparam int unsigned EXP_W = $clog2(WINDOW_W + 1);
  localparam int unsigned FIELDS_W = NBR_W + 2 * PHR_LEN_W;
  localparam int unsigned TSU_COUNT_W = WINDOW_W + HOLD_W;
  localparam int unsigned ASN_FIELD_BYTES = 5;
  // Bytes 0 to 2 hold the frame control and the DSN, which the ASN must not replace
  localparam int unsigned ASN_OFFSET_MIN = 3;
  localparam logic [EXP_W-1:0] EXP_MAX = EXP_W'(WINDOW_W);
  localparam logic [LFSR_W-1:0] LFSR_RESET = 16'hACE1;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 16'hB400;
  localparam logic [RETRY_W-1:0] RETRY_MAX = '1;
  localparam logic [HOLD_W-1:0] HOLD_MAX = '1;

  typedef logic [QUEUES-1:0] queue_mask_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [EXP_W-1:0] exp_t;

  typedef struct packed {
    logic [NBR_W-1:0]     neighbor;
    logic [PHR_LEN_W-1:0] length;
    logic [PHR_LEN_W-1:0] asn_offset;
  } fields_t;

  typedef struct packed {
    exp_t    be;
    window_t window;
  } backoff_t;

  // Pair index of descriptors i < j in the age register
  function automatic int pair(int i, int j);
    return i * (2 * NUM_DESC - i - 1) / 2 + (j - i - 1);
  endfunction

  // Queue of a neighbor index, 8 for broadcast
  function automatic queue_mask_t queue_bit(logic [NBR_W-1:0] neighbor);
    if (neighbor == NBR_ANY) return queue_mask_t'(1) << NUM_NBR;
    return queue_mask_t'(1) << neighbor[NBR_W-2:0];
  endfunction

  // Exponents above 7 act as 7
  function automatic exp_t exponent(logic [BE_W-1:0] value);
    return (value > BE_W'(EXP_MAX)) ? EXP_MAX : value[EXP_W-1:0];
  endfunction

  function automatic window_t window_mask(exp_t be);
    window_t mask;
    for (int i = 0; i < WINDOW_W; i++) mask[i] = EXP_W'(i) < be;
    return mask;
  endfunction

  function automatic logic [LFSR_W-1:0] lfsr_step(logic [LFSR_W-1:0] state);
    return (state >> 1) ^ (state[0] ? LFSR_TAPS : '0);
  endfunction

  // Descriptors
  desc_state_e                     state_q       [NUM_DESC];
  desc_state_e                     state_d       [NUM_DESC];
  desc_result_e                    result_q      [NUM_DESC];
  logic         [     RETRY_W-1:0] retries_q     [NUM_DESC];
  logic signed  [   CORR_US_W-1:0] corr_q        [NUM_DESC];
  fields_t                         fields_q      [NUM_DESC];
  logic         [       PAIRS-1:0] age_q;
  logic         [       PAIRS-1:0] age_d;

  // Neighbor entries, and the backoff of every queue
  logic         [SHORT_ADDR_W-1:0] key_q         [ NUM_NBR];
  logic                            valid_q       [ NUM_NBR];
  logic                            record_q      [ NUM_NBR];
  logic         [       DSN_W-1:0] dsn_q         [ NUM_NBR];
  backoff_t                        backoff_q     [  QUEUES];
  logic         [      QUEUES-1:0] backoff_en;

  // Duplicate test
  (* keep *)
  logic         [SHORT_ADDR_W-1:0] key_same      [ NUM_NBR];
  (* keep *)
  logic         [       DSN_W-1:0] dsn_same      [ NUM_NBR];
  (* keep *)
  logic         [     NUM_NBR-1:0] key_match;

  // Plan, LFSR and TSU frame
  plan_t                           plan_d;
  plan_t                           plan_q;
  logic                            plan_valid_q;
  logic         [      LFSR_W-1:0] lfsr_q;
  logic         [      LFSR_W-1:0] lfsr_d;
  logic         [      LFSR_W-1:0] lfsr_base;
  logic         [      LFSR_W-1:0] lfsr_first;
  logic         [      LFSR_W-1:0] lfsr_tsu;
  logic                            lfsr_en;
  logic                            tsu_wait_q;
  logic                            tsu_wait_d;
  window_t                         tsu_window_q;
  window_t                         tsu_window_d;
  logic         [      HOLD_W-1:0] tsu_hold_q;
  logic         [      HOLD_W-1:0] tsu_hold_d;
  logic                            tsu_valid_q;
  logic                            tsu_abort_q;
  logic                            tsu_abort_d;

  // Queue heads and offers
  queue_mask_t                     desc_queue    [NUM_DESC];
  logic         [    NUM_DESC-1:0] in_queue;
  logic         [    NUM_DESC-1:0] offered;
  queue_mask_t                     ready;
  queue_mask_t                     has_queued;
  queue_mask_t                     window_zero;
  logic                            tsu_eligible;

  // Plan decision
  logic                            prefetch;
  logic                            tx_cell;
  logic                            sync_cell;
  logic                            tsu_grant;
  logic         [    NUM_DESC-1:0] eligible;
  logic         [    NUM_DESC-1:0] lock;
  logic         [  DESC_IDX_W-1:0] lock_index;
  queue_mask_t                     countdown;

  // Host commands
  logic                            fields_ok;
  logic                            queue_accept;
  logic                            free_accept;
  logic                            queue_refused;
  logic                            free_refused;

  // Outcome
  logic         [  DESC_IDX_W-1:0] out_desc;
  logic                            out_apply;
  logic                            out_success;
  logic                            out_failure;
  logic                            out_last;
  logic                            out_draw;
  queue_mask_t                     out_queue;
  exp_t                            out_be;
  window_t                         out_window;
  logic         [     RETRY_W-1:0] out_retries;

  // TSU offer
  logic                            tsu_offer;
  logic                            tsu_live;
  window_t                         tsu_draw;

  exp_t                            min_be;
  exp_t                            max_be;

  assign min_be = exponent(regs_txq_cfg.min_be);
  assign max_be = exponent(regs_txq_cfg.max_be);

  // Order two descriptors by their QUEUE commands
  function automatic logic older(logic [PAIRS-1:0] age, int i, int j);
    if (i < j) return age[pair(i, j)];
    return !age[pair(j, i)];
  endfunction

  // Find the head of every queue
  // A head that is LOCKED hides the rest of its queue until its outcome.
  always_comb begin
    for (int d = 0; d < NUM_DESC; d++) begin
      desc_queue[d] = queue_bit(fields_q[d].neighbor);
      in_queue[d]   = (state_q[d] == DESC_QUEUED) || (state_q[d] == DESC_LOCKED);
    end
    ready = '0;
    has_queued = '0;
    for (int d = 0; d < NUM_DESC; d++) begin
      logic head;
      head = in_queue[d];
      for (int e = 0; e < NUM_DESC; e++) begin
        if ((e != d) && in_queue[e] && (fields_q[e].neighbor == fields_q[d].neighbor) && older(
                age_q, e, d
            ))
          head = 1'b0;
      end
      offered[d] = head && (state_q[d] == DESC_QUEUED);
      if (offered[d]) ready = ready | desc_queue[d];
      if (state_q[d] == DESC_QUEUED) has_queued = has_queued | desc_queue[d];
    end
    for (int q = 0; q < QUEUES; q++) window_zero[q] = backoff_q[q].window == '0;
    tsu_eligible = tsu_wait_q && (tsu_window_q == '0);
  end

  assign txq_sched_offer.ready = ready;
  assign txq_sched_offer.window_zero = window_zero;
  assign txq_sched_offer.tsu_eligible = tsu_eligible;

  // Choose the frame of the planned cell
  // The oldest eligible head wins; a waiting TSU frame with window 0 goes
  // ahead of every host frame of a SYNC link.
  always_comb begin
    prefetch  = slot_all_events.prefetch;
    tx_cell   = prefetch && sched_txq_cell.valid && sched_txq_cell.tx;
    sync_cell = tx_cell && sched_txq_cell.sync;
    tsu_grant = sync_cell && tsu_eligible;
    for (int d = 0; d < NUM_DESC; d++) begin
      eligible[d] = offered[d] &&
          ((sched_txq_cell.neighbor == NBR_ANY) || (sched_txq_cell.neighbor == fields_q[d].neighbor)) &&
          (!sched_txq_cell.shared || ((desc_queue[d] & window_zero) != '0));
    end
    lock_index = '0;
    for (int d = 0; d < NUM_DESC; d++) begin
      lock[d] = tx_cell && !tsu_grant && eligible[d];
      for (int e = 0; e < NUM_DESC; e++) begin
        if ((e != d) && eligible[e] && older(age_q, e, d)) lock[d] = 1'b0;
      end
      if (lock[d]) lock_index = DESC_IDX_W'(d);
    end

    // Count down the windows that the candidates of the slot ask for
    countdown = prefetch ? (sched_txq_cell.countdown & has_queued & ~window_zero) : '0;

    // Keep the countdowns out of the plan, which the sequencer reads
    plan_d.slot_cell = sched_txq_cell;
    plan_d.slot_cell.countdown = '0;
    plan_d.slot_cell.sync_candidate = 1'b0;
    plan_d.frame = tsu_grant || (lock != '0);
    plan_d.tsu = tsu_grant;
    plan_d.desc = lock_index;
  end

  // Present the plan in the cycle after the prefetch
  cty_gated_reg #(
      .WIDTH($bits(plan_t))
  ) u_plan (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (prefetch),
      .d    (plan_d),
      .q    (plan_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) plan_valid_q <= 1'b0;
    else plan_valid_q <= prefetch;
  end

  assign txq_seq_plan = plan_q;
  assign txq_seq_plan_valid = plan_valid_q;

  // Judge the host descriptor command
  // A FREE in the prefetch cycle that locks the same descriptor is refused.
  always_comb begin
    desc_cmd_t   command;
    desc_state_e state;
    command = regs_txq_desc_cmd;
    state = state_q[command.desc];
    fields_ok = (command.length != '0) &&
        (command.length <= PHR_LEN_W'(FRAME_MAX_BYTES)) &&
        (!command.neighbor[NBR_W-1] || (command.neighbor == NBR_ANY)) &&
        ((command.asn_offset == '0) ||
         ((command.asn_offset >= PHR_LEN_W'(ASN_OFFSET_MIN)) &&
          (({1'b0, command.asn_offset} + (PHR_LEN_W + 1)'(ASN_FIELD_BYTES - 1)) <
           {1'b0, command.length})));
    queue_accept = command.queue && (state == DESC_FREE) && fields_ok;
    queue_refused = command.queue && !queue_accept;
    free_accept = command.free &&
        ((state == DESC_DONE) || ((state == DESC_QUEUED) && !lock[command.desc]));
    free_refused = command.free &&
        ((state == DESC_LOCKED) || ((state == DESC_QUEUED) && lock[command.desc]));
  end

  assign txq_regs_desc_refused = queue_refused || free_refused;

  // Decode the outcome
  always_comb begin
    exp_t be;
    out_desc = seq_txq_outcome.desc;
    out_apply = seq_txq_outcome.valid && !seq_txq_outcome.tsu && (state_q[out_desc] == DESC_LOCKED);
    out_success = (seq_txq_outcome.kind == OUTCOME_SENT) ||
        (seq_txq_outcome.kind == OUTCOME_ACK_OK);
    out_failure = (seq_txq_outcome.kind == OUTCOME_NO_ACK) ||
        (seq_txq_outcome.kind == OUTCOME_CCA_BUSY);
    out_last = out_failure && (retries_q[out_desc] >= regs_txq_cfg.max_retries);
    out_draw = out_apply && out_failure && seq_txq_outcome.shared;
    out_queue = queue_bit(fields_q[out_desc].neighbor);
    out_retries = retries_q[out_desc];
    if (out_failure && (out_retries != RETRY_MAX)) out_retries = out_retries + 1'b1;

    // Raise the exponent of the frame's queue, then draw its window
    be = '0;
    for (int q = 0; q < QUEUES; q++) begin
      if (out_queue[q]) be = backoff_q[q].be;
    end
    out_be = (be >= max_be) ? max_be : be + 1'b1;
  end

  for (genvar d = 0; d < NUM_DESC; d++) begin : g_desc
    logic                       command_here;
    logic                       out_here;
    logic                       queue_here;
    desc_result_e               result_d;
    logic         [RETRY_W-1:0] retries_d;
    logic         [        1:0] state_bits;
    logic         [        1:0] result_bits;

    assign command_here = regs_txq_desc_cmd.desc == DESC_IDX_W'(d);
    assign out_here = out_apply && (out_desc == DESC_IDX_W'(d));

    // Step the descriptor state
    // QUEUE needs FREE, FREE needs QUEUED or DONE without a lock, a lock needs
    // QUEUED and an outcome LOCKED, so at most one of them meets a descriptor.
    always_comb begin
      queue_here = queue_accept && command_here;
      state_d[d] = desc_state_e'({
        lock[d] || (out_here && (out_success || out_last)), queue_here || out_here
      });
      result_d = queue_here ? RESULT_OK :
          ((seq_txq_outcome.kind == OUTCOME_CCA_BUSY) ? RESULT_CCA_FAIL : RESULT_NO_ACK);
      retries_d = out_retries & {RETRY_W{!queue_here}};
    end

    cty_gated_reg #(
        .WIDTH($bits(desc_state_e))
    ) u_state (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (queue_here || (free_accept && command_here) || lock[d] || out_here),
        .d    (state_d[d]),
        .q    (state_bits)
    );

    assign state_q[d] = desc_state_e'(state_bits);

    cty_gated_reg #(
        .WIDTH($bits(desc_result_e))
    ) u_result (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (queue_here || (out_here && out_last)),
        .d    (result_d),
        .q    (result_bits)
    );

    assign result_q[d] = desc_result_e'(result_bits);

    cty_gated_reg #(
        .WIDTH(RETRY_W)
    ) u_retries (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (queue_here || out_here),
        .d    (retries_d),
        .q    (retries_q[d])
    );

    // Keep the fields of the last accepted QUEUE
    cty_gated_reg #(
        .WIDTH(FIELDS_W)
    ) u_fields (
        .clk(clk),
        .rst_n(rst_n),
        .en(queue_here),
        .d({regs_txq_desc_cmd.neighbor, regs_txq_desc_cmd.length, regs_txq_desc_cmd.asn_offset}),
        .q(fields_q[d])
    );

    // Take the time correction of an ACK
    cty_gated_reg #(
        .WIDTH(CORR_US_W)
    ) u_corr (
        .clk(clk),
        .rst_n(rst_n),
        .en   (queue_here || (out_here && (seq_txq_outcome.kind == OUTCOME_ACK_OK))),
        .d(seq_txq_outcome.corr & {CORR_US_W{!queue_here}}),
        .q(corr_q[d])
    );

    assign txq_regs_tx_done[d] = out_here && (out_success || out_last);

    assign txq_all_desc[d] = '{
            state: state_q[d],
            result: result_q[d],
            retries: retries_q[d],
            corr: corr_q[d],
            neighbor: fields_q[d].neighbor,
            length: fields_q[d].length,
            asn_offset: fields_q[d].asn_offset
        };
  end

  // Make an accepted QUEUE the youngest descriptor
  always_comb begin
    age_d = age_q;
    for (int i = 0; i < NUM_DESC; i++) begin
      for (int j = i + 1; j < NUM_DESC; j++) begin
        if (regs_txq_desc_cmd.desc == DESC_IDX_W'(j)) age_d[pair(i, j)] = 1'b1;
        if (regs_txq_desc_cmd.desc == DESC_IDX_W'(i)) age_d[pair(i, j)] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_q <= '0;
    else if (queue_accept) age_q <= age_d;
  end

  // Step the LFSR once per draw
  // An outcome draw takes the first step and a TSU offer in the same cycle
  // the second. A host seed wins over the old state, so the draws of its
  // cycle step from the seed, and a seed of 0 loads the reset value.
  always_comb begin
    lfsr_base = lfsr_q;
    if (regs_txq_seed.write)
      lfsr_base = (regs_txq_seed.value == '0) ? LFSR_RESET : regs_txq_seed.value;
  end

  assign lfsr_first = lfsr_step(lfsr_base);
  assign out_window = lfsr_first[WINDOW_W-1:0] & window_mask(out_be);

  always_comb begin
    lfsr_tsu = out_draw ? lfsr_step(lfsr_first) : lfsr_first;
    lfsr_d   = tsu_offer ? lfsr_tsu : (out_draw ? lfsr_first : lfsr_base);
    lfsr_en  = out_draw || tsu_offer || regs_txq_seed.write;
    tsu_draw = lfsr_tsu[WINDOW_W-1:0] & window_mask(exponent(regs_txq_cfg.sync_be));
  end

  cty_gated_reg #(
      .WIDTH(LFSR_W),
      .RESET(LFSR_RESET)
  ) u_lfsr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (lfsr_en),
      .d    (lfsr_d),
      .q    (lfsr_q)
  );

  assign txq_regs_lfsr = lfsr_q;

  // Update the backoff of every queue
  // A neighbor write wins over an outcome, and an outcome over the countdown.
  // The exponent and the window are separate groups, so that a countdown
  // leaves the exponent without a hold multiplexer.
  for (genvar q = 0; q < QUEUES; q++) begin : g_backoff
    logic    write;
    logic    reset;
    logic    draw;
    logic    step;
    exp_t    be_d;
    window_t window_d;

    always_comb begin
      write = (q < NUM_NBR) && regs_txq_nbr_cmd.write &&
          (regs_txq_nbr_cmd.index == (NBR_W - 1)'(q));
      reset = write || (out_apply && out_success && out_queue[q]);
      draw = !write && out_draw && out_queue[q];
      step = !reset && !draw;
      backoff_en[q] = reset || draw || countdown[q];
      be_d = draw ? out_be : min_be;
      window_d = (out_window & {WINDOW_W{draw}}) |
          ((backoff_q[q].window - 1'b1) & {WINDOW_W{step}});
    end

    cty_gated_reg #(
        .WIDTH(EXP_W),
        .RESET(EXP_W'(1))
    ) u_be (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (reset || draw),
        .d    (be_d),
        .q    (backoff_q[q].be)
    );

    cty_gated_reg #(
        .WIDTH(WINDOW_W)
    ) u_window (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (backoff_en[q]),
        .d    (window_d),
        .q    (backoff_q[q].window)
    );
  end

  // Keep the neighbor entries and their records
  // A host write clears the record, also against a record write in the
  // same cycle.
  for (genvar n = 0; n < NUM_NBR; n++) begin : g_nbr
    logic write;
    logic record;

    assign write  = regs_txq_nbr_cmd.write && (regs_txq_nbr_cmd.index == (NBR_W - 1)'(n));
    assign record = rx_txq_dup_record.valid && (rx_txq_dup_record.index == (NBR_W - 1)'(n));

    cty_gated_reg #(
        .WIDTH(SHORT_ADDR_W + 1)
    ) u_key (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (write),
        .d    ({regs_txq_nbr_cmd.key, regs_txq_nbr_cmd.valid}),
        .q    ({key_q[n], valid_q[n]})
    );

    cty_gated_reg #(
        .WIDTH(DSN_W)
    ) u_dsn (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (record && !write),
        .d    (rx_txq_dup_record.dsn),
        .q    (dsn_q[n])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) record_q[n] <= 1'b0;
      else if (write) record_q[n] <= 1'b0;
      else if (record) record_q[n] <= 1'b1;
    end

    assign txq_regs_nbr[n] = '{
            key: key_q[n],
            valid: valid_q[n],
            be: BE_W'(backoff_q[n].be),
            window: backoff_q[n].window,
            record_valid: record_q[n],
            dsn: dsn_q[n]
        };
  end

  assign txq_regs_nbr_any = '{
          key: '0,
          valid: 1'b0,
          be: BE_W'(backoff_q[NUM_NBR].be),
          window: backoff_q[NUM_NBR].window,
          record_valid: 1'b0,
          dsn: '0
      };

  // Answer the duplicate test
  // The lowest index wins when several valid entries hold the key. The bit
  // equalities and the key matches are kept as nets, so that synthesis maps
  // each equality to one XNOR cell; the area mapper otherwise spreads them
  // over twice the cells.
  for (genvar n = 0; n < NUM_NBR; n++) begin : g_same
    assign key_same[n]  = key_q[n] ~^ rx_txq_dup_query.key;
    assign dsn_same[n]  = dsn_q[n] ~^ rx_txq_dup_query.dsn;
    assign key_match[n] = valid_q[n] && (&key_same[n]);
  end

  always_comb begin
    logic [NUM_NBR-1:0] match;
    logic [NUM_NBR-1:0] first;
    logic [NUM_NBR-1:0] same_dsn;
    logic               earlier;
    earlier = 1'b0;
    for (int n = 0; n < NUM_NBR; n++) begin
      match[n] = key_match[n];
      same_dsn[n] = record_q[n] && (&dsn_same[n]);
      first[n] = match[n] && !earlier;
      earlier = earlier || match[n];
    end
    txq_rx_dup_answer.known = match != '0;
    txq_rx_dup_answer.duplicate = (first & same_dsn) != '0;
    txq_rx_dup_answer.index = '0;
    for (int n = 0; n < NUM_NBR; n++) begin
      if (first[n]) txq_rx_dup_answer.index = txq_rx_dup_answer.index | (NBR_W - 1)'(n);
    end
  end

  // Hold the TSU frame until a SYNC TX cell grants it
  // The sequencer owns a granted frame, so only a waiting one is refused
  // here: at a stop, or after SYNC_HOLD_MAX slots without a grant.
  always_comb begin
    tsu_offer = tsu_tsch_tx_valid && !tsu_valid_q;
    tsu_live = slot_all_state.running && !slot_all_events.stopped;
    tsu_wait_d = tsu_wait_q;
    tsu_window_d = tsu_window_q;
    tsu_hold_d = tsu_hold_q;
    tsu_abort_d = 1'b0;

    if (tsu_wait_q) begin
      if (slot_all_events.stopped) begin
        tsu_abort_d = 1'b1;
        tsu_wait_d  = 1'b0;
      end else if (!tsu_tsch_tx_valid || tsu_grant) begin
        tsu_wait_d = 1'b0;
      end else if (prefetch) begin
        if (tsu_hold_q != HOLD_MAX) tsu_hold_d = tsu_hold_q + 1'b1;
        if (sched_txq_cell.sync_candidate && (tsu_window_q != '0))
          tsu_window_d = tsu_window_q - 1'b1;
        if (tsu_hold_d >= regs_txq_cfg.sync_hold_max) begin
          tsu_abort_d = 1'b1;
          tsu_wait_d  = 1'b0;
        end
      end
    end

    // Take a new offer, or refuse it while the schedule does not run
    if (tsu_offer) begin
      tsu_wait_d   = tsu_live;
      tsu_abort_d  = !tsu_live;
      tsu_window_d = tsu_draw;
      tsu_hold_d   = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tsu_wait_q  <= 1'b0;
      tsu_valid_q <= 1'b0;
      tsu_abort_q <= 1'b0;
    end else begin
      tsu_wait_q  <= tsu_wait_d;
      tsu_valid_q <= tsu_tsch_tx_valid;
      tsu_abort_q <= tsu_abort_d;
    end
  end

  cty_gated_reg #(
      .WIDTH(TSU_COUNT_W)
  ) u_tsu_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (tsu_offer || (tsu_wait_q && prefetch)),
      .d    ({tsu_window_d, tsu_hold_d}),
      .q    ({tsu_window_q, tsu_hold_q})
  );

  assign txq_seq_tsu_abort = tsu_abort_q;

endmodule
