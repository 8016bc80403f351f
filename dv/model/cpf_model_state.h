#ifndef CPF_MODEL_STATE_H
#define CPF_MODEL_STATE_H

#include <stdint.h>

#include "cpf_model.h"

/* sizes from the specification and the package */
#define CPF_M_COMMIT_WIDTH_MAX 8
#define CPF_M_CT_MAX 128
#define CPF_M_CT_WAYS 4
#define CPF_M_SLOTS 2
#define CPF_M_NODE_MAX 32
#define CPF_M_ASID_MAP 8
#define CPF_M_REGS 32
#define CPF_M_SAMPLE 16
#define CPF_M_SAMPLE_MAX 63
#define CPF_M_CAND 8
#define CPF_M_TARGETS_PER_LEVEL 8
#define CPF_M_SP 8
#define CPF_M_TREE_WINDOW 128
#define CPF_M_DETECT_FIFO 64
#define CPF_M_DETECT_WIDTH 4
#define CPF_M_BUDGET 13
#define CPF_M_TRACKER 16
#define CPF_M_ENGINES 4
#define CPF_M_REQUESTERS 6
#define CPF_M_WINDOWS 4
#define CPF_M_EVENTS 37
#define CPF_M_ACCURACY_WINDOW 256
#define CPF_M_USED_MAX 511
#define CPF_M_STRIDE 16
#define CPF_M_LOADS 16
#define CPF_M_LOAD_USE_RESET 8
#define CPF_M_LOAD_USE_MAX 63
#define CPF_M_LOAD_ISSUE_COST 1
#define CPF_M_LOAD_USE_CREDIT 2
#define CPF_M_LOAD_PROBE_TURN 63
#define CPF_M_STRIDE_PENDING 8
#define CPF_M_STREAM 8
#define CPF_M_SPATIAL_GEN 16
#define CPF_M_SPATIAL_PATTERN 32
#define CPF_M_REGION_LINES 32
#define CPF_M_CONTEXT_SETTLE 4
#define CPF_M_HISTOGRAM 16
#define CPF_M_SHADOW_INSERTS 16
#define CPF_M_SHADOW_STATE_IDLE 0x7F
#define CPF_M_SHADOW_INPUTS 7
/* candidates from the idle state to its 16th eligible value, counted by the self-test */
#define CPF_M_SHADOW_FIRST_RISE 218
#define CPF_M_SHADOW_FILL 18
#define CPF_M_SHADOW_LIFE 513
#define CPF_M_SHADOW_FILLED 33
#define CPF_M_SHADOW_LIFE_SURE 505
#define CPF_M_SHADOW_ENTRIES 16
#define CPF_M_SHADOW_USES_MAX 31
#define CPF_M_DEMAND_FILTER 32
#define CPF_M_LINE_HASHES 4096
#define CPF_M_LATE_MAX 3
#define CPF_M_LATE_TURN 16
#define CPF_M_LATE_SETTLE 24
#define CPF_M_EARLY_MAX 3
#define CPF_M_EARLY_TURN 16
#define CPF_M_LOAD_ID_MASK 0x7F
#define CPF_M_FILL_STARTS 16
#define CPF_M_RECENT_FILTER 32
#define CPF_M_RECENT_RING 1024
#define CPF_M_MASK_LOG 16
#define CPF_M_HISTOGRAM_GONE 32
#define CPF_M_HISTOGRAM_VIEWS 256
#define CPF_M_HISTOGRAM_GHOSTS 64
#define CPF_M_FILTER_HASHES 65536
#define CPF_M_DEMANDED_SETTLE 3
#define CPF_M_ABORT_SETTLE 4
#define CPF_M_USE_SETTLE 2
#define CPF_M_CAND_SETTLE 51
/* an alias mark reaches the table four cycles after its load at the earliest, one a cycle,
   lowest candidate slot first */
#define CPF_M_ALIAS_SETTLE (4 + CPF_M_CAND)

/* checking windows of the transaction model */
#define CPF_M_MATCH_WINDOW 128
#define CPF_M_SETTLE 64
/* cycles apart within which two duplicate hop candidates can race into the queue */
#define CPF_M_HOP_RACE 64
#define CPF_M_EPOCH_SETTLE 64
#define CPF_M_TRACKER_TICK 16
#define CPF_M_DUP_LIFE 4096
#define CPF_M_TRIGGER_LIMIT 256
#define CPF_M_PATTERN_SETTLE 4
#define CPF_M_VERDICT_SLIP 8

/* model-side storage, larger than the hardware where the model keeps a superset */
#define CPF_M_MODEL_TRACKER 256
#define CPF_M_TRACK_ALTS 32
#define CPF_M_PRED_POOL 32768
#define CPF_M_PRED_HASH 8192
#define CPF_M_XLATE_RING 2048
#define CPF_M_XLATE_HASH 4096
#define CPF_M_ISSUE_HASH 8192
#define CPF_M_DISCARD_RING 512
#define CPF_M_HISTORY 2048
#define CPF_M_REEVAL 64
#define CPF_M_PROBE_FIFO 8
#define CPF_M_READ_HISTORY 8
#define CPF_M_DEMAND_RING 4096
#define CPF_M_SHADOW_RECORDS 16384
#define CPF_M_DEMAND_DELAY 16
#define CPF_M_BASELINE_PENDING 16
#define CPF_M_ALT_TREES 32
#define CPF_M_ALT_EDGES 1024
#define CPF_M_ALT_STEPS 512
#define CPF_M_SP_ALT 16
#define CPF_M_EVICTED 64
/* a verdict sampled at edge v reaches the table from v+1 to v+17 (17-entry verdict fifo) */
#define CPF_M_VERDICT_FIRST 1
#define CPF_M_VERDICT_LAST 17
#define CPF_M_VERDICTS 64
#define CPF_M_ALLOCS 8
/* the block's demand, hop and friendly lookups of a beat fall at most this many edges after
   the model's, and its executor lookups at most CPF_M_SETTLE edges after */
#define CPF_M_RECENT_FILL 4
/* a cycle that the close of the current tree replaces with its idle bound */
#define CPF_M_UNTIL_PENDING (~0ull - 1)

enum { LEVEL_L1 = 0, LEVEL_L2 = 1 };
enum { ENGINE_CORR = 0, ENGINE_STRIDE = 1, ENGINE_STREAM = 2, ENGINE_SPATIAL = 3 };
enum { CLASS_HIGH = 0, CLASS_MID = 1, CLASS_LOW = 2 };
enum { ACTION_ISSUE = 0, ACTION_DEMOTE = 1, ACTION_DROP = 2, ACTION_SHADOW = 3 };
enum { OPERAND_IMM = 0, OPERAND_CHAIN = 1, OPERAND_PREDICTED = 2 };
enum { REC_INSN = 0, REC_TRAP = 1, REC_FLUSH = 2, REC_CONTEXT_SWITCH = 3 };
enum { DEMAND_HIT = 0, DEMAND_MISS = 1, DEMAND_PREFETCH_HIT = 2 };
enum { FILL_FROM_L2 = 0, FILL_FROM_L2_PREFETCHED = 1, FILL_FROM_MEMORY = 2 };
enum { TLB_HIT = 0, TLB_MISS = 1, TLB_FAULT = 2 };
enum { PRED_FREE = 0, PRED_LIVE, PRED_MATCHED, PRED_DONE };
/* level of friendly starts: the entry's, L2 for an early lookup, or either */
enum { EARLY_NONE = 0, EARLY_L2, EARLY_EITHER };

/* reasons an unmatched prediction is accounted for */
enum {
  WHY_CAPACITY = 0,
  WHY_DISCARDED,
  WHY_TLB_MISS,
  WHY_TLB_FAULT,
  WHY_WINDOW,
  WHY_DUPLICATE,
  WHY_THROTTLED,
  WHY_DISABLED,
  WHY_PROBATION,
  WHY_AMBIGUOUS,
  WHY_LATE,
  WHY_COUNT
};

typedef struct {
  uint32_t ctrl;
  uint32_t theta;
  uint32_t epoch;
  uint32_t extract;
  uint32_t conf;
  uint32_t tracker;
  uint32_t arbiter;
  uint32_t baseline;
  uint32_t win[CPF_M_WINDOWS][4];
} cpf_m_regs_t;

typedef struct {
  uint32_t cpc;
  uint32_t pctag;
  int op;
  int word_form;
  int operand;
  int chain_second;
  uint32_t imm;
  int sp_idx;
  int width;
  int sign;
  int target;
} cpf_m_succ_t;

typedef struct {
  int valid;
  cpf_m_succ_t succ;
  int count;
  int prev_valid;
  cpf_m_succ_t prev;
  uint64_t replaced;
  int prev_unsure;
  /* added to a free slot by a tree that the block may not have recorded */
  int unsure;
} cpf_m_slot_t;

typedef struct {
  int valid;
  uint32_t cpc;
  uint32_t pctag;
  int ctx;
  int priv;
  int is_load;
  int width;
  int sign;
  int friendly;
  int level;
  int alias;
  int conf;
  int conf_prev;
  int conf_guess;
  int probation;
  uint64_t conf_changed;
  uint64_t written;
  uint64_t allocated;
  int uncertain;
  int late_low;
  int late_high;
  int late_prev_high;
  uint64_t late_changed;
  int late_pending;
  int early_low;
  int early_high;
  int conf_low;
  int conf_high;
  uint64_t conf_up;
  uint64_t conf_down;
  int probation_unsure;
  int level_alt_valid;
  int level_alt;
  int friendly_alt;
  uint64_t level_settled;
  uint64_t sure_written;
  uint64_t alloc_cycle;
  int alias_unsure;
  /* the block may hold this key in another way of the set */
  int index_unsure;
  /* the block writes a new entry by this cycle */
  uint64_t alloc_until;
  /* late-turn and early-turn counts as the sets of values they can have, and the early-turn
     counts before the lookups of the current beat */
  uint32_t late_turns;
  uint32_t early_turns;
  uint32_t early_base;
  uint64_t early_fill;
  /* Recent bit: set by an edge write since the last clear, or surely set in the block by
     recent_sure by a lookup. The block's bit may differ from the model's until
     recent_unsure_until. */
  int recent;
  int recent_edge;
  uint64_t recent_sure;
  int recent_unsure;
  uint64_t recent_unsure_until;
  cpf_m_slot_t slot[CPF_M_SLOTS];
} cpf_m_ct_t;

typedef struct {
  int valid;
  uint32_t cpc;
  uint32_t count[4];
} cpf_m_sample_t;

enum { SAMPLE_L1_MISS = 0, SAMPLE_L1_PF_HIT, SAMPLE_L2_MISS, SAMPLE_L2_PF_HIT };

typedef struct {
  int valid;
  uint32_t cpc;
  int tag_valid;
  uint32_t pctag;
  int alias;
  int target;
  int friendly;
  int level;
  int use;
  int use_low;
  /* range before the last decrement, seen by loads until it reaches the table */
  int decremented;
  uint64_t decrement_cycle;
  int use_before;
  int use_low_before;
  /* marked by a load that the block may have matched against the old candidates */
  int alias_unsure;
  /* a tag learned before the settle, which the block may not have learned, and the tag of
     the first later load that it may have learned instead */
  int tag_unsure;
  int alt_tag_valid;
  uint32_t alt_pctag;
} cpf_m_cand_t;

typedef struct {
  uint32_t cpc;
  uint32_t pctag;
  int op;
  int word_form;
  int operand;
  int chain_second;
  uint32_t imm;
  int sp_reg;
  int width;
  int sign;
  int is_load;
  int fp;
  int parent;
  int target;
  int friendly;
  int level;
  int on_path;
} cpf_m_node_t;

typedef struct {
  int open;
  int count;
  int nodes;
  int map[CPF_M_REGS];
  int ctx;
  int priv;
  int friendly;
  int level;
  int uncertain;
  int old_cands;
  /* the model's tree has been copied into an alternative one, or this is that copy */
  int forked;
  cpf_m_node_t node[CPF_M_NODE_MAX];
} cpf_m_tree_t;

typedef struct {
  int valid;
  uint32_t cpc;
  uint32_t pctag;
  int reg;
  int ctx;
  uint64_t value;
  int conf;
  uint64_t prev_value;
  int prev_conf;
  uint64_t changed;
  uint64_t alloc_until;
} cpf_m_sp_t;

/* an edge of a tree that the block may have recorded instead of the model's */
typedef struct {
  int valid;
  uint32_t cpc;
  uint32_t pctag;
  int ctx;
  int priv;
  int is_load;
  int width;
  int sign;
  int friendly;
  int level;
  cpf_m_succ_t succ;
  uint64_t written;
} cpf_m_alt_edge_t;

/* a recent confidence verdict, as the model applied it */
typedef struct {
  int valid;
  uint64_t cycle;
  int index;
  int before;
} cpf_m_verdict_t;

/* index of a continuation whose entry only an alternative tree writes */
#define CPF_M_ALT_INDEX (-2)

typedef struct {
  int index;
  uint32_t cpc;
  uint32_t pctag;
  int offset;
  int width;
  int sign;
  int budget;
  int friendly;
  uint32_t mask;
} cpf_m_hop_t;

/* offset histogram of a friendly producer */
typedef struct {
  int valid;
  uint32_t cpc;
  int ctx;
  uint32_t count[8];
  /* Views that hold the same keys are kept as one, so each counter is a range from count to
     count plus spread. */
  uint32_t spread[8];
  uint32_t mask_log[CPF_M_MASK_LOG];
  uint64_t mask_cycle[CPF_M_MASK_LOG];
  int mask_changes;
} cpf_m_histogram_t;

/* The whole histogram as the block may hold it. The loads of one commit cycle count in the
   next, so they wait in pending. */
typedef struct {
  cpf_m_histogram_t entry[CPF_M_HISTOGRAM];
  uint64_t lane_cycle;
  int lanes;
  int pending;
  uint32_t pending_cpc[2];
  int pending_ctx[2];
  int pending_word[2];
  int alloc;
  uint64_t alloc_cycle;
  /* other entries that the block may have allocated in that cycle, or none at all */
  uint32_t alloc_also;
  int alloc_none;
  /* key that the entry taken in alloc_cycle held before, still matched in the next cycle */
  int alloc_old_valid;
  uint32_t alloc_old_cpc;
  int alloc_old_ctx;
  /* still matches loads against the candidates of the last selection */
  int old_cands;
  /* took in a view past the limit, so the block may hold other keys and counts */
  int lossy;
} cpf_m_histogram_view_t;

/* what every candidate of one trigger shares */
typedef struct {
  uint64_t created;
  int asid;
  int ctx;
  int priv;
  int level;
  int engine;
  int requester;
  int late_report;
  uint64_t fill;
  int probation;
  int root;
  /* set of the root entry when only an alternative tree writes it, otherwise -1 */
  int root_set;
  int ambiguous;
  int guess;
  int predictions;
  uint64_t page;
  uint32_t cpc;
  int alt;
} cpf_m_origin_t;

typedef struct {
  int state;
  int next;
  int filter_next;
  uint32_t filter_hash;
  uint64_t vline;
  uint64_t created;
  uint64_t slack;
  int asid;
  int ctx;
  int priv;
  int engine;
  int requester;
  int late_report;
  int level;
  int probation;
  int ambiguous;
  int guess;
  int root;
  int root_set;
  uint32_t line_hash;
  uint64_t demand_mark;
  int late_possible;
  int late_sure;
  int late_pending;
  int demanded;
  uint64_t demanded_cycle;
  uint64_t allowed_request;
  int allowed;
  uint64_t fill;
  int hop_valid;
  int hop_unsure;
  cpf_m_hop_t hop;
  uint32_t cpc;
  int friendly_valid;
  cpf_m_hop_t friendly;
  int tlb_seen;
  int tlb_status;
  uint64_t ppn;
  int window_bad;
  int resolved;
  int shadow_sure;
  uint64_t tlb_cycle;
  int held_sure;
  uint64_t held_writes;
  /* the recent-line filter may have held its hash when its probe was presented */
  int recent_filtered;
  /* cycle of the first response that translated it, 0 before */
  uint64_t hit_cycle;
  /* may have become a track-only entry */
  int track_only;
} cpf_m_pred_t;

typedef struct {
  int valid;
  uint64_t pline;
  int ctx;
  int priv;
  int ambiguous;
  int possible;
  cpf_m_hop_t hop;
  /* continuations and triggers that the block may hold instead of hop */
  int alts;
  cpf_m_hop_t alt[CPF_M_TRACK_ALTS];
  uint64_t allocated;
  uint64_t dropped;
  int unsure;
} cpf_m_track_t;

typedef struct {
  uint64_t vpn;
  uint64_t ppn;
  int asid;
  int priv;
  int status;
  uint64_t cycle;
  uint64_t probed;
  uint64_t probe_mark;
  int next;
} cpf_m_xlate_t;

typedef struct {
  uint64_t key;
  uint64_t cycle;
  uint64_t pline;
  int valid;
} cpf_m_issue_t;

typedef struct {
  int valid;
  uint32_t cpc;
  uint64_t last;
  int64_t stride;
  int conf;
} cpf_m_stride_t;

/* a stride trigger waiting for its judgement two cycles after its access */
typedef struct {
  uint64_t addr;
  int64_t step;
  int use;
  int use_read;
  cpf_m_origin_t origin;
} cpf_m_stride_trigger_t;

typedef struct {
  int valid;
  uint64_t page;
  int last;
  int direction;
  int conf;
} cpf_m_stream_t;

/* a stride or stream trigger waiting for the cycle in which it reads the registers */
typedef struct {
  uint64_t due;
  uint64_t addr;
  int64_t step;
  int line;
  int direction;
  cpf_m_origin_t origin;
} cpf_m_baseline_trigger_t;

typedef struct {
  int valid;
  uint32_t tag;
  uint32_t footprint;
  uint32_t cpc;
  int offset;
} cpf_m_generation_t;

typedef struct {
  int valid;
  uint32_t cpc;
  int offset;
  uint32_t footprint;
  int prev_valid;
  uint32_t prev_cpc;
  int prev_offset;
  uint32_t prev_footprint;
  uint64_t stored;
} cpf_m_pattern_t;

typedef struct {
  uint64_t cycle;
  int sp_idx;
  uint64_t value;
  cpf_m_succ_t succ;
  int budget;
  cpf_m_origin_t origin;
} cpf_m_reeval_t;

typedef struct {
  uint64_t vpn;
  int asid;
  int priv;
  uint64_t cycle;
  uint64_t mark;
  uint64_t first;
  uint64_t first_recent;
} cpf_m_probe_t;

/* a demand access waiting to be compared with the queued correlation entries */
typedef struct {
  uint64_t vline;
  uint64_t cycle;
  int ctx;
  int priv;
} cpf_m_demand_t;

/* a candidate of a LOW requester that may have entered the shadow filter */
typedef struct {
  uint64_t seq;
  uint64_t next_seq;
  uint64_t created;
  uint64_t slack;
  uint64_t misses;
  uint64_t matched;
  int inserted;
  uint64_t write_seq;
} cpf_m_shadow_t;

struct cpf_model {
  int commit_width;
  int ct_entries;
  int ct_sets;
  int node_entries;

  uint64_t cycle;
  uint64_t slack;
  cpf_m_regs_t regs;
  cpf_m_regs_t regs_cycle;

  /* ingest */
  int asid;
  int priv;
  int ctx;
  int asid_valid[CPF_M_ASID_MAP];
  int asid_value[CPF_M_ASID_MAP];
  uint64_t asid_age[CPF_M_ASID_MAP];
  uint64_t asid_clock;
  int asid_start_ctx;
  int start_priv;
  int context_pending;
  int asid_allocated;
  int asid_switched;
  int asid_hits;
  uint64_t regfile[CPF_M_REGS];

  /* sample table and candidates */
  cpf_m_sample_t sample[CPF_M_SAMPLE];
  cpf_m_cand_t cand[CPF_M_CAND];
  cpf_m_cand_t cand_old[CPF_M_CAND];
  uint32_t epoch_count;
  uint64_t epoch_end;
  int epoch_seen;
  int selecting;
  int start_guess;
  int hop_unsure;
  uint64_t scan_start;
  cpf_m_sample_t judged[CPF_M_SAMPLE];
  /* THETA in force in the cycle after each entry's scan cycle, which judges the entry */
  uint32_t judged_theta[CPF_M_SAMPLE];
  /* counted events of the current cycle, applied together at the next cycle start */
  int sample_events;
  uint64_t sample_event_cycle;
  uint32_t sample_event_cpc[CPF_M_SAMPLE];
  int sample_event_which[CPF_M_SAMPLE];
  int sample_scan_index;
  uint64_t sample_scan_cycle;
  uint8_t alias_epoch[1024];
  uint64_t alias_sent[1024];
  /* marks of a load that the block may have matched against the old candidates */
  uint8_t alias_unsure[1024];
  /* The model's own histogram takes the new candidates from the end of the scan, and each
     further view switches to them at a later cycle up to the settle. */
  cpf_m_histogram_view_t histogram;
  cpf_m_histogram_view_t histogram_view[CPF_M_HISTOGRAM_VIEWS];
  int histogram_views;
  uint64_t histogram_merged;
  /* entries that the block may hold while no view does, each counting every load of its key
     as possibly counted */
  cpf_m_histogram_t histogram_ghost[CPF_M_HISTOGRAM_GHOSTS];
  int histogram_ghost_head;
  /* histogram entries that a view replaced, with the cycle of the replacement */
  cpf_m_histogram_t histogram_gone[CPF_M_HISTOGRAM_GONE];
  uint64_t histogram_gone_cycle[CPF_M_HISTOGRAM_GONE];
  int histogram_gone_head;
  /* cycle plus one of the last invalidate of each context tag */
  uint64_t ctx_invalidated[CPF_M_ASID_MAP];

  /* detector, and the trees that the block may have opened at triggers the model counts busy */
  cpf_m_tree_t tree;
  cpf_m_tree_t alt_tree[CPF_M_ALT_TREES];
  cpf_m_alt_edge_t alt_edge[CPF_M_ALT_EDGES];
  int alt_edge_head;
  int alt_edges;
  int alt_steps;
  uint64_t trees_alt;
  int fifo_level;
  int fifo_written;
  uint64_t busy_until;
  uint64_t insns;
  uint64_t late_close;

  /* tables */
  cpf_m_ct_t ct[CPF_M_CT_MAX];
  uint64_t ct_order;
  cpf_m_sp_t sp[CPF_M_SP];
  /* states that a source-predictor entry may have in the block: allocated by an alternative
     tree, or allocated by the model's tree at a later edge write */
  cpf_m_sp_t sp_alt[CPF_M_SP_ALT];
  int sp_alt_head;
  int sp_pointer;
  /* allocations left until the entries agree with the block's after an unsure tree */
  int sp_unsure;
  uint64_t sp_consumer_cycle;
  int sp_consumers;
  cpf_m_reeval_t reeval[CPF_M_REEVAL];
  int reeval_head;
  cpf_m_track_t track[CPF_M_MODEL_TRACKER];

  /* baseline engines */
  cpf_m_stride_t stride[CPF_M_STRIDE];
  int stride_pointer;
  int load_use[CPF_M_LOADS];
  int load_change[CPF_M_LOADS];
  int load_probe_count[CPF_M_LOADS];
  cpf_m_stride_trigger_t stride_trigger[CPF_M_STRIDE_PENDING];
  int stride_triggers;
  cpf_m_stream_t stream[CPF_M_STREAM];
  int stream_pointer;
  cpf_m_baseline_trigger_t stream_pending[CPF_M_BASELINE_PENDING];
  int stream_pending_count;
  cpf_m_generation_t generation[CPF_M_SPATIAL_GEN];
  int generation_pointer;
  cpf_m_pattern_t pattern[CPF_M_SPATIAL_PATTERN];
  cpf_m_pattern_t pattern_next[CPF_M_SPATIAL_PATTERN];
  int pattern_pointer;
  int demand_lane;
  int stride_alloc_done;
  int stream_alloc_done;
  int generation_alloc_done;
  int stride_hit_mask;
  int stream_hit_mask;
  int generation_hit_mask;

  /* arbiter view */
  int pressure;
  int accuracy_class[CPF_M_REQUESTERS];
  int accuracy_issued[CPF_M_REQUESTERS];
  int accuracy_used[CPF_M_REQUESTERS];
  int accuracy_used_high[CPF_M_REQUESTERS];
  int accuracy_alt_high[CPF_M_REQUESTERS];
  uint32_t history[CPF_M_HISTORY];

  /* shadow window bounds of a LOW requester */
  uint64_t shadow_candidates[CPF_M_REQUESTERS];
  uint64_t shadow_uses[CPF_M_REQUESTERS];
  int shadow_rise[CPF_M_REQUESTERS];
  int rise_forced[CPF_M_REQUESTERS];
  int rise_used[CPF_M_REQUESTERS];
  uint64_t shadow_head[CPF_M_REQUESTERS][CPF_M_LINE_HASHES];
  cpf_m_shadow_t shadow[CPF_M_SHADOW_RECORDS];
  uint64_t shadow_count;
  uint64_t demand_misses;

  /* exact shadow sampling while every LOW candidate reaches the arbiter alone */
  int shadow_exact[CPF_M_REQUESTERS];
  int shadow_sample[CPF_M_REQUESTERS];
  int shadow_window_inserts[CPF_M_REQUESTERS];
  int shadow_window_uses[CPF_M_REQUESTERS];
  int shadow_last_valid;
  int shadow_last_requester;
  int shadow_last_ends;
  uint64_t shadow_last_created;
  uint64_t shadow_last_slack;
  uint64_t shadow_writes;
  int rise_pending[CPF_M_REQUESTERS];
  uint64_t rise_created[CPF_M_REQUESTERS];
  uint64_t rise_slack[CPF_M_REQUESTERS];
  uint64_t shadow_inserts_sure;
  uint64_t shadow_inserts_possible;
  uint64_t shadow_uses_sure;
  uint64_t shadow_uses_possible;

  /* demand-line filter: every demand access in order, with its sequence number */
  uint32_t demand_hash[CPF_M_DEMAND_RING];
  uint64_t demand_cycle[CPF_M_DEMAND_RING];
  uint64_t demand_count;
  uint64_t demand_last[CPF_M_LINE_HASHES];

  /* demand accesses against queued correlation entries, compared three cycles late */
  cpf_m_demand_t demand_delay[CPF_M_DEMAND_DELAY];
  int demand_delay_head;
  int demand_delay_count;
  uint64_t demand_filter_cycle[CPF_M_FILTER_HASHES];

  /* level rule of the friendly starts being made, and whether the lookup of this beat is sure */
  int early_mode;
  int early_beat;
  int early_beat_sure;
  uint64_t early_events;
  uint64_t early_sure;
  uint64_t early_possible;
  uint64_t late_held_possible;
  uint64_t fill_count;
  uint64_t fill_capacity;
  uint64_t fill_capacity_last;

  /* predictions */
  cpf_m_pred_t pred[CPF_M_PRED_POOL];
  int pred_hash[CPF_M_PRED_HASH];
  int pred_filter[CPF_M_FILTER_HASHES];
  int pred_free;
  int pred_order[CPF_M_PRED_POOL];
  int order_head;
  int order_tail;
  int order_count;

  /* observed translations and issues */
  cpf_m_probe_t probe_fifo[CPF_M_PROBE_FIFO];
  int probe_head;
  int probe_count;
  uint64_t probe_load_cycle;
  uint64_t probe_load_recent;
  int probe_accepted;
  cpf_m_xlate_t xlate[CPF_M_XLATE_RING];
  int xlate_head;
  int xlate_by_ppn[CPF_M_XLATE_HASH];
  cpf_m_issue_t issue_vline[CPF_M_ISSUE_HASH];
  cpf_m_issue_t issue_pline[CPF_M_ISSUE_HASH];
  cpf_m_issue_t retired_vline[CPF_M_ISSUE_HASH];
  uint64_t discard[CPF_M_DISCARD_RING];
  int discard_head;
  int discard_count;
  int request_waiting;
  uint64_t presented;

  /* recent-line filter as the issues show it, and the last translated line of each hash */
  uint64_t recent_vline[CPF_M_RECENT_RING];
  int recent_ctx[CPF_M_RECENT_RING];
  uint64_t recent_requests[CPF_M_RECENT_RING];
  uint64_t recent_count;
  uint64_t translated_vline[CPF_M_FILTER_HASHES];
  int translated_valid[CPF_M_FILTER_HASHES];
  int held_write_done;

  /* counters */
  uint64_t model_event[CPF_M_EVENTS];
  uint64_t dut_event[CPF_M_EVENTS];
  int dut_event_read[CPF_M_EVENTS];
  uint64_t issued_history[CPF_M_READ_HISTORY];
  uint64_t why[WHY_COUNT];
  uint64_t requests;
  uint64_t request_calls;
  uint64_t unpredicted;
  uint64_t cancelled;
  uint64_t cancelled_demanded;
  uint64_t cancelled_late_sure;
  uint64_t register_mismatch;
  uint64_t tlb_response_miss;
  uint64_t tlb_response_fault;
  uint64_t tlb_near_discard;
  uint64_t window_writes;
  uint64_t table_divergence;
  uint64_t trees_uncertain;

  /* bounds of the timing-dependent counters */
  uint64_t trees_sure;
  uint64_t busy_sure;
  uint64_t busy_possible;
  uint64_t job_beats;
  uint64_t job_drops_possible;
  uint64_t hop_sure;
  uint64_t hop_possible;
  uint64_t track_alts_lost;
  uint64_t probation_possible;
  uint64_t trigger_cycle;
  int trigger_seen;
  int trigger_sure;
  int job_unsure;
  uint8_t ct_lost[CPF_M_CT_MAX / CPF_M_CT_WAYS];
  /* keys that a tree the model is unsure of evicted, which the block may still hold */
  cpf_m_ct_t evicted[CPF_M_EVICTED];
  int evicted_head;
  /* recent verdicts and allocations over a full set, whose order the block may swap */
  cpf_m_verdict_t verdict[CPF_M_VERDICTS];
  int verdict_head;
  struct {
    int valid;
    int flagged;
    uint64_t cycle;
    uint64_t until;
    int set;
    int victim;
    int conf[CPF_M_CT_WAYS];
    uint64_t allocated[CPF_M_CT_WAYS];
    /* ways whose recent bit may be set, or clear, at the block's write, and whether the
       write may clear the other ways' bits (1) or leave them (2) */
    int recent_one;
    int recent_zero;
    int clears;
    cpf_m_ct_t old;
  } alloc[CPF_M_ALLOCS];
  int alloc_head;

  /* correlation requests and drops, predicted exactly or only allowed */
  uint64_t corr_request_exact;
  uint64_t corr_request_allowed;
  uint64_t corr_drop_exact;
  uint64_t corr_drop_allowed;
};

/* shared between the unit model and the scoreboard */
void cpf_m_event(cpf_model_t *m, int code, int count);
void cpf_m_epoch_cycle_end(cpf_model_t *m);
void cpf_m_baseline_cycle_end(cpf_model_t *m);
int cpf_m_friendly_capture(const cpf_model_t *m, uint32_t cpc, int ctx, int priv,
                           cpf_m_hop_t *trigger);
uint32_t cpf_m_friendly_masks(const cpf_model_t *m, uint32_t cpc, int ctx, uint64_t since);
int cpf_m_friendly_capture_since(const cpf_model_t *m, uint32_t cpc, int ctx, int priv,
                                 uint64_t since, cpf_m_hop_t *trigger);
void cpf_m_selection_cycle(cpf_model_t *m);
void cpf_m_asid_cycle(cpf_model_t *m);
void cpf_m_context_settle(cpf_model_t *m);
void cpf_m_histogram_cycle(cpf_model_t *m);
void cpf_m_histogram_fork(cpf_model_t *m);
void cpf_m_sample_settle(cpf_model_t *m);
void cpf_m_predict(cpf_model_t *m, const cpf_m_origin_t *origin, uint64_t addr, int hop_valid,
                   const cpf_m_hop_t *hop);
void cpf_m_discard_event(cpf_model_t *m);
int cpf_m_discarded_at(const cpf_model_t *m, uint64_t cycle);
void cpf_m_stride_cycle(cpf_model_t *m);
void cpf_m_scoreboard_reset(cpf_model_t *m);
void cpf_m_scoreboard_cycle(cpf_model_t *m);
void cpf_m_continue(cpf_model_t *m, const uint32_t *data, const cpf_m_track_t *entry, int count);
void cpf_m_confidence(cpf_model_t *m, int root, int change);
void cpf_m_confidence_maybe(cpf_model_t *m, int root);
void cpf_m_late_verdict(cpf_model_t *m, int root, int late, int sure);
void cpf_m_early_event(cpf_model_t *m, int index, int unused);
void cpf_m_corr_drop(cpf_model_t *m, int exact);
void cpf_m_demand_filter(cpf_model_t *m, uint64_t addr);
void cpf_m_demanded_cycle(cpf_model_t *m);
void cpf_m_shadow_demand(cpf_model_t *m, uint64_t addr, int outcome);
int cpf_m_shadow_step(int state);
int cpf_m_shadow_eligible(int state);
int cpf_m_shadow_pick(int state[CPF_M_REQUESTERS], int *pointer,
                      const int requester[CPF_M_SHADOW_INPUTS]);
int cpf_m_rise_pending(const cpf_model_t *m, int requester);
int cpf_m_requester_engine(int requester);
int cpf_m_ct_key_ok(const cpf_model_t *m, int index, uint32_t cpc, uint32_t pctag);
int cpf_m_ct_find_load(const cpf_model_t *m, uint32_t cpc, uint32_t pctag, int ctx, int priv);
int cpf_m_engine_enabled(const cpf_model_t *m, int engine);
int cpf_m_window_ok(const cpf_m_regs_t *regs, uint64_t ppn);
uint64_t cpf_m_tracker_life(const cpf_model_t *m, int longest);

#define CPF_M_FIELD(value, name) (((value) & name##_MASK) >> name##_SHIFT)

#endif
