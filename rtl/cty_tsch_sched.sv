// Clarity-TSCH slotframe walkers and cell choice

module cty_tsch_sched
  import cty_tsch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration and schedule changes
    input sched_cfg_t regs_sched_cfg,
    input sched_cmd_t regs_sched_cmd,

    // Slot clock
    // The ASN, the slot start time and the time loss strobe are not needed
    // here: the slot clock divides its own ASN, and the stop strobe and the
    // state cover the rest.
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_state_t  slot_all_state,
    input  slot_events_t slot_all_events,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mod_ans_t     slot_sched_mod,
    output mod_req_t     sched_slot_mod,
    output logic         sched_slot_ready,

    // Cell of the next slot
    input  txq_offer_t txq_sched_offer,
    output cell_t      sched_txq_cell,

    // Link reads
    output ram_req_t  sched_mem_req,
    input  logic      mem_sched_grant,
    input  ram_data_t mem_all_rdata,

    // Status and errors
    output sched_status_t                      sched_regs_status,
    output logic          [NUM_SLOTFRAMES-1:0] sched_regs_error
);

  localparam int unsigned NUM_SOURCES = NUM_SLOTFRAMES + 1;
  localparam int unsigned HOP_SOURCE = NUM_SLOTFRAMES;
  localparam int unsigned SOURCE_W = $clog2(NUM_SOURCES);
  localparam int unsigned SF_W = $clog2(NUM_SLOTFRAMES);
  localparam int unsigned CAND_TOTAL = NUM_SLOTFRAMES * CAND_MAX;
  localparam int unsigned CAND_W = $clog2(CAND_MAX + 1);
  localparam int unsigned PICK_W = $clog2(CAND_TOTAL);
  localparam int unsigned WALK_DELAY = 192;
  // The timer ends four cycles early: the walk takes three cycles to reach
  // its first read, so that read is raised in cycle WALK_DELAY of the slot.
  localparam int unsigned TIMER_LOAD = WALK_DELAY - 4;
  localparam int unsigned TIMER_W = $clog2(TIMER_LOAD + 1);
  localparam int unsigned LEFT_W = 2;
  localparam int unsigned SPACE_W = 2;
  localparam logic [LEFT_W-1:0] LEFT_CHANGE = LEFT_W'(2);
  localparam logic [SPACE_W-1:0] SPACE_LOAD = SPACE_W'(3);
  localparam logic [CAND_W-1:0] CAND_FULL = CAND_W'(CAND_MAX);
  localparam logic [LINK_COUNT_W-1:0] COUNT_MAX = LINK_COUNT_W'(LINKS_PER_BANK);
  localparam logic [HOP_LEN_W-1:0] HOP_LEN_MAX = HOP_LEN_W'(HOP_MAX);
  localparam logic [RAM_ADDR_W-1:0] LINK_REGION = RAM_ADDR_W'(LINK_BASE);

  typedef logic [SF_SIZE_W-1:0] count_t;
  typedef logic [LINK_COUNT_W-1:0] index_t;

  typedef struct packed {
    logic                 tx;
    logic                 rx;
    logic                 shared;
    logic                 sync;
    logic [NBR_W-1:0]     neighbor;
    logic [HOP_IDX_W-1:0] hop;
  } cand_t;

  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_APPLY,
    WALK_FRAME,
    WALK_READ,
    WALK_LOAD,
    WALK_DATA,
    WALK_NEXT,
    WALK_DONE,
    WALK_DRAIN
  } walk_e;

  // Increment a counter that wraps at its modulus
  function automatic count_t wrap_increment(count_t value, count_t modulus);
    count_t next;
    next = value + 1'b1;
    return (next == modulus) ? '0 : next;
  endfunction

  // Schedule state
  logic                                         live;
  logic                                         live_q;
  logic                                         setup_q;
  logic                                         ready_q;
  logic                                         setup_go;
  logic                                         slot_strobe;
  logic      [       TIMER_W-1:0]               timer_q;
  logic                                         walk_due_q;
  logic                                         timer_end;
  logic                                         overrun;

  // Slotframe state
  logic      [NUM_SLOTFRAMES-1:0]               active_q;
  logic      [NUM_SLOTFRAMES-1:0]               restart_q;
  logic      [NUM_SLOTFRAMES-1:0]               enable_q;
  logic      [NUM_SLOTFRAMES-1:0]               bank_q;
  logic      [NUM_SLOTFRAMES-1:0]               swap_q;
  logic      [NUM_SLOTFRAMES-1:0]               done_q;
  index_t                                       ptr_q         [NUM_SLOTFRAMES];
  count_t                                       count_q       [NUM_SLOTFRAMES];
  count_t                                       size_q        [NUM_SLOTFRAMES];
  count_t                                       result_q      [NUM_SLOTFRAMES];
  cand_t                                        cand_q        [NUM_SLOTFRAMES] [CAND_MAX];
  logic      [NUM_SLOTFRAMES-1:0][CAND_MAX-1:0] cand_valid_q;

  // Change records, one per slotframe and one for the hopping length
  logic      [   NUM_SOURCES-1:0]               want_q;
  logic      [   NUM_SOURCES-1:0]               have_q;
  logic      [        LEFT_W-1:0]               left_q        [   NUM_SOURCES];
  logic      [NUM_SLOTFRAMES-1:0]               change_sf;
  logic      [   NUM_SOURCES-1:0]               change;
  logic      [   NUM_SOURCES-1:0]               in_flight;
  logic      [   NUM_SOURCES-1:0]               apply;
  logic      [        LEFT_W-1:0]               apply_left;
  logic                                         blocked;

  // Hopping state
  logic      [     HOP_IDX_W-1:0]               hop_q;
  logic      [     HOP_LEN_W-1:0]               hop_len_q;
  logic      [     HOP_IDX_W-1:0]               hop_result_q;

  // Modulo requests
  logic                                         mod_wait_q;
  logic      [      SOURCE_W-1:0]               mod_source_q;
  logic      [      SOURCE_W-1:0]               mod_pick;
  logic      [   NUM_SOURCES-1:0]               due;
  count_t                                       mod_modulus;
  logic                                         mod_issue;
  logic                                         mod_store;

  // Walk
  walk_e                                        walk_q;
  walk_e                                        walk_d;
  logic      [          SF_W-1:0]               sf_q;
  logic      [          SF_W-1:0]               sf_d;
  logic                                         before_q;
  logic                                         before_d;
  logic      [        CAND_W-1:0]               ncand_q;
  logic      [        CAND_W-1:0]               ncand_d;
  logic      [       SPACE_W-1:0]               space_q;
  ram_addr_t                                    read_addr_q;
  ram_addr_t                                    read_addr_d;
  logic                                         read_load;
  logic                                         request;
  logic                                         walk_start;
  logic                                         walk_end;
  logic      [NUM_SLOTFRAMES-1:0]               fail;
  logic      [NUM_SLOTFRAMES-1:0]               flip;
  logic                                         ptr_en;
  index_t                                       ptr_d;
  logic                                         count_step;
  logic                                         frame_done;
  logic                                         restart_clear;
  logic                                         cand_en;

  // Walked slotframe
  index_t                                       link_count;
  index_t                                       start_index;
  index_t                                       ptr;
  index_t                                       ptr_next;
  count_t                                       count;
  count_t                                       count_next;
  count_t                                       size;
  logic                                         frame_bad;
  // The reserved bits of a link are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  link_t                                        link;
  link_t                                        link_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         link_bad;
  logic                                         link_below;
  logic                                         link_match;
  logic      [     HOP_LEN_W-1:0]               hop_sum;
  cand_t                                        cand_new;

  // Decode the slot clock
  always_comb begin
    live = slot_all_state.running || slot_all_state.pending;
    setup_go = slot_all_state.pending && !live_q;
    slot_strobe = slot_all_events.slot_start;
    timer_end = timer_q == TIMER_W'(1);
    overrun = live && timer_end && (walk_due_q || (walk_q != WALK_IDLE));
  end

  // Take the schedule changes
  // An ENABLE write that matches the walker changes nothing, so that a
  // read-modify-write of the SWAP bit never restarts a slotframe.
  always_comb begin
    for (int sf = 0; sf < NUM_SLOTFRAMES; sf++) begin
      change_sf[sf] = slot_all_state.running && (regs_sched_cmd.size_write[sf] ||
          (regs_sched_cmd.enable_write[sf] &&
           (regs_sched_cfg.slotframe[sf].enable != active_q[sf])));
      change[sf] = change_sf[sf];
    end
    change[HOP_SOURCE] = slot_all_state.running && regs_sched_cmd.hop_len_write;
    apply_left = setup_q ? '0 : LEFT_W'(1);
    blocked = 1'b0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      in_flight[s] = mod_wait_q && (mod_source_q == SOURCE_W'(s));
      if ((want_q[s] || in_flight[s]) && (left_q[s] <= apply_left)) blocked = 1'b1;
      apply[s] = (walk_q == WALK_APPLY) && have_q[s] && (left_q[s] <= apply_left);
    end
  end

  // Run the moduli one at a time
  // A change is divided in the slot before the one at which it takes effect,
  // for the ASN of the next slot, which the slot clock forms from its own,
  // so that the remainder is the counter of the target slot. The source is
  // picked while idle and issued from the next cycle on, so that one
  // multiplexer gives the divisor.
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) due[s] = want_q[s] && (left_q[s] <= LEFT_W'(1));
    mod_pick = '0;
    for (int s = NUM_SOURCES - 1; s >= 0; s--) if (due[s]) mod_pick = SOURCE_W'(s);
    if (mod_source_q == SOURCE_W'(HOP_SOURCE)) mod_modulus = count_t'(regs_sched_cfg.hop_len);
    else mod_modulus = regs_sched_cfg.slotframe[mod_source_q[SF_W-1:0]].size;

    mod_issue = live && !mod_wait_q && due[mod_source_q];
    mod_store = live && mod_wait_q && slot_sched_mod.valid;

    sched_slot_mod.valid = mod_issue;
    sched_slot_mod.next = left_q[mod_source_q] != '0;
    sched_slot_mod.divisor = mod_modulus;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mod_wait_q   <= 1'b0;
      mod_source_q <= '0;
    end else begin
      mod_wait_q <= live && (mod_issue || (mod_wait_q && !slot_sched_mod.valid));
      if (!mod_wait_q && !mod_issue) mod_source_q <= mod_pick;
    end
  end

  // Keep the change records
  // A record counts down the slot starts to the slot at which it takes
  // effect; a newer change of the same kind replaces it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_q <= '0;
      have_q <= '0;
      for (int s = 0; s < NUM_SOURCES; s++) left_q[s] <= '0;
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (!live) begin
          want_q[s] <= 1'b0;
          have_q[s] <= 1'b0;
          left_q[s] <= '0;
        end else if (setup_go) begin
          want_q[s] <= 1'b1;
          have_q[s] <= 1'b0;
          left_q[s] <= '0;
        end else if (change[s]) begin
          want_q[s] <= 1'b1;
          have_q[s] <= 1'b0;
          left_q[s] <= LEFT_CHANGE;
        end else begin
          if (mod_issue && (mod_source_q == SOURCE_W'(s))) want_q[s] <= 1'b0;
          if (mod_store && (mod_source_q == SOURCE_W'(s)) && !want_q[s]) have_q[s] <= 1'b1;
          else if (apply[s]) have_q[s] <= 1'b0;
          if (slot_strobe && (left_q[s] != '0)) left_q[s] <= left_q[s] - 1'b1;
        end
      end
    end
  end

  // Store the results of the moduli
  for (genvar sf = 0; sf < NUM_SLOTFRAMES; sf++) begin : g_result
    cty_gated_reg #(
        .WIDTH(SF_SIZE_W)
    ) u_result (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (mod_store && (mod_source_q == SOURCE_W'(sf))),
        .d    (slot_sched_mod.remainder),
        .q    (result_q[sf])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hop_result_q <= '0;
    else if (mod_store && (mod_source_q == SOURCE_W'(HOP_SOURCE)))
      hop_result_q <= slot_sched_mod.remainder[HOP_IDX_W-1:0];
  end

  // Time the walk of the next slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q     <= 1'b0;
      setup_q    <= 1'b0;
      ready_q    <= 1'b0;
      timer_q    <= '0;
      walk_due_q <= 1'b0;
    end else begin
      live_q <= live;
      if (!live) begin
        setup_q    <= 1'b0;
        ready_q    <= 1'b0;
        timer_q    <= '0;
        walk_due_q <= 1'b0;
      end else begin
        if (setup_go) setup_q <= 1'b1;
        else if (walk_end) setup_q <= 1'b0;
        if (walk_end && setup_q) ready_q <= 1'b1;
        if (slot_strobe) timer_q <= TIMER_W'(TIMER_LOAD);
        else if (timer_q != '0) timer_q <= timer_q - 1'b1;
        if (timer_end && !overrun) walk_due_q <= 1'b1;
        else if (walk_start) walk_due_q <= 1'b0;
      end
    end
  end

  // Decode the walked slotframe and the link read
  always_comb begin
    link_count = bank_q[sf_q] ? regs_sched_cfg.slotframe[sf_q].count1 :
        regs_sched_cfg.slotframe[sf_q].count0;
    start_index = index_t'(regs_sched_cfg.slotframe[sf_q].start_index);
    ptr = ptr_q[sf_q];
    ptr_next = ptr + 1'b1;
    count = count_q[sf_q];
    size = size_q[sf_q];
    count_next = wrap_increment(count, size);
    frame_bad = (hop_len_q == '0) || (hop_len_q > HOP_LEN_MAX) || (size == '0) ||
        (link_count > COUNT_MAX) || (restart_q[sf_q] && (start_index > link_count));

    link = link_q;
    link_below = link.timeslot < count;
    link_match = link.timeslot == count;
    link_bad = (link.timeslot >= size) || (HOP_LEN_W'(link.channel_offset) >= hop_len_q) ||
        (link.neighbor[NBR_W-1] && (link.neighbor != NBR_ANY));

    hop_sum = HOP_LEN_W'(hop_q) + HOP_LEN_W'(link.channel_offset);
    if (hop_sum >= hop_len_q) hop_sum = hop_sum - hop_len_q;
    cand_new.tx = link.tx;
    cand_new.rx = link.rx;
    cand_new.shared = link.shared;
    cand_new.sync = link.sync;
    cand_new.neighbor = link.neighbor;
    cand_new.hop = hop_sum[HOP_IDX_W-1:0];
  end

  // Step the walk
  always_comb begin
    walk_d = walk_q;
    sf_d = sf_q;
    before_d = before_q;
    ncand_d = ncand_q;
    read_load = 1'b0;
    request = 1'b0;
    walk_start = 1'b0;
    walk_end = 1'b0;
    fail = '0;
    ptr_en = 1'b0;
    ptr_d = ptr_next;
    count_step = 1'b0;
    frame_done = 1'b0;
    restart_clear = 1'b0;
    cand_en = 1'b0;

    case (walk_q)
      WALK_IDLE: begin
        if (live && (setup_q || walk_due_q) && !blocked) begin
          walk_start = 1'b1;
          walk_d = WALK_APPLY;
        end
      end

      WALK_APPLY: begin
        sf_d   = '0;
        walk_d = WALK_FRAME;
      end

      // Check the slotframe, then read the link before the start index or the pointer
      WALK_FRAME: begin
        ncand_d = '0;
        walk_d  = WALK_NEXT;
        if (active_q[sf_q]) begin
          if (frame_bad) begin
            fail[sf_q] = 1'b1;
          end else if (restart_q[sf_q] && (start_index == '0)) begin
            restart_clear = 1'b1;
            ptr_en = 1'b1;
            ptr_d = '0;
            if (link_count != '0) begin
              before_d = 1'b0;
              read_load = 1'b1;
              walk_d = WALK_READ;
            end
          end else if (restart_q[sf_q]) begin
            // Read the link before the start index from the pointer, which
            // then steps to the start index
            before_d = 1'b1;
            ptr_en = 1'b1;
            ptr_d = start_index - 1'b1;
            read_load = 1'b1;
            walk_d = WALK_READ;
          end else if (ptr < link_count) begin
            before_d = 1'b0;
            read_load = 1'b1;
            walk_d = WALK_READ;
          end
        end
      end

      WALK_READ: begin
        request = space_q == '0;
        if (request && mem_sched_grant) walk_d = WALK_LOAD;
      end

      // Register the link word, because the RAM output arrives late in the cycle
      WALK_LOAD: walk_d = WALK_DATA;

      // Place the pointer at the start index once the link before it is below the counter
      WALK_DATA: begin
        walk_d = WALK_NEXT;
        if (before_q && active_q[sf_q]) begin
          restart_clear = 1'b1;
          if (link_bad || !link_below) begin
            fail[sf_q] = 1'b1;
          end else begin
            ptr_en = 1'b1;
            if (ptr_next < link_count) begin
              before_d = 1'b0;
              read_load = 1'b1;
              walk_d = WALK_READ;
            end
          end
        end else if (active_q[sf_q]) begin
          // Take the links of the counter, and stop at the first later one
          if (link_bad || link_below || (link_match && (ncand_q == CAND_FULL))) begin
            fail[sf_q] = 1'b1;
          end else if (link_match) begin
            cand_en = 1'b1;
            ncand_d = ncand_q + 1'b1;
            ptr_en  = 1'b1;
            if (ptr_next < link_count) begin
              read_load = 1'b1;
              walk_d = WALK_READ;
            end
          end
        end
      end

      WALK_NEXT: begin
        count_step = active_q[sf_q];
        frame_done = active_q[sf_q];
        if (sf_q == SF_W'(NUM_SLOTFRAMES - 1)) begin
          walk_d = WALK_DONE;
        end else begin
          sf_d   = sf_q + 1'b1;
          walk_d = WALK_FRAME;
        end
      end

      WALK_DONE: begin
        walk_end = 1'b1;
        walk_d   = WALK_IDLE;
      end

      WALK_DRAIN: begin
        request = 1'b1;
        if (mem_sched_grant) walk_d = WALK_IDLE;
      end

      default: walk_d = WALK_IDLE;
    endcase

    // Stop with the schedule, but keep a raised request until it is granted
    if (!live) begin
      walk_end = 1'b0;
      fail = '0;
      if ((walk_q == WALK_READ) && (space_q == '0) && !mem_sched_grant) walk_d = WALK_DRAIN;
      else if (walk_q != WALK_DRAIN) walk_d = WALK_IDLE;
    end

    // Stop every running slotframe when a walk has not ended within its slot
    if (overrun) fail = fail | active_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q   <= WALK_IDLE;
      sf_q     <= '0;
      before_q <= 1'b0;
      ncand_q  <= '0;
      space_q  <= '0;
    end else begin
      walk_q   <= walk_d;
      sf_q     <= sf_d;
      before_q <= before_d;
      ncand_q  <= ncand_d;
      if (request && mem_sched_grant) space_q <= SPACE_LOAD;
      else if (space_q != '0) space_q <= space_q - 1'b1;
    end
  end

  cty_gated_reg #(
      .WIDTH($bits(link_t))
  ) u_link (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (walk_q == WALK_LOAD),
      .d    (link_t'(mem_all_rdata)),
      .q    (link_q)
  );

  // Read the link at the pointer as it is after this cycle
  assign read_addr_d = {
    LINK_REGION[RAM_ADDR_W-1:RAM_ADDR_W-2],
    sf_q,
    bank_q[sf_q],
    ptr_en ? ptr_d[LINK_IDX_W-1:0] : ptr[LINK_IDX_W-1:0]
  };

  cty_gated_reg #(
      .WIDTH(RAM_ADDR_W)
  ) u_read_addr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (read_load),
      .d    (read_addr_d),
      .q    (read_addr_q)
  );

  always_comb begin
    sched_mem_req.valid = request;
    sched_mem_req.write = 1'b0;
    sched_mem_req.addr  = read_addr_q;
    sched_mem_req.data  = '0;
  end

  // Take bank swaps
  // A swap waits for a walk for counter 0 while its slotframe runs, and
  // takes effect at once while it does not.
  always_comb begin
    for (int sf = 0; sf < NUM_SLOTFRAMES; sf++) begin
      logic   running_next;
      count_t count_walked;
      running_next = apply[sf] ? enable_q[sf] : active_q[sf];
      count_walked = apply[sf] ? result_q[sf] : count_q[sf];
      flip[sf] = (swap_q[sf] || regs_sched_cmd.swap[sf]) &&
          (!running_next || ((walk_q == WALK_APPLY) && (count_walked == '0)));
    end
  end

  // Keep the slotframe state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= '0;
      restart_q    <= '0;
      enable_q     <= '0;
      bank_q       <= '0;
      swap_q       <= '0;
      done_q       <= '0;
      cand_valid_q <= '0;
      for (int sf = 0; sf < NUM_SLOTFRAMES; sf++) ptr_q[sf] <= '0;
    end else begin
      for (int sf = 0; sf < NUM_SLOTFRAMES; sf++) begin
        // Running and restart
        if (!live || fail[sf]) begin
          active_q[sf]  <= 1'b0;
          restart_q[sf] <= 1'b0;
        end else if (apply[sf]) begin
          active_q[sf]  <= enable_q[sf];
          restart_q[sf] <= enable_q[sf];
        end else if (restart_clear && (sf_q == SF_W'(sf))) begin
          restart_q[sf] <= 1'b0;
        end

        // Enable wanted by the latest change
        // An error clears it even while a change is pending, so that the
        // change then applies to a stopped slotframe and leaves it stopped.
        if (setup_go || (change_sf[sf] && regs_sched_cmd.enable_write[sf]))
          enable_q[sf] <= regs_sched_cfg.slotframe[sf].enable;
        else if (fail[sf]) enable_q[sf] <= 1'b0;

        // Banks
        if (flip[sf]) bank_q[sf] <= !bank_q[sf];
        swap_q[sf] <= (swap_q[sf] || regs_sched_cmd.swap[sf]) && !flip[sf];

        // Pointer
        if (ptr_en && (sf_q == SF_W'(sf))) ptr_q[sf] <= ptr_d;
        else if (count_step && (sf_q == SF_W'(sf)) && (count_next == '0)) ptr_q[sf] <= '0;

        // Candidates of the walked slot
        if (!live || fail[sf] || (walk_q == WALK_APPLY) || slot_all_events.prefetch)
          done_q[sf] <= 1'b0;
        else if (frame_done && (sf_q == SF_W'(sf)) && !fail[sf]) done_q[sf] <= 1'b1;
        for (int k = 0; k < CAND_MAX; k++) begin
          if (!live || fail[sf] || (walk_q == WALK_APPLY)) cand_valid_q[sf][k] <= 1'b0;
          else if (cand_en && (sf_q == SF_W'(sf)) && (ncand_q == CAND_W'(k)))
            cand_valid_q[sf][k] <= 1'b1;
        end
      end
    end
  end

  for (genvar sf = 0; sf < NUM_SLOTFRAMES; sf++) begin : g_frame
    cty_gated_reg #(
        .WIDTH(SF_SIZE_W)
    ) u_count (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (apply[sf] || (count_step && (sf_q == SF_W'(sf)))),
        .d    (apply[sf] ? result_q[sf] : count_next),
        .q    (count_q[sf])
    );

    cty_gated_reg #(
        .WIDTH(SF_SIZE_W)
    ) u_size (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (apply[sf]),
        .d    (regs_sched_cfg.slotframe[sf].size),
        .q    (size_q[sf])
    );

    for (genvar k = 0; k < CAND_MAX; k++) begin : g_cand
      cty_gated_reg #(
          .WIDTH($bits(cand_t))
      ) u_cand (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (cand_en && (sf_q == SF_W'(sf)) && (ncand_q == CAND_W'(k))),
          .d    (cand_new),
          .q    (cand_q[sf][k])
      );
    end
  end

  // Keep the hopping index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hop_q     <= '0;
      hop_len_q <= '0;
    end else if (apply[HOP_SOURCE]) begin
      hop_q     <= hop_result_q;
      hop_len_q <= regs_sched_cfg.hop_len;
    end else if (walk_end) begin
      hop_q <= HOP_IDX_W'(wrap_increment(count_t'(hop_q), count_t'(hop_len_q)));
    end
  end

  // Choose the cell of the next slot
  // Rank 1 is a TX link with a frame, rank 2 an RX link, rank 3 any link;
  // slotframe 0 and then list order decide within a rank.
  logic  [CAND_TOTAL-1:0] rank_frame;
  logic  [CAND_TOTAL-1:0] rank_rx;
  logic  [CAND_TOTAL-1:0] rank_any;
  logic  [    PICK_W-1:0] pick;
  cand_t                  chosen;
  logic  [     NUM_NBR:0] countdown;
  logic                   sync_candidate;

  always_comb begin
    countdown = '0;
    sync_candidate = 1'b0;
    for (int sf = 0; sf < NUM_SLOTFRAMES; sf++) begin
      for (int k = 0; k < CAND_MAX; k++) begin
        logic [NUM_NBR:0] served;
        logic             host;
        logic             listed;
        listed = done_q[sf] && cand_valid_q[sf][k];
        if (cand_q[sf][k].neighbor == NBR_ANY) served = '1;
        else served = (NUM_NBR + 1)'(1) << cand_q[sf][k].neighbor[NBR_W-2:0];

        // Count down every queue that a shared TX candidate serves
        if (listed && cand_q[sf][k].tx && cand_q[sf][k].shared) countdown = countdown | served;
        if (listed && cand_q[sf][k].tx && cand_q[sf][k].sync) sync_candidate = 1'b1;

        served = served & txq_sched_offer.ready;
        if (cand_q[sf][k].shared) served = served & txq_sched_offer.window_zero;
        host = |served;
        rank_any[sf*CAND_MAX+k] = listed;
        rank_frame[sf*CAND_MAX+k] = listed && cand_q[sf][k].tx &&
            (host || (cand_q[sf][k].sync && txq_sched_offer.tsu_eligible));
        rank_rx[sf*CAND_MAX+k] = listed && cand_q[sf][k].rx;
      end
    end

    pick = '0;
    for (int i = CAND_TOTAL - 1; i >= 0; i--) begin
      if ((rank_frame != '0) ? rank_frame[i] : ((rank_rx != '0) ? rank_rx[i] : rank_any[i]))
        pick = PICK_W'(i);
    end
    chosen = cand_q[0][0];
    for (int sf = 0; sf < NUM_SLOTFRAMES; sf++) begin
      for (int k = 0; k < CAND_MAX; k++) begin
        if (pick == PICK_W'(sf * CAND_MAX + k)) chosen = cand_q[sf][k];
      end
    end

    sched_txq_cell.countdown = slot_all_events.prefetch ? countdown : '0;
    sched_txq_cell.sync_candidate = slot_all_events.prefetch && sync_candidate;
    sched_txq_cell.valid = slot_all_events.prefetch && (rank_any != '0);
    sched_txq_cell.slotframe = pick >= PICK_W'(CAND_MAX);
    sched_txq_cell.tx = chosen.tx;
    sched_txq_cell.rx = chosen.rx;
    sched_txq_cell.shared = chosen.shared;
    sched_txq_cell.sync = chosen.sync;
    sched_txq_cell.neighbor = chosen.neighbor;
    sched_txq_cell.channel = regs_sched_cfg.hop_list[chosen.hop];
  end

  // Report the status
  assign sched_slot_ready = ready_q;
  assign sched_regs_status.active = active_q;
  assign sched_regs_status.bank = bank_q;
  assign sched_regs_status.swap_pending = swap_q;
  assign sched_regs_error = fail;

endmodule
