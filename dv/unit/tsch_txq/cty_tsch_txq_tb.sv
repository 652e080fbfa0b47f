// TX queue unit harness

module cty_tsch_txq_tb
  import cty_tsch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queue configuration
    input logic [   BE_W-1:0] min_be,
    input logic [   BE_W-1:0] max_be,
    input logic [RETRY_W-1:0] max_retries,
    input logic [   BE_W-1:0] sync_be,
    input logic [ HOLD_W-1:0] sync_hold_max,

    // Host commands
    input logic                    cmd_queue,
    input logic                    cmd_free,
    input logic [  DESC_IDX_W-1:0] cmd_desc,
    input logic [       NBR_W-1:0] cmd_neighbor,
    input logic [   PHR_LEN_W-1:0] cmd_length,
    input logic [   PHR_LEN_W-1:0] cmd_asn_offset,
    input logic                    nbr_write,
    input logic [       NBR_W-2:0] nbr_index,
    input logic [SHORT_ADDR_W-1:0] nbr_key,
    input logic                    nbr_valid,
    input logic                    seed_write,
    input logic [      LFSR_W-1:0] seed_value,

    // Slot clock
    input logic running,
    input logic pending,
    input logic ev_slot_start,
    input logic ev_prefetch,
    input logic ev_time_lost,
    input logic ev_stopped,
    input logic tsu_valid,

    // Cell from the scheduler
    input logic                 cell_valid,
    input logic                 cell_slotframe,
    input logic                 cell_tx,
    input logic                 cell_rx,
    input logic                 cell_shared,
    input logic                 cell_sync,
    input logic [    NBR_W-1:0] cell_neighbor,
    input logic [CHANNEL_W-1:0] cell_channel,
    input logic [    NUM_NBR:0] cell_countdown,
    input logic                 cell_sync_candidate,

    // Outcome from the sequencer
    input logic                  out_valid,
    input logic                  out_tsu,
    input logic [DESC_IDX_W-1:0] out_desc,
    input logic                  out_shared,
    input logic [           2:0] out_kind,
    input logic [ CORR_US_W-1:0] out_corr,

    // Duplicate test and record
    input logic                    dup_valid,
    input logic [SHORT_ADDR_W-1:0] dup_key,
    input logic [       DSN_W-1:0] dup_dsn,
    input logic                    rec_valid,
    input logic [       NBR_W-2:0] rec_index,
    input logic [       DSN_W-1:0] rec_dsn,

    // Offer and plan
    output logic  [     NUM_NBR:0] offer_ready,
    output logic  [     NUM_NBR:0] offer_window_zero,
    output logic                   offer_tsu_eligible,
    output logic                   plan_valid,
    output cell_t                  plan_cell,
    output logic                   plan_frame,
    output logic                   plan_tsu,
    output logic  [DESC_IDX_W-1:0] plan_desc,
    output logic                   tsu_abort,

    // Duplicate answer
    output logic             dup_known,
    output logic [NBR_W-2:0] dup_index,
    output logic             dup_duplicate,

    // Descriptor and neighbor state, entry i in bits of slice i
    output logic [NUM_DESC-1:0][             1:0] desc_state,
    output logic [NUM_DESC-1:0][             1:0] desc_result,
    output logic [NUM_DESC-1:0][     RETRY_W-1:0] desc_retries,
    output logic [NUM_DESC-1:0][   CORR_US_W-1:0] desc_corr,
    output logic [NUM_DESC-1:0][       NBR_W-1:0] desc_neighbor,
    output logic [NUM_DESC-1:0][   PHR_LEN_W-1:0] desc_length,
    output logic [NUM_DESC-1:0][   PHR_LEN_W-1:0] desc_asn_offset,
    output logic [ NUM_NBR-1:0][SHORT_ADDR_W-1:0] nbr_key_out,
    output logic [ NUM_NBR-1:0]                   nbr_valid_out,
    output logic [ NUM_NBR-1:0]                   nbr_record,
    output logic [ NUM_NBR-1:0][       DSN_W-1:0] nbr_dsn,
    output logic [   NUM_NBR:0][        BE_W-1:0] nbr_be,
    output logic [   NUM_NBR:0][    WINDOW_W-1:0] nbr_window,
    output logic [  LFSR_W-1:0]                   lfsr_state,
    output logic [NUM_DESC-1:0]                   tx_done,
    output logic                                  desc_refused
);

  txq_cfg_t                    regs_txq_cfg;
  desc_cmd_t                   regs_txq_desc_cmd;
  nbr_cmd_t                    regs_txq_nbr_cmd;
  lfsr_seed_t                  regs_txq_seed;
  seq_cfg_t                    regs_seq_cfg;
  slot_state_t                 slot_all_state;
  slot_events_t                slot_all_events;
  cell_t                       sched_txq_cell;
  txq_offer_t                  txq_sched_offer;
  plan_t                       txq_seq_plan;
  outcome_t                    seq_txq_outcome;
  dup_query_t                  rx_txq_dup_query;
  dup_answer_t                 txq_rx_dup_answer;
  dup_record_t                 rx_txq_dup_record;
  desc_t        [NUM_DESC-1:0] txq_all_desc;
  nbr_t         [ NUM_NBR-1:0] txq_regs_nbr;
  nbr_t                        txq_regs_nbr_any;

  // Gather the inputs
  always_comb begin
    regs_txq_cfg = '{
        min_be: min_be,
        max_be: max_be,
        max_retries: max_retries,
        sync_be: sync_be,
        sync_hold_max: sync_hold_max
    };
    regs_txq_desc_cmd = '{
        queue: cmd_queue,
        free: cmd_free,
        desc: cmd_desc,
        neighbor: cmd_neighbor,
        length: cmd_length,
        asn_offset: cmd_asn_offset
    };
    regs_txq_nbr_cmd = '{write: nbr_write, index: nbr_index, key: nbr_key, valid: nbr_valid};
    regs_txq_seed = '{write: seed_write, value: seed_value};
    regs_seq_cfg = '0;
    slot_all_state = '{running: running, pending: pending, asn: '0, slot_start: '0};
    slot_all_events = '{
        slot_start: ev_slot_start,
        prefetch: ev_prefetch,
        time_lost: ev_time_lost,
        stopped: ev_stopped
    };
    sched_txq_cell = '{
        sync_candidate: cell_sync_candidate,
        countdown: cell_countdown,
        valid: cell_valid,
        slotframe: cell_slotframe,
        tx: cell_tx,
        rx: cell_rx,
        shared: cell_shared,
        sync: cell_sync,
        neighbor: cell_neighbor,
        channel: cell_channel
    };
    seq_txq_outcome = '{
        valid: out_valid,
        tsu: out_tsu,
        desc: out_desc,
        shared: out_shared,
        kind: outcome_e'(out_kind),
        corr: out_corr
    };
    rx_txq_dup_query = '{valid: dup_valid, key: dup_key, dsn: dup_dsn};
    rx_txq_dup_record = '{valid: rec_valid, index: rec_index, dsn: rec_dsn};
  end

  cty_tsch_txq u_txq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_txq_cfg         (regs_txq_cfg),
      .regs_txq_desc_cmd    (regs_txq_desc_cmd),
      .regs_txq_nbr_cmd     (regs_txq_nbr_cmd),
      .regs_txq_seed        (regs_txq_seed),
      .regs_seq_cfg         (regs_seq_cfg),
      .slot_all_state       (slot_all_state),
      .slot_all_events      (slot_all_events),
      .tsu_tsch_tx_valid    (tsu_valid),
      .sched_txq_cell       (sched_txq_cell),
      .txq_sched_offer      (txq_sched_offer),
      .txq_seq_plan         (txq_seq_plan),
      .txq_seq_plan_valid   (plan_valid),
      .txq_seq_tsu_abort    (tsu_abort),
      .seq_txq_outcome      (seq_txq_outcome),
      .rx_txq_dup_query     (rx_txq_dup_query),
      .txq_rx_dup_answer    (txq_rx_dup_answer),
      .rx_txq_dup_record    (rx_txq_dup_record),
      .txq_all_desc         (txq_all_desc),
      .txq_regs_nbr         (txq_regs_nbr),
      .txq_regs_nbr_any     (txq_regs_nbr_any),
      .txq_regs_lfsr        (lfsr_state),
      .txq_regs_tx_done     (tx_done),
      .txq_regs_desc_refused(desc_refused)
  );

  // Spread the outputs
  always_comb begin
    offer_ready = txq_sched_offer.ready;
    offer_window_zero = txq_sched_offer.window_zero;
    offer_tsu_eligible = txq_sched_offer.tsu_eligible;
    plan_cell = txq_seq_plan.slot_cell;
    plan_frame = txq_seq_plan.frame;
    plan_tsu = txq_seq_plan.tsu;
    plan_desc = txq_seq_plan.desc;
    dup_known = txq_rx_dup_answer.known;
    dup_index = txq_rx_dup_answer.index;
    dup_duplicate = txq_rx_dup_answer.duplicate;
    for (int d = 0; d < NUM_DESC; d++) begin
      desc_state[d] = txq_all_desc[d].state;
      desc_result[d] = txq_all_desc[d].result;
      desc_retries[d] = txq_all_desc[d].retries;
      desc_corr[d] = txq_all_desc[d].corr;
      desc_neighbor[d] = txq_all_desc[d].neighbor;
      desc_length[d] = txq_all_desc[d].length;
      desc_asn_offset[d] = txq_all_desc[d].asn_offset;
    end
    for (int n = 0; n < NUM_NBR; n++) begin
      nbr_key_out[n] = txq_regs_nbr[n].key;
      nbr_valid_out[n] = txq_regs_nbr[n].valid;
      nbr_record[n] = txq_regs_nbr[n].record_valid;
      nbr_dsn[n] = txq_regs_nbr[n].dsn;
      nbr_be[n] = txq_regs_nbr[n].be;
      nbr_window[n] = txq_regs_nbr[n].window;
    end
    nbr_be[NUM_NBR] = txq_regs_nbr_any.be;
    nbr_window[NUM_NBR] = txq_regs_nbr_any.window;
  end

endmodule
