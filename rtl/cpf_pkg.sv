package cpf_pkg;

  // architectural widths
  localparam int unsigned XLEN = 64;
  localparam int unsigned VA_W = 64;
  localparam int unsigned PA_W = 56;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_W = 8 * LINE_BYTES;
  localparam int unsigned LINE_OFF_W = 6;
  localparam int unsigned WORDS_PER_LINE = 8;
  localparam int unsigned WORD_IDX_W = 3;
  localparam int unsigned VLINE_W = VA_W - LINE_OFF_W;
  localparam int unsigned PLINE_W = PA_W - LINE_OFF_W;
  localparam int unsigned PAGE_OFF_W = 12;
  localparam int unsigned SV48_VA_W = 48;
  localparam int unsigned VPN_W = SV48_VA_W - PAGE_OFF_W;
  localparam int unsigned PPN_W = PA_W - PAGE_OFF_W;
  localparam int unsigned INSN_W = 32;
  localparam int unsigned REG_W = 5;
  localparam int unsigned NUM_REGS = 32;
  localparam int unsigned IMM_W = 12;
  localparam int unsigned SHAMT_W = 6;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned PRIV_W = 2;
  localparam int unsigned CPC_W = 10;
  localparam int unsigned PCTAG_W = 6;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // l1 port lanes
  localparam int unsigned DEMAND_LANES = 2;
  localparam int unsigned FILL_PORTS = 2;

  // build parameters: defaults and supported values
  localparam int unsigned COMMIT_WIDTH_DEFAULT = 8;
  localparam int unsigned CT_ENTRIES_DEFAULT = 64;
  localparam int unsigned NODE_ENTRIES_DEFAULT = 16;
  localparam int unsigned CT_ENTRIES_MAX = 128;
  localparam int unsigned NODE_ENTRIES_MAX = 32;
  localparam int unsigned COMMIT_WIDTH_MAX = 8;
  localparam int unsigned DETECT_WIDTH = 4;

  // context tags
  localparam int unsigned ASID_MAP_ENTRIES = 8;
  localparam int unsigned CTX_W = 3;

  // sample table and candidates
  localparam int unsigned SAMPLE_ENTRIES = 16;
  localparam int unsigned SAMPLE_CNT_W = 6;
  localparam int unsigned CAND_ENTRIES = 8;
  localparam int unsigned CAND_IDX_W = 3;
  localparam int unsigned TARGETS_PER_LEVEL = 4;
  localparam int unsigned USE_CNT_W = 4;
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned THETA_COV_W = 8;

  // detector
  localparam int unsigned TREE_WINDOW = 128;
  localparam int unsigned TREE_COUNT_W = 8;
  localparam int unsigned DETECT_FIFO_DEPTH = 64;
  localparam int unsigned NODE_IDX_W = 5;

  // correlation table
  localparam int unsigned CT_WAYS = 4;
  localparam int unsigned CT_IDX_W = 7;
  localparam int unsigned CONF_W = 2;
  localparam int unsigned SLOT_CNT_W = 2;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned PROBATION_W = 4;

  // source predictor and extractor
  localparam int unsigned SP_ENTRIES = 8;
  localparam int unsigned SP_IDX_W = 3;
  localparam int unsigned HIST_ENTRIES = 16;
  localparam int unsigned HIST_CNT_W = 4;
  localparam int unsigned OFFSET_DIV_W = 4;
  localparam int unsigned LINE_BUFFERS = 2;

  // chain executor
  localparam int unsigned START_QUEUE_ENTRIES = 8;
  localparam int unsigned CHAIN_CONTEXTS = 4;
  localparam int unsigned CHAIN_BUDGET = 13;
  localparam int unsigned BUDGET_W = 4;
  localparam int unsigned CT_LOOKUP_PORTS = 2;

  // engines and arbitration
  localparam int unsigned NUM_ENGINES = 4;
  localparam int unsigned ENGINE_W = 2;
  localparam int unsigned PRIORITY_W = 2;
  localparam int unsigned ACCURACY_W = 8;
  localparam int unsigned PRESSURE_W = 2;
  localparam int unsigned REQUESTER_W = 3;
  localparam int unsigned NUM_REQUESTERS = 6;
  localparam int unsigned SHADOW_ENTRIES = 16;
  localparam int unsigned SHADOW_SAMPLE_W = 7;

  // queue, filter and tracker
  localparam int unsigned QUEUE_ENTRIES = 16;
  localparam int unsigned FILTER_ENTRIES = 32;
  localparam int unsigned FILTER_HASH_W = 16;
  localparam int unsigned TRACKER_ENTRIES = 16;
  localparam int unsigned TRACKER_AGE_W = 12;
  localparam int unsigned NUM_WINDOWS = 4;
  localparam int unsigned DEMAND_FILTER_ENTRIES = 32;
  localparam int unsigned LINE_HASH_W = 12;
  localparam int unsigned LATE_CNT_W = 2;
  localparam int unsigned LATE_TURN_W = 4;
  localparam int unsigned EARLY_CNT_W = 2;
  localparam int unsigned EARLY_TURN_W = 4;

  // baseline engines
  localparam int unsigned STRIDE_ENTRIES = 16;
  localparam int unsigned STREAM_TRACKERS = 8;
  localparam int unsigned SPATIAL_GEN_ENTRIES = 16;
  localparam int unsigned SPATIAL_PATTERN_ENTRIES = 32;
  localparam int unsigned SPATIAL_REGION_LINES = 32;
  localparam int unsigned DEGREE_W = 3;
  localparam int unsigned DISTANCE_W = 4;
  localparam int unsigned LOAD_ID_W = 4;
  localparam int unsigned REQUEST_ID_W = CT_IDX_W;
  localparam int unsigned LOAD_ENTRIES = 1 << LOAD_ID_W;
  localparam int unsigned LOAD_USE_W = 6;
  localparam int unsigned LOAD_PROBE_W = 6;

  // event counters
  localparam int unsigned NUM_EVENTS = 37;
  localparam int unsigned EVENT_CODE_W = 6;
  localparam int unsigned EVENT_INC_W = 4;
  localparam int unsigned COUNTER_W = 32;

  // widest vector of a lowest-bit pick (the byte offsets of a line)
  localparam int unsigned PICK_W = 64;
  localparam int unsigned PICK_IDX_W = $clog2(PICK_W);

  // privilege levels
  localparam logic [PRIV_W-1:0] PRIV_U = 2'd0;
  localparam logic [PRIV_W-1:0] PRIV_S = 2'd1;
  localparam logic [PRIV_W-1:0] PRIV_M = 2'd3;

  typedef enum logic [1:0] {
    REC_INSN = 2'd0,
    REC_TRAP = 2'd1,
    REC_FLUSH = 2'd2,
    REC_CONTEXT_SWITCH = 2'd3
  } cpf_rec_kind_e;

  typedef enum logic [1:0] {
    DEMAND_HIT = 2'd0,
    DEMAND_MISS = 2'd1,
    DEMAND_PREFETCH_HIT = 2'd2
  } cpf_outcome_e;

  typedef enum logic [1:0] {
    FILL_FROM_L2 = 2'd0,
    FILL_FROM_L2_PREFETCHED = 2'd1,
    FILL_FROM_MEMORY = 2'd2
  } cpf_fill_source_e;

  typedef enum logic [ENGINE_W-1:0] {
    ENGINE_CORR = 2'd0,
    ENGINE_STRIDE = 2'd1,
    ENGINE_STREAM = 2'd2,
    ENGINE_SPATIAL = 2'd3
  } cpf_engine_e;

  // requester: the engine, and for the correlation engine its trigger kind
  typedef enum logic [REQUESTER_W-1:0] {
    REQ_CORR_DEMAND = 3'd0,
    REQ_STRIDE = 3'd1,
    REQ_STREAM = 3'd2,
    REQ_SPATIAL = 3'd3,
    REQ_CORR_FRIENDLY = 3'd4,
    REQ_CORR_HOP = 3'd5
  } cpf_requester_e;

  typedef enum logic [1:0] {
    TLB_HIT   = 2'd0,
    TLB_MISS  = 2'd1,
    TLB_FAULT = 2'd2
  } cpf_tlb_status_e;

  typedef enum logic {
    LEVEL_L1 = 1'b0,
    LEVEL_L2 = 1'b1
  } cpf_level_e;

  typedef enum logic {
    FEEDBACK_USED = 1'b0,
    FEEDBACK_UNUSED_EVICT = 1'b1
  } cpf_feedback_kind_e;

  // instruction classes seen by the detector and the executor
  typedef enum logic [3:0] {
    OP_NONE = 4'd0,
    OP_OTHER = 4'd1,
    OP_LOAD = 4'd2,
    OP_FP_LOAD = 4'd3,
    OP_ADD = 4'd4,
    OP_SUB = 4'd5,
    OP_SLL = 4'd6,
    OP_SRL = 4'd7,
    OP_SRA = 4'd8,
    OP_AND = 4'd9,
    OP_OR = 4'd10,
    OP_XOR = 4'd11
  } cpf_op_e;

  typedef enum logic [1:0] {
    WIDTH_BYTE   = 2'd0,
    WIDTH_HALF   = 2'd1,
    WIDTH_WORD   = 2'd2,
    WIDTH_DOUBLE = 2'd3
  } cpf_width_e;

  // second operand of a chain operation
  typedef enum logic [1:0] {
    OPERAND_IMM = 2'd0,
    OPERAND_CHAIN = 2'd1,
    OPERAND_PREDICTED = 2'd2
  } cpf_operand_e;

  typedef enum logic [1:0] {
    TRIGGER_DEMAND = 2'd0,
    TRIGGER_BASELINE = 2'd1,
    TRIGGER_HOP = 2'd2
  } cpf_trigger_e;

  typedef enum logic [1:0] {
    VERDICT_INCREMENT = 2'd0,
    VERDICT_DECREMENT = 2'd1,
    VERDICT_RESTORE   = 2'd2
  } cpf_verdict_e;

  // event and drop reason codes, also the counter index
  typedef enum logic [EVENT_CODE_W-1:0] {
    EV_COMMIT_DROP = 6'd0,
    EV_TREE_ABORT = 6'd1,
    EV_TRIGGER_BUSY = 6'd2,
    EV_POISON = 6'd3,
    EV_START_FULL = 6'd4,
    EV_SOURCE_UNCONFIDENT = 6'd5,
    EV_TABLE_MISS = 6'd6,
    EV_BUDGET = 6'd7,
    EV_THROTTLED = 6'd8,
    EV_NONCANONICAL = 6'd9,
    EV_CONTEXT = 6'd10,
    EV_PAGE_CROSS = 6'd11,
    EV_DUP_QUEUE = 6'd12,
    EV_DUP_FILTER = 6'd13,
    EV_QUEUE_FULL = 6'd14,
    EV_TLB_MISS = 6'd15,
    EV_TLB_FAULT = 6'd16,
    EV_WINDOW = 6'd17,
    EV_TRACKER_FULL = 6'd18,
    EV_HOP_DEMOTED = 6'd19,
    EV_PROBATION = 6'd20,
    EV_FLUSHED = 6'd21,
    EV_FIRST_PAGE = 6'd22,
    EV_ALIAS = 6'd23,
    EV_ZERO_CONFIDENCE = 6'd24,
    EV_DISABLED = 6'd25,
    EV_ENGINE_FULL = 6'd26,
    EV_ISSUED = 6'd27,
    EV_CHAIN_START = 6'd28,
    EV_TREE_RECORDED = 6'd29,
    EV_EDGE_WRITTEN = 6'd30,
    EV_HOP_ISSUED = 6'd31,
    EV_LATE = 6'd32,
    EV_LATE_HELD = 6'd33,
    EV_SHADOW = 6'd34,
    EV_SHADOW_USE = 6'd35,
    EV_LOAD_SILENCED = 6'd36
  } cpf_event_e;

  typedef logic [NUM_EVENTS-1:0][EVENT_INC_W-1:0] cpf_events_t;

  // commit port record
  typedef struct packed {
    cpf_rec_kind_e kind;
    logic [VA_W-1:0] pc;
    logic [INSN_W-1:0] insn;
    logic [REG_W-1:0] rd;
    logic [REG_W-1:0] rs1;
    logic [REG_W-1:0] rs2;
    logic [XLEN-1:0] value;
    logic [VA_W-1:0] addr;
    logic [PRIV_W-1:0] priv;
    logic [ASID_W-1:0] asid;
  } cpf_commit_t;

  // demand port access
  typedef struct packed {
    logic [CPC_W-1:0] cpc;
    logic [VA_W-1:0] addr;
    cpf_outcome_e outcome;
  } cpf_demand_t;

  // fill snoop beat
  typedef struct packed {
    logic [LINE_W-1:0] data;
    logic [PLINE_W-1:0] pline;
    logic demand;
    logic prefetched;
    cpf_requester_e requester;
    logic poison;
    cpf_fill_source_e source;
    logic [LINE_OFF_W-1:0] offset;
    logic [CPC_W-1:0] cpc;
    logic [ASID_W-1:0] asid;
    logic [PRIV_W-1:0] priv;
  } cpf_fill_t;

  // DTLB probe
  typedef struct packed {
    logic [VPN_W-1:0]  vpn;
    logic [ASID_W-1:0] asid;
    logic [PRIV_W-1:0] priv;
  } cpf_tlb_req_t;

  typedef struct packed {
    cpf_tlb_status_e  status;
    logic [PPN_W-1:0] ppn;
  } cpf_tlb_rsp_t;

  // prefetch request port
  typedef struct packed {
    logic [PLINE_W-1:0] pline;
    cpf_level_e level;
    cpf_requester_e requester;
    logic [REQUEST_ID_W-1:0] load_id;
    logic [ASID_W-1:0] asid;
  } cpf_request_t;

  // feedback event
  typedef struct packed {
    cpf_feedback_kind_e kind;
    cpf_requester_e requester;
    logic [REQUEST_ID_W-1:0] load_id;
  } cpf_feedback_t;

  // configuration
  typedef struct packed {
    logic enable;
    logic [PPN_W-1:0] base;
    logic [PPN_W-1:0] limit;
  } cpf_window_t;

  typedef struct packed {
    logic enable;
    logic [NUM_ENGINES-1:0] engine_enable;
    logic page_cross_allow;
    logic [SAMPLE_CNT_W-1:0] theta_miss_l1;
    logic [SAMPLE_CNT_W-1:0] theta_miss_l2;
    logic [THETA_COV_W-1:0] theta_cov;
    logic [EPOCH_W-1:0] epoch_length;
    logic [USE_CNT_W-1:0] use_count;
    logic [OFFSET_DIV_W-1:0] offset_div;
    logic [CONF_W-1:0] conf_init;
    logic [PROBATION_W-1:0] probation_period;
    logic [TRACKER_AGE_W-1:0] tracker_age;
    logic [NUM_ENGINES-1:0][PRIORITY_W-1:0] engine_priority;
    logic [ACCURACY_W-1:0] accuracy_high;
    logic [ACCURACY_W-1:0] accuracy_low;
    logic [DEGREE_W-1:0] stride_degree;
    logic [DISTANCE_W-1:0] stride_distance;
    logic [DEGREE_W-1:0] stream_degree;
    logic [DISTANCE_W-1:0] stream_distance;
    cpf_window_t [NUM_WINDOWS-1:0] window;
  } cpf_cfg_t;

  // reset values of the configuration
  function automatic cpf_cfg_t cpf_cfg_reset();
    cpf_cfg_t value;
    value = '0;
    value.enable = 1'b1;
    value.engine_enable = '1;
    value.page_cross_allow = 1'b0;
    value.theta_miss_l1 = SAMPLE_CNT_W'(4);
    value.theta_miss_l2 = SAMPLE_CNT_W'(4);
    value.theta_cov = THETA_COV_W'(32);
    value.epoch_length = EPOCH_W'(2048);
    value.use_count = USE_CNT_W'(4);
    value.offset_div = OFFSET_DIV_W'(10);
    value.conf_init = CONF_W'(2);
    value.probation_period = PROBATION_W'(15);
    value.tracker_age = TRACKER_AGE_W'(1024);
    value.engine_priority[ENGINE_CORR] = PRIORITY_W'(3);
    value.engine_priority[ENGINE_STRIDE] = PRIORITY_W'(1);
    value.engine_priority[ENGINE_STREAM] = PRIORITY_W'(1);
    value.engine_priority[ENGINE_SPATIAL] = PRIORITY_W'(1);
    value.accuracy_high = ACCURACY_W'(154);
    value.accuracy_low = ACCURACY_W'(64);
    value.stride_degree = DEGREE_W'(2);
    value.stride_distance = DISTANCE_W'(12);
    value.stream_degree = DEGREE_W'(2);
    value.stream_distance = DISTANCE_W'(4);
    value.window[0].enable = 1'b1;
    value.window[0].limit = '1;
    return value;
  endfunction

  // classified commit lane broadcast by the ingest
  typedef struct packed {
    logic valid;
    cpf_rec_kind_e kind;
    cpf_op_e op;
    logic imm_form;
    logic word_form;
    cpf_width_e width;
    logic sign;
    logic rd_write;
    logic rs1_used;
    logic rs2_used;
    logic [REG_W-1:0] rd;
    logic [REG_W-1:0] rs1;
    logic [REG_W-1:0] rs2;
    logic [IMM_W-1:0] imm;
    logic [XLEN-1:0] value;
    logic [LINE_OFF_W-1:0] addr_offset;
    logic [CPC_W-1:0] cpc;
    logic [PCTAG_W-1:0] pctag;
    logic [CTX_W-1:0] ctx;
    logic [PRIV_W-1:0] priv;
    logic cand_hit;
    logic [CAND_IDX_W-1:0] cand_idx;
    logic producer;
    logic friendly;
    logic target;
    cpf_level_e level;
  } cpf_lane_t;

  // context and event broadcast by the ingest
  typedef struct packed {
    logic flush;
    logic trap;
    logic context_switch;
    logic priv_change;
    logic invalidate;
    logic [CTX_W-1:0] invalidate_ctx;
    logic [CTX_W-1:0] ctx;
    logic [ASID_W-1:0] asid;
    logic [PRIV_W-1:0] priv;
  } cpf_control_t;

  localparam cpf_control_t CONTROL_RESET = '{
      flush: 1'b0,
      trap: 1'b0,
      context_switch: 1'b0,
      priv_change: 1'b0,
      invalidate: 1'b0,
      invalidate_ctx: '0,
      ctx: '0,
      asid: '0,
      priv: PRIV_M
  };

  // candidate table entry
  typedef struct packed {
    logic valid;
    logic [CPC_W-1:0] cpc;
    logic tag_valid;
    logic [PCTAG_W-1:0] pctag;
    logic alias_seen;
    logic target;
    logic friendly;
    cpf_level_e level;
    logic [USE_CNT_W-1:0] use_count;
  } cpf_cand_t;

  // correlation table successor slot
  typedef struct packed {
    logic [CPC_W-1:0] cpc;
    logic [PCTAG_W-1:0] pctag;
    cpf_op_e op;
    logic word_form;
    cpf_operand_e operand;
    logic chain_second;
    logic [IMM_W-1:0] imm;
    logic [SP_IDX_W-1:0] sp_idx;
    cpf_width_e width;
    logic sign;
    logic target;
  } cpf_succ_t;

  typedef struct packed {
    logic valid;
    cpf_succ_t succ;
    logic [SLOT_CNT_W-1:0] count;
  } cpf_slot_t;

  typedef struct packed {
    logic [CPC_W-1:0]   cpc;
    logic [PCTAG_W-1:0] pctag;
    logic [CTX_W-1:0]   ctx;
    logic [PRIV_W-1:0]  priv;
  } cpf_ct_key_t;

  typedef struct packed {
    logic is_load;
    cpf_width_e width;
    logic sign;
    logic friendly;
    cpf_level_e level;
  } cpf_producer_t;

  typedef struct packed {
    logic valid;
    cpf_ct_key_t key;
    cpf_producer_t producer;
    logic alias_mark;
    logic [CONF_W-1:0] conf;
    cpf_slot_t [SLOTS-1:0] slot;
  } cpf_ct_entry_t;

  // detector edge write
  typedef struct packed {
    cpf_ct_key_t key;
    cpf_producer_t producer;
    cpf_succ_t succ;
  } cpf_edge_t;

  // correlation table lookup port
  typedef struct packed {
    logic by_index;
    logic [CT_IDX_W-1:0] index;
    cpf_ct_key_t key;
  } cpf_ct_lookup_t;

  // successor that continues a path without a forced slot, chosen in the table ahead of the read
  typedef struct packed {
    logic second;
    cpf_succ_t succ;
  } cpf_ct_choice_t;

  typedef struct packed {
    logic hit;
    logic [CT_IDX_W-1:0] index;
    cpf_ct_entry_t entry;
    cpf_ct_choice_t choice;
  } cpf_ct_result_t;

  // fill lookup result, with the alias and probation decisions
  typedef struct packed {
    logic hit;
    logic multiple;
    logic probation;
    logic late_report;
    logic early;
    logic [CT_IDX_W-1:0] index;
    cpf_ct_entry_t entry;
    logic second;
  } cpf_ct_fill_result_t;

  typedef struct packed {
    cpf_verdict_e kind;
    logic [CT_IDX_W-1:0] index;
  } cpf_verdict_t;

  // late-counter verdict of a demand-beat trigger's first request
  typedef struct packed {
    logic late;
    logic [CT_IDX_W-1:0] index;
  } cpf_late_verdict_t;

  // source predictor allocation
  typedef struct packed {
    logic [CPC_W-1:0]   cpc;
    logic [PCTAG_W-1:0] pctag;
    logic [REG_W-1:0]   reg_index;
    logic [CTX_W-1:0]   ctx;
  } cpf_sp_key_t;

  // consumer of a source-predictor read
  typedef struct packed {
    logic [CPC_W-1:0]   cpc;
    logic [PCTAG_W-1:0] pctag;
    logic [CTX_W-1:0]   ctx;
  } cpf_sp_consumer_t;

  // hop continuation carried by a correlation request
  typedef struct packed {
    logic [CT_IDX_W-1:0] index;
    logic [CPC_W-1:0] cpc;
    logic [PCTAG_W-1:0] pctag;
    logic [LINE_OFF_W-1:0] offset;
    cpf_width_e width;
    logic sign;
    logic [BUDGET_W-1:0] budget;
  } cpf_hop_t;

  // friendly-producer trigger captured for a baseline request
  typedef struct packed {
    logic [CT_IDX_W-1:0] index;
    logic [CPC_W-1:0] cpc;
    logic [PCTAG_W-1:0] pctag;
    cpf_width_e width;
    logic sign;
    logic [WORDS_PER_LINE-1:0] word_mask;
  } cpf_friendly_t;

  // friendly-producer lookup made when a baseline candidate is queued
  typedef struct packed {
    logic [CPC_W-1:0]  cpc;
    logic [CTX_W-1:0]  ctx;
    logic [PRIV_W-1:0] priv;
  } cpf_friendly_key_t;

  typedef struct packed {
    logic hit;
    logic [CT_IDX_W-1:0] index;
    logic [PCTAG_W-1:0] pctag;
    cpf_width_e width;
    logic sign;
  } cpf_ct_friendly_result_t;

  // chain start
  typedef struct packed {
    logic [XLEN-1:0] value;
    logic [CT_IDX_W-1:0] index;
    logic [CPC_W-1:0] cpc;
    logic [PCTAG_W-1:0] pctag;
    logic [BUDGET_W-1:0] budget;
    logic [CTX_W-1:0] ctx;
    logic [PRIV_W-1:0] priv;
    cpf_level_e level;
    logic probation;
    logic [CT_IDX_W-1:0] root_index;
    cpf_trigger_e trigger;
    logic late_report;
    logic slot_valid;
    cpf_slot_t [SLOTS-1:0] slot;
    logic second;
  } cpf_start_t;

  // prefetch candidate offered to the arbiter
  typedef struct packed {
    logic [VA_W-1:0] addr;
    cpf_engine_e engine;
    cpf_level_e level;
    logic [CPC_W-1:0] trigger_cpc;
    logic page_cross;
    logic [CTX_W-1:0] ctx;
    logic [PRIV_W-1:0] priv;
    logic probation;
    logic root_valid;
    logic [CT_IDX_W-1:0] root_index;
    cpf_trigger_e trigger;
    logic late_report;
    logic hop_valid;
    cpf_hop_t hop;
    logic friendly_valid;
    cpf_friendly_t friendly;
  } cpf_candidate_t;

  // fill trigger kept by a queue or tracker entry, a hop or a friendly producer
  localparam int unsigned TRACK_DETAIL_W = LINE_OFF_W + BUDGET_W;

  typedef enum logic {
    TRACK_FRIENDLY = 1'b0,
    TRACK_HOP = 1'b1
  } cpf_track_kind_e;

  typedef struct packed {
    logic [LINE_OFF_W-1:0] offset;
    logic [BUDGET_W-1:0]   budget;
  } cpf_track_hop_t;

  typedef struct packed {
    logic [TRACK_DETAIL_W-WORDS_PER_LINE-1:0] spare;
    logic [WORDS_PER_LINE-1:0] word_mask;
  } cpf_track_friendly_t;

  typedef union packed {
    cpf_track_hop_t hop;
    cpf_track_friendly_t friendly;
  } cpf_track_detail_u;

  typedef struct packed {
    cpf_track_kind_e kind;
    logic [CT_IDX_W-1:0] index;
    logic [CPC_W-1:0] cpc;
    logic [PCTAG_W-1:0] pctag;
    cpf_width_e width;
    logic sign;
    cpf_track_detail_u detail;
  } cpf_track_trigger_t;

  // issued-prefetch tracker entry
  typedef struct packed {
    logic [PLINE_W-1:0] pline;
    logic [CTX_W-1:0]   ctx;
    logic [PRIV_W-1:0]  priv;
    cpf_track_trigger_t trigger;
  } cpf_track_t;

  // prefetch queue entry
  // Line holds va[47:6] until the DTLB answers and the physical line after. va[47:6] fixes
  // every upper bit of a canonical address, and the filter hash stands in for the virtual
  // line once it is gone. Context and privilege are not stored, because every live entry
  // carries the context and privilege that the queue registered from the broadcast.
  typedef struct packed {
    logic [PLINE_W-1:0] line;
    logic [FILTER_HASH_W-1:0] hash;
    cpf_requester_e requester;
    logic [LOAD_ID_W-1:0] load_id;
    cpf_level_e level;
    logic probation;
    logic root_valid;
    logic [CT_IDX_W-1:0] root_index;
    logic late_report;
    logic trigger_valid;
    cpf_track_trigger_t trigger;
    logic track_only;
  } cpf_queue_entry_t;

  // compressed PC: 10-bit xor fold of pc[47:1]
  function automatic logic [CPC_W-1:0] cpf_cpc(input logic [VA_W-1:0] pc);
    logic [CPC_W-1:0] fold;
    fold = pc[10:1] ^ pc[20:11] ^ pc[30:21] ^ pc[40:31] ^ {3'b000, pc[47:41]};
    return fold;
  endfunction

  // pc tag: 6-bit xor fold of the same bits
  function automatic logic [PCTAG_W-1:0] cpf_pctag(input logic [VA_W-1:0] pc);
    logic [PCTAG_W-1:0] fold;
    fold = pc[6:1] ^ pc[12:7] ^ pc[18:13] ^ pc[24:19] ^ pc[30:25] ^ pc[36:31] ^ pc[42:37] ^
        {1'b0, pc[47:43]};
    return fold;
  endfunction

  // Sv48 canonical form: bits 63:47 all equal
  function automatic logic cpf_canonical(input logic [VA_W-1:0] addr);
    return (&addr[VA_W-1:SV48_VA_W-1]) | ~(|addr[VA_W-1:SV48_VA_W-1]);
  endfunction

  function automatic cpf_track_trigger_t cpf_track_hop(input cpf_hop_t hop);
    cpf_track_trigger_t trigger;
    trigger.kind = TRACK_HOP;
    trigger.index = hop.index;
    trigger.cpc = hop.cpc;
    trigger.pctag = hop.pctag;
    trigger.width = hop.width;
    trigger.sign = hop.sign;
    trigger.detail.hop.offset = hop.offset;
    trigger.detail.hop.budget = hop.budget;
    return trigger;
  endfunction

  function automatic cpf_track_trigger_t cpf_track_friendly(input cpf_friendly_t friendly);
    cpf_track_trigger_t trigger;
    trigger.kind = TRACK_FRIENDLY;
    trigger.index = friendly.index;
    trigger.cpc = friendly.cpc;
    trigger.pctag = friendly.pctag;
    trigger.width = friendly.width;
    trigger.sign = friendly.sign;
    trigger.detail.friendly.spare = '0;
    trigger.detail.friendly.word_mask = friendly.word_mask;
    return trigger;
  endfunction

  // engine of a requester
  function automatic cpf_engine_e cpf_requester_engine(input cpf_requester_e requester);
    return requester[2] ? ENGINE_CORR : cpf_engine_e'(requester[ENGINE_W-1:0]);
  endfunction

  // requester of a candidate
  function automatic cpf_requester_e cpf_candidate_requester(input cpf_engine_e engine,
                                                             input cpf_trigger_e trigger);
    cpf_requester_e requester;
    if (engine != ENGINE_CORR) begin
      requester = cpf_requester_e'({1'b0, engine});
    end else if (trigger == TRIGGER_BASELINE) begin
      requester = REQ_CORR_FRIENDLY;
    end else if (trigger == TRIGGER_HOP) begin
      requester = REQ_CORR_HOP;
    end else begin
      requester = REQ_CORR_DEMAND;
    end
    return requester;
  endfunction

  // demand-line and shadow filter hash of a virtual line
  function automatic logic [LINE_HASH_W-1:0] cpf_line_hash(input logic [VLINE_W-1:0] vline);
    logic [LINE_HASH_W-1:0] fold;
    fold = vline[11:0] ^ vline[23:12] ^ vline[35:24] ^ {6'd0, vline[41:36]};
    return fold;
  endfunction

  // recent-line filter hash of virtual line and context
  function automatic logic [FILTER_HASH_W-1:0] cpf_filter_hash(input logic [VLINE_W-1:0] vline,
                                                               input logic [CTX_W-1:0] ctx);
    logic [FILTER_HASH_W-1:0] fold;
    fold = vline[15:0] ^ vline[31:16] ^ {vline[41:32], 6'b000000} ^ {13'd0, ctx};
    return fold;
  endfunction

  // lowest set bit, one-hot and as an index
  // A narrower vector is passed zero-extended, so its upper bits never win, and the result is
  // cut back to the vector's width.
  function automatic logic [PICK_W-1:0] cpf_lowest_onehot(input logic [PICK_W-1:0] bits);
    logic [PICK_W-1:0] onehot;
    onehot = '0;
    for (int i = PICK_W - 1; i >= 0; i--) begin
      if (bits[i]) begin
        onehot = '0;
        onehot[i] = 1'b1;
      end
    end
    return onehot;
  endfunction

  function automatic logic [PICK_IDX_W-1:0] cpf_lowest_index(input logic [PICK_W-1:0] bits);
    logic [PICK_IDX_W-1:0] index;
    index = '0;
    for (int i = PICK_W - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = PICK_IDX_W'(i);
      end
    end
    return index;
  endfunction

endpackage
