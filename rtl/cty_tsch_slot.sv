// Clarity-TSCH slot clock

module cty_tsch_slot
  import cty_tsch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TSU time port
    // Only the low bits of network time are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input nt_t  tsu_tsch_network_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tsu_tsch_sync,
    input logic tsu_tsch_step,

    // Configuration and commands
    // RX latency and the CCA and turnaround lengths are used elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_cfg_t regs_slot_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input slot_cmd_t regs_slot_cmd,

    // Instant service
    input  instant_req_t seq_slot_instant,
    output logic         slot_seq_fire,
    output nt_t          slot_seq_instant,

    // Modulo service and schedule setup
    input  mod_req_t sched_slot_mod,
    input  logic     sched_slot_ready,
    output mod_ans_t slot_sched_mod,

    // Slot state and events
    output slot_state_t       slot_all_state,
    output slot_events_t      slot_all_events,
    output slot_regs_events_t slot_regs_events
);

  localparam int unsigned MULT_W = US_TICKS_W;
  localparam int unsigned MCAND_W = US_W + MULT_W - 1;
  localparam int unsigned STEP_W = $clog2(MULT_W);
  localparam int unsigned LEAD_SHIFT = $clog2(START_LEAD);
  localparam int unsigned DIV_COUNT_W = $clog2(ASN_W + 1);
  // Compare the low bits of each difference only. The slot events lie within
  // 2^31 ticks (26.8 s) of network time, START_TIME by a host constraint, and
  // the sequencer's instants within 2^26 ticks, because a template product is
  // below 2^24 ticks and its base is a slot start, an SFD or an instant of the
  // slot.
  localparam int unsigned CMP_W = 32;
  localparam int unsigned SEQ_CMP_W = 27;
  localparam logic [STEP_W-1:0] STEP_LAST = STEP_W'(MULT_W - 1);

  typedef enum logic [1:0] {
    MODE_IDLE,
    MODE_PENDING,
    MODE_RUNNING
  } mode_e;

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_PRE,
    PHASE_PREFETCH,
    PHASE_NEXT,
    PHASE_START
  } phase_e;

  typedef enum logic [1:0] {
    JOB_NONE,
    JOB_SEQ,
    JOB_SLOT
  } job_e;

  typedef enum logic [1:0] {
    STAGE_FIRST,
    STAGE_SECOND,
    STAGE_LEAD
  } stage_e;

  // Operand of a multiply stage: a template length, or one of the other
  // lengths in the codes that the template selectors leave free
  localparam logic [3:0] OPERAND_PREFETCH = 4'd11;
  localparam logic [3:0] OPERAND_BYTE = 4'd12;
  localparam logic [3:0] OPERAND_TX_LEAD = 4'd13;
  localparam logic [3:0] OPERAND_CCA_LEAD = 4'd14;

  // Near-instant flags of a comparator, from the last cycle's difference
  typedef struct packed {
    logic ahead;
    logic minus_one;
    logic minus_two;
  } near_t;

  // Pick the operand of a multiply stage
  // The CCA offset, the CCA and the turnaround have no instant, so TS_CCA_OFFSET
  // selects 0 like TS_NONE.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic us_t operand_pick(slot_cfg_t cfg, logic [3:0] select);
    /* verilator lint_on UNUSEDSIGNAL */
    case (select)
      4'(TS_TX_OFFSET):    return cfg.template.tx_offset;
      4'(TS_RX_OFFSET):    return cfg.template.rx_offset;
      4'(TS_RX_ACK_DELAY): return cfg.template.rx_ack_delay;
      4'(TS_TX_ACK_DELAY): return cfg.template.tx_ack_delay;
      4'(TS_RX_END):       return cfg.template.rx_wait;
      4'(TS_ACK_WAIT):     return cfg.template.ack_wait;
      4'(TS_MAX_ACK):      return cfg.template.max_ack;
      4'(TS_MAX_TX):       return cfg.template.max_tx;
      4'(TS_LENGTH):       return cfg.template.length;
      OPERAND_PREFETCH:    return cfg.prefetch;
      OPERAND_BYTE:        return us_t'(cfg.byte_ticks);
      OPERAND_TX_LEAD:     return cfg.tx_lead;
      OPERAND_CCA_LEAD:    return cfg.tx_lead_cca;
      default:             return '0;
    endcase
  endfunction

  // Classify a difference NT - instant near zero
  function automatic near_t near_flags(logic [CMP_W-1:0] diff);
    near_t flags;
    logic  high_ones;
    high_ones = &diff[CMP_W-1:1];
    flags.ahead = !diff[CMP_W-1];
    flags.minus_one = high_ones && diff[0];
    flags.minus_two = high_ones && !diff[0];
    return flags;
  endfunction

  // Test an instant for reached from last cycle's flags and this cycle's advance
  function automatic logic near_reached(near_t flags, logic by_one, logic by_two);
    return flags.ahead || (by_one && flags.minus_one) || (by_two && flags.minus_two);
  endfunction

  // Control state
  mode_e                        mode_q;
  mode_e                        mode_d;
  phase_e                       phase_q;
  phase_e                       phase_d;
  job_e                         job_q;
  job_e                         job_d;
  stage_e                       stage_q;
  stage_e                       stage_d;
  logic         [   STEP_W-1:0] step_q;
  logic         [   STEP_W-1:0] step_d;
  logic                         stopping_q;
  logic                         stopping_d;
  logic                         ended_q;
  logic                         prefetch_q;
  logic                         start_check_q;
  logic                         event_written_q;
  logic                         seq_done_q;
  logic                         seq_fired_q;
  logic                         seq_written_q;
  logic                         sync_q;
  logic         [          1:0] time_low_q;
  near_t                        event_near_q;
  near_t                        seq_near_q;
  near_t                        late_near_q;
  lead_select_e                 lead_q;
  ts_select_e                   offset_q;
  ts_select_e                   offset;
  logic                         seq_wait_q;
  logic                         seq_load;

  // Wide registers
  nt_t                          slot_start_q;
  nt_t                          event_q;
  nt_t                          seq_q;
  asn_t                         asn_q;
  logic         [  MCAND_W-1:0] mcand_q;
  logic         [  MCAND_W-1:0] mcand_d;
  logic         [   MULT_W-1:0] mult_q;
  logic         [   MULT_W-1:0] mult_d;
  logic         [  PHR_LEN_W:0] bytes_q;

  // Time advance of this cycle
  logic         [          1:0] time_delta;
  logic                         advance_one;
  logic                         advance_two;
  logic         [    CMP_W-1:0] event_diff;
  (* keep *)
  logic         [    CMP_W-1:0] event_propagate;
  (* keep *)
  logic         [SEQ_CMP_W-1:0] seq_propagate;
  logic         [SEQ_CMP_W-1:0] seq_diff;
  near_t                        late_flags;

  // Events of the cycle
  logic                         active;
  logic                         event_reached;
  logic                         seq_reached;
  logic                         run_idle;
  logic                         run_refused;
  logic                         run_step;
  logic                         run_late;
  logic                         run_ok;
  logic                         start_reached;
  logic                         start_fire;
  logic                         slot_begin;
  logic                         slot_end_stop;
  logic                         prefetch_fire;
  logic                         time_lost;
  logic                         pending_stop;
  logic                         stop_now;

  // Adder and its operands
  logic                         seq_request;
  logic                         slot_job_wanted;
  logic                         slot_load;
  logic                         stepping;
  logic                         following;
  logic                         add_en;
  logic                         subtract;
  logic                         stage_last;
  logic                         seq_finish;
  logic                         slot_finish;
  nt_t                          augend;
  nt_t                          sum;
  logic         [  MCAND_W-1:0] add_operand;
  (* keep *)
  logic         [  MCAND_W-1:0] add_propagate;
  us_t                          operand;
  logic         [          3:0] operand_select;

  // Register enables
  logic                         slot_start_en;
  logic                         asn_en;
  logic                         event_en;
  logic                         seq_en;
  nt_t                          event_d;
  nt_t                          seq_d;
  asn_t                         asn_d;
  asn_t                         asn_flips;

  // Track the advance of network time
  always_comb begin
    time_delta  = tsu_tsch_network_time[1:0] - time_low_q;
    advance_one = time_delta != 2'd0;
    advance_two = time_delta[1];
  end

  // Compare against the armed instants
  // The difference is registered as flags near zero, so that an instant is
  // seen in the first cycle in which it is reached without a 48-bit carry
  // chain on the event path. The flags are valid once the instant has been
  // stable for one cycle.
  // Keep the bit propagates as nets, so that synthesis maps each to one
  // XNOR cell; the area mapper otherwise spreads them over twice the cells.
  assign event_propagate = tsu_tsch_network_time[CMP_W-1:0] ~^ event_q[CMP_W-1:0];
  assign seq_propagate   = tsu_tsch_network_time[SEQ_CMP_W-1:0] ~^ seq_q[SEQ_CMP_W-1:0];

  always_comb begin
    logic event_carry;
    logic seq_carry;
    event_carry = 1'b1;
    for (int i = 0; i < CMP_W; i++) begin
      event_diff[i] = event_propagate[i] ^ event_carry;
      event_carry = (tsu_tsch_network_time[i] && !event_q[i]) ||
          (event_carry && event_propagate[i]);
    end
    seq_carry = 1'b1;
    for (int i = 0; i < SEQ_CMP_W; i++) begin
      seq_diff[i] = seq_propagate[i] ^ seq_carry;
      seq_carry   = (tsu_tsch_network_time[i] && !seq_q[i]) || (seq_carry && seq_propagate[i]);
    end
    late_flags.ahead = !event_diff[CMP_W-1] ||
        ((&event_diff[CMP_W-1:LEAD_SHIFT]) && (|event_diff[LEAD_SHIFT-1:0]));
    late_flags.minus_one = (&event_diff[CMP_W-1:LEAD_SHIFT]) && (event_diff[LEAD_SHIFT-1:0] == '0);
    late_flags.minus_two = (&event_diff[CMP_W-1:LEAD_SHIFT+1]) && !event_diff[LEAD_SHIFT] &&
        (&event_diff[LEAD_SHIFT-1:0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_low_q   <= '0;
      event_near_q <= '0;
      seq_near_q   <= '0;
      late_near_q  <= '0;
      sync_q       <= 1'b0;
    end else begin
      time_low_q   <= tsu_tsch_network_time[1:0];
      event_near_q <= near_flags(event_diff);
      seq_near_q   <= near_flags(CMP_W'($signed(seq_diff)));
      late_near_q  <= late_flags;
      sync_q       <= tsu_tsch_sync;
    end
  end

  // Decode the start command and the instants
  always_comb begin
    active = mode_q != MODE_IDLE;
    event_reached = !event_written_q && near_reached(event_near_q, advance_one, advance_two);
    seq_reached = !seq_written_q && near_reached(seq_near_q, advance_one, advance_two);

    // Check a start command in order: refusal, step, lead
    // A command written while the schedule still ran or was pending is
    // refused in the first cycle after the stop as well, where the lead
    // flags still describe the last slot event.
    run_idle = regs_slot_cmd.run && !active && !ended_q;
    run_refused = regs_slot_cmd.run && (active || ended_q || !tsu_tsch_sync);
    run_step = run_idle && tsu_tsch_sync && tsu_tsch_step;
    run_late = run_idle && tsu_tsch_sync && !tsu_tsch_step &&
        near_reached(late_near_q, advance_one, advance_two);
    run_ok = run_idle && tsu_tsch_sync && !tsu_tsch_step && !run_late;

    // Fire the slot instants
    // The first evaluation of an armed slot start decides whether its slot
    // has already begun.
    start_reached = (phase_q == PHASE_START) && event_reached && !tsu_tsch_step;
    start_fire = start_reached && !start_check_q;
    slot_begin = start_fire && !stopping_q;
    slot_end_stop = start_fire && stopping_q;
    prefetch_fire = (phase_q == PHASE_PREFETCH) && event_reached && !tsu_tsch_step &&
        ((mode_q == MODE_RUNNING) || sched_slot_ready);
    time_lost = active && (tsu_tsch_step || (start_reached && start_check_q));
    pending_stop = regs_slot_cmd.stop && (mode_q == MODE_PENDING) && !start_fire;
    stop_now = time_lost || slot_end_stop || pending_stop;
  end

  // Step the mode and the slot phase
  always_comb begin
    mode_d  = mode_q;
    phase_d = phase_q;
    case (mode_q)
      MODE_IDLE:    if (run_ok) mode_d = MODE_PENDING;
      MODE_PENDING: if (start_fire) mode_d = MODE_RUNNING;
      MODE_RUNNING: ;
      default:      mode_d = MODE_IDLE;
    endcase

    case (phase_q)
      PHASE_IDLE:     if (run_ok) phase_d = PHASE_PRE;
      PHASE_PRE:      if (slot_finish) phase_d = PHASE_PREFETCH;
      PHASE_PREFETCH: if (prefetch_fire) phase_d = PHASE_NEXT;
      PHASE_NEXT:     if (slot_finish) phase_d = PHASE_START;
      PHASE_START:    if (slot_begin) phase_d = PHASE_PRE;
      default:        phase_d = PHASE_IDLE;
    endcase

    if (stop_now) begin
      mode_d  = MODE_IDLE;
      phase_d = PHASE_IDLE;
    end

    stopping_d = stopping_q;
    if (mode_d == MODE_IDLE) stopping_d = 1'b0;
    else if (regs_slot_cmd.stop && ((mode_q == MODE_RUNNING) || start_fire)) stopping_d = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q          <= MODE_IDLE;
      phase_q         <= PHASE_IDLE;
      stopping_q      <= 1'b0;
      ended_q         <= 1'b0;
      prefetch_q      <= 1'b0;
      start_check_q   <= 1'b0;
      event_written_q <= 1'b0;
    end else begin
      mode_q          <= mode_d;
      phase_q         <= phase_d;
      stopping_q      <= stopping_d;
      ended_q         <= stop_now;
      event_written_q <= event_en;
      // Delay the prefetch by one cycle, to P = c + 1; a stop that arrives
      // before P withdraws it, and a step in P drops it
      prefetch_q      <= prefetch_fire && !stopping_d && (mode_d != MODE_IDLE);
      if (slot_finish && (phase_q == PHASE_NEXT)) start_check_q <= 1'b1;
      else if (!event_written_q) start_check_q <= 1'b0;
    end
  end

  // Choose the adder job
  // A slot computation has the adder first and runs to its end, so that the
  // next slot start is armed within the prefetch lead. An instant request
  // waits for it, and a newer request restarts its own computation.
  always_comb begin
    seq_request = seq_slot_instant.valid && !tsu_tsch_step;
    slot_job_wanted = ((phase_q == PHASE_PRE) || (phase_q == PHASE_NEXT)) && !stop_now;
    slot_load = slot_job_wanted && (job_q == JOB_NONE);
    seq_load = (seq_request && (job_q == JOB_SEQ)) ||
        ((seq_request || seq_wait_q) && (job_q == JOB_NONE) && !slot_job_wanted);
    stepping = job_q != JOB_NONE;
    add_en = stepping && mult_q[0];
    stage_last = (stage_q == STAGE_LEAD) || (step_q == STEP_LAST);
    seq_finish = (job_q == JOB_SEQ) && (stage_q == STAGE_LEAD) && !seq_request && !tsu_tsch_step;
    slot_finish = (job_q == JOB_SLOT) && stage_last && !stop_now &&
        ((stage_q == STAGE_SECOND) || (phase_q == PHASE_NEXT));
    subtract = (job_q == JOB_SEQ) ? (stage_q == STAGE_LEAD) :
        ((stage_q == STAGE_FIRST) && (phase_q == PHASE_PRE));

    // Add the shifted operand to the accumulator of the job
    // The low bits ripple over kept propagates, as in the comparators. The
    // high bits take the carry on a lookahead, which keeps the setup slack.
    augend = (job_q == JOB_SEQ) ? seq_q : event_q;
    add_operand = subtract ? ~mcand_q : mcand_q;
    add_propagate = augend[MCAND_W-1:0] ^ add_operand;
    begin
      logic carry;
      carry = subtract;
      for (int i = 0; i < MCAND_W; i++) begin
        sum[i] = add_propagate[i] ^ carry;
        carry  = (augend[i] && add_operand[i]) || (carry && add_propagate[i]);
      end
      // Carry into the high bits, where the operand is all zeros or all ones
      sum[NT_W-1:MCAND_W] = augend[NT_W-1:MCAND_W] + {(NT_W - MCAND_W) {subtract}} +
          (NT_W - MCAND_W)'(carry);
    end

    // Select the operand of the next stage
    offset = seq_request ? seq_slot_instant.offset : offset_q;
    if (seq_load) operand_select = 4'(offset);
    else if (slot_load) operand_select = OPERAND_PREFETCH;
    else if (job_q == JOB_SLOT) operand_select = 4'(TS_LENGTH);
    else if (stage_q == STAGE_FIRST) operand_select = OPERAND_BYTE;
    else if (lead_q == LEAD_TX) operand_select = OPERAND_TX_LEAD;
    else if (lead_q == LEAD_CCA) operand_select = OPERAND_CCA_LEAD;
    else operand_select = 4'(TS_NONE);
    operand = operand_pick(regs_slot_cfg, operand_select);
  end

  // Step the adder job
  always_comb begin
    job_d = job_q;
    stage_d = stage_q;
    step_d = step_q + 1'b1;
    mcand_d = (slot_load || seq_load || (stepping && stage_last)) ? MCAND_W'(operand) :
        mcand_q << 1;
    mult_d = mult_q >> 1;
    if (slot_load || seq_load) begin
      job_d   = slot_load ? JOB_SLOT : JOB_SEQ;
      stage_d = STAGE_FIRST;
      step_d  = '0;
      mult_d  = regs_slot_cfg.us_ticks;
    end else if (stepping && stage_last) begin
      step_d = '0;
      if ((job_q == JOB_SEQ) && (stage_q == STAGE_FIRST)) begin
        stage_d = STAGE_SECOND;
        mult_d  = bytes_q;
      end else if ((job_q == JOB_SEQ) && (stage_q == STAGE_SECOND)) begin
        stage_d = STAGE_LEAD;
        mult_d  = MULT_W'(1);
      end else if ((job_q == JOB_SLOT) && (stage_q == STAGE_FIRST) && (phase_q == PHASE_PRE)) begin
        // The first slot start is START_TIME itself, so no length is added
        stage_d = STAGE_SECOND;
        mult_d  = (mode_q == MODE_RUNNING) ? regs_slot_cfg.us_ticks : '0;
      end else begin
        job_d = JOB_NONE;
      end
    end
    // Drop a job that loses its purpose
    if ((tsu_tsch_step || stop_now) && (job_q == JOB_SEQ) && !slot_load) job_d = JOB_NONE;
    if (stop_now && (job_q == JOB_SLOT) && !seq_load) job_d = JOB_NONE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q      <= JOB_NONE;
      stage_q    <= STAGE_FIRST;
      step_q     <= '0;
      lead_q     <= LEAD_NONE;
      offset_q   <= TS_NONE;
      seq_wait_q <= 1'b0;
    end else begin
      job_q      <= job_d;
      stage_q    <= stage_d;
      step_q     <= step_d;
      seq_wait_q <= (seq_request || seq_wait_q) && !seq_load && !tsu_tsch_step && !stop_now;
      if (seq_request) begin
        lead_q   <= seq_slot_instant.lead;
        offset_q <= seq_slot_instant.offset;
      end
    end
  end

  cty_gated_reg #(
      .WIDTH(MCAND_W + MULT_W)
  ) u_operands (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (seq_load || slot_load || stepping),
      .d    ({mcand_d, mult_d}),
      .q    ({mcand_q, mult_q})
  );

  cty_gated_reg #(
      .WIDTH(PHR_LEN_W + 1)
  ) u_bytes (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (seq_request),
      .d    (seq_slot_instant.bytes),
      .q    (bytes_q)
  );

  // Find the ASN bits that an increment flips, with a ripple carry
  always_comb begin
    logic carry;
    carry = 1'b1;
    for (int i = 0; i < ASN_W; i++) begin
      asn_flips[i] = carry;
      carry = carry && asn_q[i];
    end
  end

  // Load the slot times
  always_comb begin
    slot_start_en = run_ok || slot_begin;
    asn_en = run_ok || (slot_begin && (mode_q == MODE_RUNNING));
    asn_d = run_ok ? regs_slot_cfg.start_asn : asn_q ^ asn_flips;

    // Follow START_TIME while stopped and in the stop cycle, for the lead
    // check of a start
    // A slot job adds to the event register in place, because it holds the
    // slot start when the prefetch job begins and the prefetch instant when
    // the next slot start job begins.
    following = !active || stop_now;
    event_en = following || ((job_q == JOB_SLOT) && add_en);
    event_d = following ? regs_slot_cfg.start_time : sum;

    seq_en = seq_request || ((job_q == JOB_SEQ) && add_en);
    seq_d = seq_request ? seq_slot_instant.base : sum;
  end

  cty_gated_reg #(
      .WIDTH(NT_W)
  ) u_slot_start (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (slot_start_en),
      .d    (event_q),
      .q    (slot_start_q)
  );

  cty_gated_reg #(
      .WIDTH(ASN_W)
  ) u_asn (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (asn_en),
      .d    (asn_d),
      .q    (asn_q)
  );

  cty_gated_reg #(
      .WIDTH(NT_W)
  ) u_event (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (event_en),
      .d    (event_d),
      .q    (event_q)
  );

  cty_gated_reg #(
      .WIDTH(NT_W)
  ) u_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (seq_en),
      .d    (seq_d),
      .q    (seq_q)
  );

  // Track the instant of the sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_done_q    <= 1'b0;
      seq_fired_q   <= 1'b0;
      seq_written_q <= 1'b0;
    end else begin
      seq_written_q <= seq_en;
      if (seq_slot_instant.valid || tsu_tsch_step) begin
        seq_done_q  <= 1'b0;
        seq_fired_q <= 1'b0;
      end else begin
        if (seq_finish) seq_done_q <= 1'b1;
        if (slot_seq_fire) seq_fired_q <= 1'b1;
      end
    end
  end

  assign slot_seq_fire = seq_done_q && !seq_fired_q && seq_reached && !seq_slot_instant.valid &&
      !tsu_tsch_step;
  assign slot_seq_instant = seq_q;

  // Serial modulo, restoring remainder
  logic                   div_busy_q;
  logic                   div_done_q;
  logic [DIV_COUNT_W-1:0] div_count_q;
  asn_t                   div_dividend_q;
  logic [  SF_SIZE_W-1:0] div_divisor_q;
  logic [  SF_SIZE_W-1:0] div_rem_q;
  logic [    SF_SIZE_W:0] div_shifted;
  logic [    SF_SIZE_W:0] div_divisor;
  logic [  SF_SIZE_W+1:0] div_trial;
  (* keep *)
  logic [    SF_SIZE_W:0] div_propagate;
  logic [  SF_SIZE_W-1:0] div_rem_d;
  logic                   div_last;
  asn_t                   dividend_d;

  // Subtract the divisor on a ripple over kept propagates
  always_comb begin
    logic carry;
    div_shifted = {div_rem_q, div_dividend_q[ASN_W-1]};
    div_divisor = {1'b0, div_divisor_q};
    div_propagate = div_shifted ~^ div_divisor;
    carry = 1'b1;
    for (int i = 0; i <= SF_SIZE_W; i++) begin
      div_trial[i] = div_propagate[i] ^ carry;
      carry = (div_shifted[i] && !div_divisor[i]) || (carry && div_propagate[i]);
    end
    div_trial[SF_SIZE_W+1] = !carry;
    div_rem_d = div_trial[SF_SIZE_W+1] ? div_shifted[SF_SIZE_W-1:0] : div_trial[SF_SIZE_W-1:0];
    div_last = div_count_q == DIV_COUNT_W'(1);

    // Take this ASN, or the next one from the ASN incrementer
    if (!sched_slot_mod.valid) dividend_d = div_dividend_q << 1;
    else if (sched_slot_mod.next) dividend_d = asn_q ^ asn_flips;
    else dividend_d = asn_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_busy_q  <= 1'b0;
      div_done_q  <= 1'b0;
      div_count_q <= '0;
    end else begin
      div_done_q <= div_busy_q && div_last && !sched_slot_mod.valid;
      if (sched_slot_mod.valid) begin
        div_busy_q  <= 1'b1;
        div_count_q <= DIV_COUNT_W'(ASN_W);
      end else if (div_busy_q) begin
        div_busy_q  <= !div_last;
        div_count_q <= div_count_q - 1'b1;
      end
    end
  end

  cty_gated_reg #(
      .WIDTH(ASN_W)
  ) u_dividend (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sched_slot_mod.valid || div_busy_q),
      .d    (dividend_d),
      .q    (div_dividend_q)
  );

  cty_gated_reg #(
      .WIDTH(SF_SIZE_W)
  ) u_divisor (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sched_slot_mod.valid),
      .d    (sched_slot_mod.divisor),
      .q    (div_divisor_q)
  );

  cty_gated_reg #(
      .WIDTH(SF_SIZE_W)
  ) u_remainder (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sched_slot_mod.valid || div_busy_q),
      .d    (sched_slot_mod.valid ? '0 : div_rem_d),
      .q    (div_rem_q)
  );

  assign slot_sched_mod.valid = div_done_q;
  assign slot_sched_mod.remainder = div_rem_q;

  // Drive the state and the events
  always_comb begin
    slot_all_state.running = mode_q == MODE_RUNNING;
    slot_all_state.pending = mode_q == MODE_PENDING;
    slot_all_state.asn = asn_q;
    slot_all_state.slot_start = slot_start_q;

    slot_all_events.slot_start = slot_begin;
    slot_all_events.prefetch = prefetch_q && !time_lost;
    slot_all_events.time_lost = time_lost;
    slot_all_events.stopped = stop_now;

    slot_regs_events.started = start_fire && (mode_q == MODE_PENDING);
    slot_regs_events.start_late = run_late;
    slot_regs_events.run_refused = run_refused;
    slot_regs_events.time_lost = time_lost || run_step;
    slot_regs_events.sync_lost = active && sync_q && !tsu_tsch_sync;
  end

endmodule
