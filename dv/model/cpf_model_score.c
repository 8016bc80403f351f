#include <stdio.h>
#include <string.h>

#include "cpf_model_state.h"
#include "cpf_regs.h"

#define VLINE_MASK 0x3FFFFFFFFFFull
#define NEVER (~0ull)

static const char *const event_name[CPF_M_EVENTS] = {
    "EV_COMMIT_DROP",  "EV_TREE_ABORT",         "EV_TRIGGER_BUSY",  "EV_POISON",
    "EV_START_FULL",   "EV_SOURCE_UNCONFIDENT", "EV_TABLE_MISS",    "EV_BUDGET",
    "EV_THROTTLED",    "EV_NONCANONICAL",       "EV_CONTEXT",       "EV_PAGE_CROSS",
    "EV_DUP_QUEUE",    "EV_DUP_FILTER",         "EV_QUEUE_FULL",    "EV_TLB_MISS",
    "EV_TLB_FAULT",    "EV_WINDOW",             "EV_TRACKER_FULL",  "EV_HOP_DEMOTED",
    "EV_PROBATION",    "EV_FLUSHED",            "EV_FIRST_PAGE",    "EV_ALIAS",
    "EV_ZERO_CONFIDENCE", "EV_DISABLED",        "EV_ENGINE_FULL",   "EV_ISSUED",
    "EV_CHAIN_START",  "EV_TREE_RECORDED",      "EV_EDGE_WRITTEN",  "EV_HOP_ISSUED",
    "EV_LATE",         "EV_LATE_HELD",          "EV_SHADOW",        "EV_SHADOW_USE",
    "EV_LOAD_SILENCED"};

static const char *const why_name[WHY_COUNT] = {
    "capacity", "discarded", "tlb_miss", "tlb_fault", "window",
    "duplicate", "throttled", "disabled", "probation", "ambiguous", "late"};

static unsigned pred_bucket(uint64_t vline) {
  return (unsigned)((vline ^ (vline >> 13) ^ (vline >> 29)) & (CPF_M_PRED_HASH - 1));
}

static unsigned issue_slot(uint64_t key) {
  return (unsigned)((key ^ (key >> 11) ^ (key >> 27) ^ (key >> 43)) & (CPF_M_ISSUE_HASH - 1));
}

static unsigned xlate_bucket(uint64_t ppn) {
  return (unsigned)((ppn ^ (ppn >> 12) ^ (ppn >> 24)) & (CPF_M_XLATE_HASH - 1));
}

static uint64_t vline_key(uint64_t vline, int asid) { return vline | ((uint64_t)asid << 42); }

void cpf_m_scoreboard_reset(cpf_model_t *m) {
  int i;
  for (i = 0; i < CPF_M_PRED_HASH; i++) m->pred_hash[i] = -1;
  for (i = 0; i < CPF_M_FILTER_HASHES; i++) m->pred_filter[i] = -1;
  for (i = 0; i < CPF_M_PRED_POOL; i++) {
    m->pred[i].state = PRED_FREE;
    m->pred[i].next = i + 1 < CPF_M_PRED_POOL ? i + 1 : -1;
  }
  m->pred_free = 0;
  m->order_head = 0;
  m->order_tail = 0;
  m->order_count = 0;
  for (i = 0; i < CPF_M_XLATE_HASH; i++) m->xlate_by_ppn[i] = -1;
  for (i = 0; i < CPF_M_REQUESTERS; i++) {
    m->accuracy_class[i] = CLASS_HIGH;
    m->shadow_sample[i] = CPF_M_SHADOW_STATE_IDLE;
  }
}

static int is_corr(int requester) {
  return requester == (int)CPF_REQ_CORR_DEMAND || requester >= (int)CPF_REQ_CORR_FRIENDLY;
}

/* decrement verdict of a response; a friendly-producer chain's DTLB fault sends none */
static int response_decrements(const cpf_m_pred_t *p, int status) {
  if (p->window_bad) return 1;
  return status == TLB_FAULT && p->requester != (int)CPF_REQ_CORR_FRIENDLY;
}

/* pressure, then class and shadow-rise flag of each requester, then whether HIGH is possible */
static uint32_t history_now(const cpf_model_t *m) {
  uint32_t h = (uint32_t)m->pressure;
  int r;
  for (r = 0; r < CPF_M_REQUESTERS; r++) {
    h |= (uint32_t)m->accuracy_class[r] << (2 + 3 * r);
    h |= (uint32_t)(m->shadow_rise[r] != 0) << (4 + 3 * r);
    h |= (uint32_t)(m->accuracy_alt_high[r] != 0) << (20 + r);
  }
  return h;
}

/* demand-line filter */

static void demand_compare(cpf_model_t *m, const cpf_m_demand_t *access);

void cpf_m_demand_filter(cpf_model_t *m, uint64_t addr) {
  uint32_t hash = cpf_model_line_hash((addr >> 6) & VLINE_MASK);
  cpf_m_demand_t *access;
  m->demand_hash[m->demand_count % CPF_M_DEMAND_RING] = hash;
  m->demand_cycle[m->demand_count % CPF_M_DEMAND_RING] = m->cycle;
  m->demand_count++;
  m->demand_last[hash] = m->demand_count;

  if (m->demand_delay_count == CPF_M_DEMAND_DELAY) {
    demand_compare(m, &m->demand_delay[m->demand_delay_head]);
    m->demand_delay_head = (m->demand_delay_head + 1) % CPF_M_DEMAND_DELAY;
    m->demand_delay_count--;
  }
  access = &m->demand_delay[(m->demand_delay_head + m->demand_delay_count) % CPF_M_DEMAND_DELAY];
  access->vline = (addr >> 6) & VLINE_MASK;
  access->cycle = m->cycle;
  access->ctx = m->ctx;
  access->priv = m->priv;
  m->demand_delay_count++;
}

/* shadow filter */

static uint64_t last_discard(const cpf_model_t *m);

static uint64_t free_since(const cpf_model_t *m, uint64_t created, uint64_t slack) {
  return (m->cycle - created) - (m->slack - slack);
}

static void shadow_exact_clear(cpf_model_t *m) {
  int r;
  for (r = 0; r < CPF_M_REQUESTERS; r++) m->shadow_exact[r] = 0;
}

/* a record of a candidate that may have entered the filter, or surely did (inserted) */
static void shadow_record(cpf_model_t *m, int requester, uint64_t created, uint64_t vline,
                          int inserted) {
  uint32_t hash = cpf_model_line_hash(vline);
  uint64_t seq = ++m->shadow_count;
  cpf_m_shadow_t *s = &m->shadow[(seq - 1) % CPF_M_SHADOW_RECORDS];
  s->seq = seq;
  s->next_seq = m->shadow_head[requester][hash];
  s->created = created;
  s->slack = m->slack;
  s->misses = m->demand_misses;
  s->matched = 0;
  s->inserted = inserted;
  s->write_seq = m->shadow_writes;
  m->shadow_head[requester][hash] = seq;
  if (inserted) {
    m->shadow_inserts_sure++;
  } else {
    m->shadow_inserts_possible++;
  }
}

/* one step of a sample state, the shift of x^7 + x^6 + 1 */
int cpf_m_shadow_step(int state) {
  return ((state << 1) & CPF_M_SHADOW_STATE_IDLE) | (((state >> 6) ^ (state >> 5)) & 1);
}

int cpf_m_shadow_eligible(int state) { return (state >> 3) == 0xF; }

/* One cycle of the shadow pick. Each input holds the requester of its shadow candidate, or -1.
   Eligibility is judged on the states of the cycle before any of them moves. Returns the input
   whose candidate enters the filter, or -1. */
int cpf_m_shadow_pick(int state[CPF_M_REQUESTERS], int *pointer,
                      const int requester[CPF_M_SHADOW_INPUTS]) {
  int kept[CPF_M_REQUESTERS] = {0};
  int steps[CPF_M_REQUESTERS] = {0};
  int entered = -1;
  int i;
  int r;

  for (i = 0; i < CPF_M_SHADOW_INPUTS && entered < 0; i++) {
    int input = (*pointer + i) % CPF_M_SHADOW_INPUTS;
    if (requester[input] >= 0 && cpf_m_shadow_eligible(state[requester[input]])) entered = input;
  }
  for (i = 0; i < CPF_M_SHADOW_INPUTS; i++) {
    r = requester[i];
    if (r < 0) continue;
    kept[r] = cpf_m_shadow_eligible(state[r]) && (entered < 0 || requester[entered] != r);
    steps[r]++;
  }

  /* a requester whose eligible candidates all lost keeps its turn */
  for (r = 0; r < CPF_M_REQUESTERS; r++)
    for (i = 0; !kept[r] && i < steps[r]; i++) state[r] = cpf_m_shadow_step(state[r]);
  if (entered >= 0) *pointer = (entered + 1) % CPF_M_SHADOW_INPUTS;
  return entered;
}

/* a candidate alone in its cycle enters whenever its state is eligible, wherever the pointer is */
static int shadow_alone(cpf_model_t *m, int requester) {
  int inputs[CPF_M_SHADOW_INPUTS];
  int pointer = 0;
  int i;
  for (i = 0; i < CPF_M_SHADOW_INPUTS; i++) inputs[i] = -1;
  inputs[0] = requester;
  return cpf_m_shadow_pick(m->shadow_sample, &pointer, inputs) >= 0;
}

/* The block samples about one shadow candidate in 16 of each requester. When every candidate
   of a LOW requester reaches the arbiter alone, which the model takes as made a whole match
   window after the last LOW candidate of any requester, the model follows its sample state,
   inserts and window exactly, and the 16th insert of a window decides the rise. */
static int shadow_candidate(cpf_model_t *m, const cpf_m_origin_t *origin, uint64_t vline) {
  uint32_t high = CPF_M_FIELD(m->regs.arbiter, CPF_ARBITER_ACCURACY_HIGH);
  uint64_t discard = last_discard(m);
  int r = origin->requester;
  int apart = !m->shadow_last_valid ||
              free_since(m, m->shadow_last_created, m->shadow_last_slack) > CPF_M_MATCH_WINDOW;
  int sure = apart && !origin->ambiguous && !origin->guess && origin->ctx == m->ctx &&
             origin->priv == m->priv &&
             (discard == NEVER || (m->shadow_last_valid
                                       ? discard + CPF_M_CONTEXT_SETTLE < m->shadow_last_created
                                       : discard + CPF_M_CONTEXT_SETTLE < m->cycle));
  int inserted;

  m->shadow_candidates[r]++;
  if (!sure || !m->shadow_exact[r]) shadow_exact_clear(m);
  m->shadow_last_valid = 1;
  m->shadow_last_requester = r;
  m->shadow_last_created = m->cycle;
  m->shadow_last_slack = m->slack;
  m->shadow_last_ends = 0;
  if (!m->shadow_exact[r]) {
    shadow_record(m, r, origin->created, vline, 0);
    return 0;
  }

  inserted = shadow_alone(m, r);
  if (!inserted) return 1;
  m->shadow_writes++;
  shadow_record(m, r, origin->created, vline, 1);
  if (++m->shadow_window_inserts[r] < CPF_M_SHADOW_INSERTS) return 1;

  /* the window ends at this insert */
  m->shadow_last_ends = 1;
  if ((uint32_t)m->shadow_window_uses[r] * CPF_M_SHADOW_INSERTS >= high) {
    m->accuracy_class[r] = CLASS_MID;
    m->shadow_sample[r] = CPF_M_SHADOW_STATE_IDLE;
    m->accuracy_issued[r] = 0;
    m->accuracy_used[r] = 0;
    m->accuracy_used_high[r] = 0;
    m->accuracy_alt_high[r] = 0;
    m->shadow_rise[r] = 0;
    m->rise_forced[r] = 0;
    m->rise_used[r] = 0;
    m->shadow_exact[r] = 0;
    m->rise_pending[r] = 1;
    m->rise_created[r] = m->cycle;
    m->rise_slack[r] = m->slack;
  }
  m->shadow_window_inserts[r] = 0;
  m->shadow_window_uses[r] = 0;
  return 1;
}

/* the candidate of a sure rise may not have reached the arbiter yet */
int cpf_m_rise_pending(const cpf_model_t *m, int requester) {
  return m->rise_pending[requester] &&
         free_since(m, m->rise_created[requester], m->rise_slack[requester]) <= CPF_M_MATCH_WINDOW;
}

/* A use of a surely inserted record is sure once the fill count must be 2 and the entry can
   neither have expired nor been written over. Any other match of such a record, or a use while
   the insert that ends the window may still be on its way, leaves the window unknown. */
static void shadow_exact_match(cpf_model_t *m, int r, const cpf_m_shadow_t *s, int outcome) {
  int filled = free_since(m, s->created, s->slack) > CPF_M_MATCH_WINDOW + CPF_M_SHADOW_FILLED;
  int alive = m->demand_misses - s->misses < CPF_M_SHADOW_LIFE_SURE &&
              m->shadow_writes - s->write_seq < CPF_M_SHADOW_ENTRIES;
  int pending = m->shadow_last_valid && m->shadow_last_requester == r && m->shadow_last_ends &&
                free_since(m, m->shadow_last_created, m->shadow_last_slack) <= CPF_M_MATCH_WINDOW;
  if (!filled || !alive) {
    m->shadow_exact[r] = 0;
  } else if (outcome == DEMAND_MISS && pending) {
    m->shadow_exact[r] = 0;
  } else if (outcome == DEMAND_MISS) {
    if (m->shadow_window_uses[r] < CPF_M_SHADOW_USES_MAX) m->shadow_window_uses[r]++;
    m->shadow_uses_sure++;
  }
}

/* The insert cycle of a candidate is not visible, only that it lies between its trigger and
   the end of its match window. A record therefore gives a use to a demand miss from 18 cycles
   after its trigger, is taken by any access once it must have been inserted, and expires
   after 513 demand misses counted from the latest insert that the window allows. */
void cpf_m_shadow_demand(cpf_model_t *m, uint64_t addr, int outcome) {
  uint32_t hash = cpf_model_line_hash((addr >> 6) & VLINE_MASK);
  int r;

  for (r = 0; r < CPF_M_REQUESTERS; r++) {
    uint64_t *link = &m->shadow_head[r][hash];
    if (m->accuracy_class[r] != CLASS_LOW) continue;
    while (*link != 0) {
      cpf_m_shadow_t *s = &m->shadow[(*link - 1) % CPF_M_SHADOW_RECORDS];
      uint64_t busy = m->slack - s->slack;
      uint64_t free_cycles = (m->cycle - s->created) - busy;
      uint64_t life = CPF_M_SHADOW_LIFE + 2 * (CPF_M_MATCH_WINDOW + busy);
      int done = 0;

      /* older records of the line are overwritten or have expired too */
      if (s->seq != *link || m->demand_misses - s->misses >= life) {
        *link = 0;
        break;
      }
      if (s->matched != 0 && s->matched != m->cycle + 1) {
        done = 1;
      } else {
        if (s->inserted && m->shadow_exact[r]) shadow_exact_match(m, r, s, outcome);
        if (outcome == DEMAND_MISS && m->cycle >= s->created + CPF_M_SHADOW_FILL) {
          if (m->shadow_uses[r] < 0xFFFF) m->shadow_uses[r]++;
          m->shadow_uses_possible++;
          done = 1;
        } else if (free_cycles > CPF_M_MATCH_WINDOW) {
          /* the other lane of this cycle can still make the match a use */
          s->matched = m->cycle + 1;
        }
      }
      if (done) {
        *link = s->next_seq;
      } else {
        link = &s->next_seq;
      }
    }
  }
  if (outcome == DEMAND_MISS) m->demand_misses++;
}

/* A demand access that was in the filter before the candidate existed and that fewer than
   32 later accesses had pushed out by the probe of its page must have dropped it. */
static int demand_filter_sure(const cpf_model_t *m, const cpf_m_pred_t *p, uint64_t probe_mark) {
  uint64_t first = probe_mark > CPF_M_DEMAND_FILTER - 1 ? probe_mark - (CPF_M_DEMAND_FILTER - 1) : 0;
  uint64_t seq;
  if (probe_mark > m->demand_count) probe_mark = m->demand_count;
  if (m->demand_count - first > CPF_M_DEMAND_RING) return 0;
  for (seq = first; seq < probe_mark; seq++) {
    if (m->demand_hash[seq % CPF_M_DEMAND_RING] == p->line_hash &&
        m->demand_cycle[seq % CPF_M_DEMAND_RING] + 3 <= p->created)
      return 1;
  }
  return 0;
}

/* a demand access of the line was within the filter's depth when the candidate was made,
   or came after it */
static int demand_filter_possible(const cpf_model_t *m, const cpf_m_pred_t *p) {
  uint64_t last = m->demand_last[p->line_hash];
  return last != 0 && last + CPF_M_DEMAND_FILTER > p->demand_mark;
}

/* late counter of a table entry, kept as bounds */
void cpf_m_late_verdict(cpf_model_t *m, int root, int late, int sure) {
  cpf_m_ct_t *e;
  if (root < 0) return;
  e = &m->ct[root];

  /* the block's counter takes the verdict some cycles later */
  if (e->late_changed == 0 || m->cycle - e->late_changed > CPF_M_LATE_SETTLE ||
      e->late_high > e->late_prev_high)
    e->late_prev_high = e->late_high;
  e->late_changed = m->cycle;
  if (late) {
    if (e->late_high < CPF_M_LATE_MAX) e->late_high++;
    if (sure && e->late_low < CPF_M_LATE_MAX) e->late_low++;
  } else {
    if (e->late_high > 0) e->late_high--;
    if (e->late_low > 0) e->late_low--;
  }
}

/* A demanded entry sends its late verdict when the block drops it, which the ports show only
   for a presented request. Until the prediction is settled its entry's counter may be one
   higher than the model's upper bound. */
static void late_pending_set(cpf_model_t *m, cpf_m_pred_t *p) {
  if (p->late_pending || p->root < 0) return;
  p->late_pending = 1;
  m->ct[p->root].late_pending++;
}

static void late_pending_clear(cpf_model_t *m, cpf_m_pred_t *p) {
  if (!p->late_pending) return;
  p->late_pending = 0;
  if (p->root >= 0 && m->ct[p->root].late_pending > 0) m->ct[p->root].late_pending--;
}

/* demanded entries */

/* A demand access sampled at edge t is compared in cycle t+1 with the live correlation entries
   by filter hash and current context tag, so a request accepted from edge t+3 carries cancel.
   The model applies the access in cycle t+3, before the requests of that cycle are checked. It
   does not see when an entry is inserted, so it marks every prediction made by edge t. */
static void demand_compare(cpf_model_t *m, const cpf_m_demand_t *access) {
  uint32_t hash = cpf_model_filter_hash(access->vline, (uint32_t)access->ctx);
  int i;

  m->demand_filter_cycle[hash] = access->cycle + 1;
  for (i = m->pred_filter[hash]; i >= 0; i = m->pred[i].filter_next) {
    cpf_m_pred_t *p = &m->pred[i];
    if (p->state != PRED_LIVE || p->filter_hash != hash || p->probation ||
        !is_corr(p->requester) || p->created > access->cycle || p->ctx != access->ctx ||
        p->priv != access->priv)
      continue;
    p->demanded = 1;
    p->demanded_cycle = access->cycle;
    if (p->late_report && !p->late_sure) late_pending_set(m, p);
  }
}

void cpf_m_demanded_cycle(cpf_model_t *m) {
  while (m->demand_delay_count > 0) {
    const cpf_m_demand_t *access = &m->demand_delay[m->demand_delay_head];
    if (access->cycle + CPF_M_DEMANDED_SETTLE > m->cycle) break;
    demand_compare(m, access);
    m->demand_delay_head = (m->demand_delay_head + 1) % CPF_M_DEMAND_DELAY;
    m->demand_delay_count--;
  }
}

void cpf_m_discard_event(cpf_model_t *m) {
  int last = (m->discard_head + CPF_M_DISCARD_RING - 1) % CPF_M_DISCARD_RING;
  if (m->discard_count > 0 && m->discard[last] == m->cycle) return;
  m->discard[m->discard_head] = m->cycle;
  m->discard_head = (m->discard_head + 1) % CPF_M_DISCARD_RING;
  if (m->discard_count < CPF_M_DISCARD_RING) m->discard_count++;
}

int cpf_m_discarded_at(const cpf_model_t *m, uint64_t cycle) {
  int i;
  for (i = 1; i <= m->discard_count; i++) {
    uint64_t t = m->discard[(m->discard_head + CPF_M_DISCARD_RING - i) % CPF_M_DISCARD_RING];
    if (t == cycle) return 1;
    if (t < cycle) return 0;
  }
  return 0;
}

/* first discard event at or after a cycle (strictly after when strict is set) */
static uint64_t discard_after(const cpf_model_t *m, uint64_t cycle, int strict) {
  uint64_t first = NEVER;
  int i;
  for (i = 1; i <= m->discard_count; i++) {
    uint64_t t = m->discard[(m->discard_head + CPF_M_DISCARD_RING - i) % CPF_M_DISCARD_RING];
    if (t < cycle || (strict && t == cycle)) break;
    first = t;
  }
  return first;
}

static uint64_t last_discard(const cpf_model_t *m) {
  if (m->discard_count == 0) return NEVER;
  return m->discard[(m->discard_head + CPF_M_DISCARD_RING - 1) % CPF_M_DISCARD_RING];
}

/* latest discard event that can cancel a request accepted at this edge, sampled two edges or
   more before it */
static uint64_t cancelling_discard(const cpf_model_t *m) {
  int i;
  for (i = 1; i <= m->discard_count; i++) {
    uint64_t t = m->discard[(m->discard_head + CPF_M_DISCARD_RING - i) % CPF_M_DISCARD_RING];
    if (t + 2 <= m->cycle) return t;
  }
  return NEVER;
}

/* issued-line memory, a direct-mapped cache that only serves explanations */

static void issue_record(cpf_m_issue_t *table, uint64_t key, uint64_t cycle, uint64_t pline) {
  cpf_m_issue_t *slot = &table[issue_slot(key)];
  slot->key = key;
  slot->cycle = cycle;
  slot->pline = pline;
  slot->valid = 1;
}

static const cpf_m_issue_t *issue_find(const cpf_m_issue_t *table, uint64_t key) {
  const cpf_m_issue_t *slot = &table[issue_slot(key)];
  return slot->valid && slot->key == key ? slot : NULL;
}

/* tracker of the model, a superset of the hardware's */

static int trigger_same(const cpf_m_hop_t *a, const cpf_m_hop_t *b) {
  return a->index == b->index && a->cpc == b->cpc && a->pctag == b->pctag &&
         a->offset == b->offset && a->width == b->width && a->sign == b->sign &&
         a->budget == b->budget && a->friendly == b->friendly && a->mask == b->mask;
}

static int tracker_holds(const cpf_m_track_t *t, const cpf_m_hop_t *hop) {
  int i;
  if (trigger_same(&t->hop, hop)) return 1;
  for (i = 0; i < t->alts; i++)
    if (trigger_same(&t->alt[i], hop)) return 1;
  return 0;
}

static void tracker_add_alt(cpf_model_t *m, cpf_m_track_t *t, const cpf_m_hop_t *hop) {
  if (tracker_holds(t, hop)) return;
  if (t->alts < CPF_M_TRACK_ALTS) {
    t->alt[t->alts++] = *hop;
  } else {
    m->track_alts_lost++;
  }
}

static int tracker_allocate(cpf_model_t *m, uint64_t pline, const cpf_m_hop_t *hop, int ctx,
                            int priv) {
  int i;
  int slot = -1;
  int live = 0;
  uint64_t oldest = NEVER;

  /* The block discards an allocation of another context tag or privilege than the current one,
     such as that of a request accepted just after a switch, so the entry is freed at once and
     never takes a later allocation of its line. */
  int stale = ctx != m->ctx || priv != m->priv;
  for (i = 0; i < CPF_M_MODEL_TRACKER; i++)
    if (m->track[i].valid && m->track[i].dropped == 0) live++;
  for (i = 0; i < CPF_M_MODEL_TRACKER && slot < 0 && !stale; i++)
    if (m->track[i].valid && m->track[i].dropped == 0 && m->track[i].pline == pline) slot = i;

  /* A merge keeps a continuation and takes one over a friendly trigger. Which allocation
     comes first depends on queue timing, so every other one is kept as a guess. */
  if (slot >= 0) {
    cpf_m_track_t *t = &m->track[slot];
    if (!tracker_holds(t, hop)) {
      if (t->hop.friendly && !hop->friendly) {
        cpf_m_hop_t friendly = t->hop;
        t->hop = *hop;
        tracker_add_alt(m, t, &friendly);
      } else {
        tracker_add_alt(m, t, hop);
      }
    }
    t->ambiguous = 1;
    t->possible = 0;
    t->allocated = m->cycle;
    t->unsure |= live > CPF_M_TRACKER;
    return slot;
  }

  for (i = 0; i < CPF_M_MODEL_TRACKER && slot < 0; i++)
    if (!m->track[i].valid || m->track[i].dropped != 0) slot = i;
  for (i = 0; i < CPF_M_MODEL_TRACKER && slot < 0; i++)
    if (m->track[i].allocated < oldest) oldest = m->track[i].allocated;
  for (i = 0; i < CPF_M_MODEL_TRACKER && slot < 0; i++)
    if (m->track[i].allocated == oldest) slot = i;
  m->track[slot].valid = 1;
  m->track[slot].pline = pline;
  m->track[slot].hop = *hop;
  m->track[slot].alts = 0;
  m->track[slot].ctx = ctx;
  m->track[slot].priv = priv;
  m->track[slot].ambiguous = 0;
  m->track[slot].possible = 0;
  m->track[slot].allocated = m->cycle;
  m->track[slot].dropped = stale ? m->cycle : 0;
  m->track[slot].unsure = live >= CPF_M_TRACKER;
  return slot;
}

/* predictions */

void cpf_m_corr_drop(cpf_model_t *m, int exact) {
  if (exact) {
    m->corr_drop_exact++;
  } else {
    m->corr_drop_allowed++;
  }
}

static void pred_unlink(cpf_model_t *m, int index) {
  unsigned bucket = pred_bucket(m->pred[index].vline);
  int *link = &m->pred_hash[bucket];
  while (*link >= 0) {
    if (*link == index) {
      *link = m->pred[index].next;
      break;
    }
    link = &m->pred[*link].next;
  }
  link = &m->pred_filter[m->pred[index].filter_hash];
  while (*link >= 0) {
    if (*link == index) {
      *link = m->pred[index].filter_next;
      break;
    }
    link = &m->pred[*link].filter_next;
  }
  m->pred[index].state = PRED_FREE;
  m->pred[index].next = m->pred_free;
  m->pred_free = index;
}

/* 1 when the level follows from the class history, 2 when only a shadow rise explains it */
static int history_allows(const cpf_model_t *m, const cpf_m_pred_t *p, int level, int *throttled) {
  uint64_t first = p->created >= 2 ? p->created - 2 : 0;
  uint64_t k;
  int allowed = 0;
  int r = p->requester;
  if (m->cycle >= CPF_M_HISTORY && first < m->cycle - CPF_M_HISTORY + 1)
    first = m->cycle - CPF_M_HISTORY + 1;
  if (throttled != NULL) *throttled = 0;
  for (k = first; k <= m->cycle; k++) {
    uint32_t h = k == m->cycle ? history_now(m) : m->history[k % CPF_M_HISTORY];
    int pressure = (int)(h & 3);
    int accuracy = (int)((h >> (2 + 3 * r)) & 3);
    int rise = (int)((h >> (4 + 3 * r)) & 1);
    int alt_high = (int)((h >> (20 + r)) & 1);
    int action = cpf_model_action(pressure, accuracy);
    if (action == ACTION_ISSUE && level == p->level) allowed = 1;
    if (action == ACTION_DEMOTE && level == LEVEL_L2) allowed = 1;
    if ((action == ACTION_DROP || action == ACTION_SHADOW) && throttled != NULL) *throttled = 1;

    /* a LOW requester can have risen to MID since its last issue */
    if (action == ACTION_SHADOW && rise && !allowed) {
      int mid = cpf_model_action(pressure, CLASS_MID);
      if ((mid == ACTION_ISSUE && level == p->level) || (mid == ACTION_DEMOTE && level == LEVEL_L2))
        allowed = 2;
    }

    /* a window that ended on a used count the model knows only as a range may have set HIGH */
    if (alt_high && allowed != 1) {
      int top = cpf_model_action(pressure, CLASS_HIGH);
      if ((top == ACTION_ISSUE && level == p->level) || (top == ACTION_DEMOTE && level == LEVEL_L2))
        allowed = action == ACTION_SHADOW ? 2 : 1;
    }
  }
  return allowed;
}

static int pred_killed(const cpf_model_t *m, const cpf_m_pred_t *p) {
  uint64_t t = discard_after(m, p->created, 1);
  return t != NEVER && t + CPF_M_CONTEXT_SETTLE <= m->cycle;
}

static void pred_account(cpf_model_t *m, cpf_m_pred_t *p) {
  int why;
  int throttled = 0;
  const cpf_m_issue_t *issued = issue_find(m->issue_vline, vline_key(p->vline, p->asid));

  (void)history_allows(m, p, p->level, &throttled);
  if (p->probation) {
    why = WHY_PROBATION;
  } else if (discard_after(m, p->created, 0) != NEVER) {
    why = WHY_DISCARDED;
  } else if (p->tlb_seen && p->tlb_status == TLB_MISS) {
    why = WHY_TLB_MISS;
  } else if (p->tlb_seen && p->tlb_status == TLB_FAULT) {
    why = WHY_TLB_FAULT;
  } else if (p->tlb_seen && p->window_bad) {
    why = WHY_WINDOW;
  } else if ((issued != NULL && issued->cycle + CPF_M_DUP_LIFE >= p->created) ||
             p->recent_filtered ||
             (p->tlb_seen && p->tlb_status == TLB_HIT &&
              issue_find(m->issue_pline, (p->ppn << 6) | (p->vline & 63)) != NULL &&
              issue_find(m->issue_pline, (p->ppn << 6) | (p->vline & 63))->cycle + CPF_M_DUP_LIFE >=
                  p->created)) {
    why = WHY_DUPLICATE;
  } else if (throttled) {
    why = WHY_THROTTLED;
  } else if (!cpf_m_engine_enabled(m, p->engine)) {
    why = WHY_DISABLED;
  } else if (is_corr(p->requester) && !p->probation &&
             (demand_filter_possible(m, p) || p->demanded)) {
    why = WHY_LATE;
  } else if (p->ambiguous) {
    why = WHY_AMBIGUOUS;
  } else {
    why = WHY_CAPACITY;
    if (p->fill != 0 && p->fill != m->fill_capacity_last) {
      m->fill_capacity++;
      m->fill_capacity_last = p->fill;
    }
  }
  m->why[why]++;

  /* A drop is exact when the model is sure the block made the candidate and sure of its
     reason. A capacity, duplicate or throttling drop is only explained by the counters. */
  if (is_corr(p->requester)) {
    int known = !p->ambiguous && !p->guess;
    int sure_reason = why == WHY_DISCARDED || (why == WHY_LATE && p->late_sure) ||
                      (why == WHY_THROTTLED && p->shadow_sure) ||
                      ((why == WHY_PROBATION || why == WHY_TLB_MISS || why == WHY_TLB_FAULT ||
                        why == WHY_WINDOW) &&
                       p->resolved);
    cpf_m_corr_drop(m, known && sure_reason);
  }

  /* a late drop of the own path of a demand start raises its entry's late counter, normally
     counted at the probe of its page */
  if (p->late_report && !p->probation && !p->late_possible &&
      (demand_filter_possible(m, p) || p->demanded))
    cpf_m_late_verdict(m, p->root, 1, 0);
}

static void pred_retire_oldest(cpf_model_t *m) {
  int index = m->pred_order[m->order_head];
  cpf_m_pred_t *p = &m->pred[index];
  m->order_head = (m->order_head + 1) % CPF_M_PRED_POOL;
  m->order_count--;
  late_pending_clear(m, p);
  if (p->state == PRED_LIVE) {
    pred_account(m, p);
    /* the line field of a retired entry keeps the cycle the prediction was made */
    issue_record(m->retired_vline, vline_key(p->vline, p->asid) ^ ((uint64_t)p->requester << 58),
                 m->cycle, p->created);
  }
  pred_unlink(m, index);
}

void cpf_m_predict(cpf_model_t *m, const cpf_m_origin_t *origin, uint64_t addr, int hop_valid,
                   const cpf_m_hop_t *hop) {
  cpf_m_origin_t *o = (cpf_m_origin_t *)origin;
  cpf_m_pred_t *p;
  int index;
  int shadow_sure = 0;
  unsigned bucket;

  if (o->predictions >= CPF_M_TRIGGER_LIMIT) return;
  o->predictions++;

  /* insertion checks in the specified order; capacity and duplicates are left to the ports */
  /* Chains run whatever the enables are, and the arbiter reads the enable only when it groups
     the candidate, so a write that sets it before then lets the candidate through. */
  if (!cpf_m_engine_enabled(m, origin->engine)) {
    cpf_m_event(m, CPF_EV_DISABLED, 1);
    if (origin->engine != ENGINE_CORR) return;
    o->ambiguous = 1;
  }

  /* a LOW requester's candidate can enter the shadow filter */
  if (m->accuracy_class[origin->requester] == CLASS_LOW)
    shadow_sure = shadow_candidate(m, origin, (addr >> 6) & VLINE_MASK);
  if (origin->ctx != m->ctx || origin->priv != m->priv) {
    cpf_m_event(m, CPF_EV_CONTEXT, 1);
    if (origin->engine == ENGINE_CORR) cpf_m_corr_drop(m, !origin->ambiguous && !origin->guess);
    return;
  }
  if (!cpf_model_canonical(addr)) {
    cpf_m_event(m, CPF_EV_NONCANONICAL, 1);
    if (origin->engine == ENGINE_CORR) cpf_m_corr_drop(m, !origin->ambiguous && !origin->guess);
    /* The block judges only the chains it had room to start, so a decrement
       that no port shows leaves the confidence a guess. */
    if (origin->root >= 0 && !origin->guess) {
      cpf_m_confidence(m, origin->root, -1);
      m->ct[origin->root].conf_guess = 1;
      if (m->ct[origin->root].conf_high < 3) m->ct[origin->root].conf_high++;
    }
    return;
  }
  if (cpf_model_first_page(addr)) {
    cpf_m_event(m, CPF_EV_FIRST_PAGE, 1);
    if (origin->engine == ENGINE_CORR) cpf_m_corr_drop(m, !origin->ambiguous && !origin->guess);
    return;
  }
  if (origin->engine != ENGINE_CORR && !CPF_M_FIELD(m->regs.ctrl, CPF_CTRL_PAGE_CROSS_ALLOW) &&
      (addr >> 12) != origin->page) {
    cpf_m_event(m, CPF_EV_PAGE_CROSS, 1);
    return;
  }

  while (m->order_count >= CPF_M_PRED_POOL - 1 || m->pred_free < 0) pred_retire_oldest(m);
  index = m->pred_free;
  p = &m->pred[index];
  m->pred_free = p->next;
  memset(p, 0, sizeof(*p));
  p->state = PRED_LIVE;
  p->vline = (addr >> 6) & VLINE_MASK;
  p->created = origin->created;
  p->slack = m->slack;
  p->asid = origin->asid;
  p->ctx = origin->ctx;
  p->priv = origin->priv;
  p->engine = origin->engine;
  p->requester = origin->requester;
  p->late_report = origin->late_report;
  p->fill = origin->fill;
  p->cpc = origin->cpc;
  p->line_hash = cpf_model_line_hash(p->vline);
  p->demand_mark = m->demand_count;
  p->level = origin->level;
  p->probation = origin->probation;
  p->ambiguous = origin->ambiguous;
  p->guess = origin->guess;
  p->root = origin->root;
  p->shadow_sure = shadow_sure;
  p->root_set = origin->root_set;
  p->hop_valid = hop_valid;
  p->hop_unsure = m->hop_unsure;
  if (hop_valid) p->hop = *hop;

  /* a baseline candidate at L1 records the friendly producer of its trigger */
  if (origin->engine != ENGINE_CORR && origin->level == LEVEL_L1)
    p->friendly_valid = cpf_m_friendly_capture(m, origin->cpc, origin->ctx, origin->priv,
                                               &p->friendly);
  bucket = pred_bucket(p->vline);
  p->next = m->pred_hash[bucket];
  m->pred_hash[bucket] = index;
  p->filter_hash = cpf_model_filter_hash(p->vline, (uint32_t)p->ctx);
  p->filter_next = m->pred_filter[p->filter_hash];
  m->pred_filter[p->filter_hash] = index;
  m->pred_order[m->order_tail] = index;
  m->order_tail = (m->order_tail + 1) % CPF_M_PRED_POOL;
  m->order_count++;

  /* a hop that duplicates a line already issued hands its continuation to the tracker */
  if (hop_valid && !origin->probation && origin->level == LEVEL_L1) {
    const cpf_m_issue_t *issued = issue_find(m->issue_vline, vline_key(p->vline, p->asid));
    if (issued != NULL && issued->cycle + cpf_m_tracker_life(m, 1) >= m->cycle) {
      int slot = tracker_allocate(m, issued->pline, hop, origin->ctx, origin->priv);
      m->track[slot].unsure = 1;
    }
  }
}

int cpf_model_predictions(const cpf_model_t *model, uint64_t vline, int requester) {
  int count = 0;
  int index;
  vline &= VLINE_MASK;
  for (index = model->pred_hash[pred_bucket(vline)]; index >= 0; index = model->pred[index].next) {
    const cpf_m_pred_t *p = &model->pred[index];
    if (p->state == PRED_LIVE && p->vline == vline && p->requester == requester) count++;
  }
  return count;
}

/* cycle bookkeeping */

void cpf_model_cycle(cpf_model_t *m, uint64_t cycle) {
  cpf_m_context_settle(m);
  cpf_m_sample_settle(m);
  m->cycle = cycle;
  cpf_m_histogram_cycle(m);
  m->regs_cycle = m->regs;
  cpf_m_stride_cycle(m);
  cpf_m_asid_cycle(m);
  m->stride_alloc_done = 0;
  m->stream_alloc_done = 0;
  m->generation_alloc_done = 0;
  m->stride_hit_mask = 0;
  m->stream_hit_mask = 0;
  m->generation_hit_mask = 0;
  memcpy(m->pattern, m->pattern_next, sizeof(m->pattern));
  cpf_m_selection_cycle(m);
  cpf_m_demanded_cycle(m);

  while (m->order_count > 0) {
    const cpf_m_pred_t *p = &m->pred[m->pred_order[m->order_head]];
    uint64_t free_cycles = (cycle - p->created) - (m->slack - p->slack);
    if (free_cycles <= CPF_M_MATCH_WINDOW) break;
    pred_retire_oldest(m);
  }
}

void cpf_model_port_state(cpf_model_t *m, int request_valid, int probe_valid,
                          int probes_outstanding) {
  uint32_t high = CPF_M_FIELD(m->regs.arbiter, CPF_ARBITER_ACCURACY_HIGH);
  int r;

  cpf_m_context_settle(m);

  cpf_m_epoch_cycle_end(m);
  cpf_m_baseline_cycle_end(m);

  /* A shadow rise needs the 16th insert, which comes at the 218th candidate at the earliest
     (every candidate alone, from the idle state), and enough uses. A kept turn only delays it.
     The uses are summed over every window of the LOW stay. */
  for (r = 0; r < CPF_M_REQUESTERS; r++)
    m->shadow_rise[r] = m->accuracy_class[r] == CLASS_LOW && !m->shadow_exact[r] &&
                        (m->rise_forced[r] ||
                         (m->shadow_candidates[r] >= CPF_M_SHADOW_FIRST_RISE &&
                          m->shadow_uses[r] * CPF_M_SHADOW_INSERTS >= high));

  /* a probe presented after this edge is first presented in this cycle */
  if (!probe_valid || m->probe_accepted) {
    m->probe_load_cycle = m->cycle;
    m->probe_load_recent = m->recent_count;
  }
  m->probe_accepted = 0;

  /* the match window only runs while the queue side is idle */
  if (request_valid || probe_valid || probes_outstanding > 0) m->slack++;

  /* the hardware's detector fifo, drained four records a cycle */
  if (m->tree.open) {
    m->fifo_level += m->fifo_written;
    if (m->fifo_level > CPF_M_DETECT_FIFO - 2 * CPF_M_COMMIT_WIDTH_MAX) m->tree.uncertain = 1;
  }
  m->fifo_level = m->fifo_level > CPF_M_DETECT_WIDTH ? m->fifo_level - CPF_M_DETECT_WIDTH : 0;
  m->fifo_written = 0;

  m->history[m->cycle % CPF_M_HISTORY] = history_now(m);
  m->issued_history[m->cycle % CPF_M_READ_HISTORY] = m->model_event[CPF_EV_ISSUED];
}

/* dtlb */

static void late_probe(cpf_model_t *m, const cpf_m_probe_t *probe);

void cpf_model_probe(cpf_model_t *m, uint64_t vpn, int asid, int priv) {
  cpf_m_probe_t *slot;
  cpf_m_context_settle(m);
  if (m->probe_count >= CPF_M_PROBE_FIFO) return;
  slot = &m->probe_fifo[(m->probe_head + m->probe_count) % CPF_M_PROBE_FIFO];
  slot->vpn = vpn;
  slot->asid = asid & 0xFFFF;
  slot->priv = priv & 3;
  slot->cycle = m->cycle;
  slot->mark = m->demand_count;
  slot->first = m->probe_load_cycle;
  slot->first_recent = m->probe_load_recent;
  m->probe_count++;
  m->probe_accepted = 1;
  late_probe(m, slot);
}

/* A hop candidate whose filter hash matches a translated entry, or any issued line in the
   recent-line filter, becomes a track-only entry. Whether it met them depends on queue timing,
   so its tracker entry is only possible. */
static int track_only_possible(const cpf_model_t *m, const cpf_m_pred_t *p) {
  uint32_t hash = cpf_model_filter_hash(p->vline, (uint32_t)p->ctx);
  uint64_t depth = CPF_M_RECENT_FILTER + CPF_M_PROBE_FIFO;
  uint64_t seq = m->recent_count > depth ? m->recent_count - depth : 0;
  int i;

  for (; seq < m->recent_count; seq++) {
    int slot = (int)(seq % CPF_M_RECENT_RING);
    if (cpf_model_filter_hash(m->recent_vline[slot], (uint32_t)m->recent_ctx[slot]) == hash)
      return 1;
  }

  /* A translated entry of the hop's own line also matches it by hash, because only an
     untranslated one takes the continuation. The hop then has a response of its own after
     that entry's, so an entry translated by this response does not count. */
  for (i = m->pred_hash[pred_bucket(p->vline)]; i >= 0; i = m->pred[i].next) {
    const cpf_m_pred_t *q = &m->pred[i];
    if (q != p && q->state == PRED_LIVE && q->vline == p->vline && q->ctx == p->ctx &&
        !q->probation && q->hit_cycle != 0 && q->hit_cycle < m->cycle && !q->window_bad)
      return 1;
  }

  if (!m->translated_valid[hash] || m->translated_vline[hash] == p->vline) return 0;
  for (i = m->pred_hash[pred_bucket(m->translated_vline[hash])]; i >= 0; i = m->pred[i].next) {
    const cpf_m_pred_t *q = &m->pred[i];
    if (q->state == PRED_LIVE && q->vline == m->translated_vline[hash] && q->ctx == p->ctx &&
        !q->probation && q->tlb_seen && q->tlb_status == TLB_HIT && !q->window_bad)
      return 1;
  }
  return 0;
}

/* an issue recent enough to be in the recent-line filter has the candidate's hash */
static int recent_hash_possible(const cpf_model_t *m, const cpf_m_pred_t *p) {
  uint32_t hash = cpf_model_filter_hash(p->vline, (uint32_t)p->ctx);
  uint64_t depth = CPF_M_RECENT_FILTER + CPF_M_PROBE_FIFO;
  uint64_t seq = m->recent_count > depth ? m->recent_count - depth : 0;
  for (; seq < m->recent_count; seq++) {
    int slot = (int)(seq % CPF_M_RECENT_RING);
    if (cpf_model_filter_hash(m->recent_vline[slot], (uint32_t)m->recent_ctx[slot]) == hash)
      return 1;
  }
  return 0;
}

/* the recent-line filter could hold the candidate's hash in the first cycle of a probe, which
   saw the issues counted up to end */
static int recent_hash_at_probe(const cpf_model_t *m, const cpf_m_pred_t *p, uint64_t end) {
  uint32_t hash = cpf_model_filter_hash(p->vline, (uint32_t)p->ctx);
  uint64_t seq = end > CPF_M_RECENT_FILTER ? end - CPF_M_RECENT_FILTER : 0;
  if (m->recent_count - seq > CPF_M_RECENT_RING) return 1;
  for (; seq < end; seq++) {
    int slot = (int)(seq % CPF_M_RECENT_RING);
    if (cpf_model_filter_hash(m->recent_vline[slot], (uint32_t)m->recent_ctx[slot]) == hash)
      return 1;
  }
  return 0;
}

/* The demand-line filter holds the candidate's line hash in the first cycle in which its probe
   is presented, which saw the accesses sampled before that cycle. */
static int demand_filter_held(const cpf_model_t *m, const cpf_m_pred_t *p, uint64_t first) {
  uint64_t end = m->demand_count;
  uint64_t k;
  while (end > 0 && m->demand_count - end < CPF_M_DEMAND_RING - CPF_M_DEMAND_FILTER &&
         m->demand_cycle[(end - 1) % CPF_M_DEMAND_RING] >= first)
    end--;
  if (m->demand_count - end >= CPF_M_DEMAND_RING - CPF_M_DEMAND_FILTER) return 0;
  for (k = 0; k < CPF_M_DEMAND_FILTER && k < end; k++)
    if (m->demand_hash[(end - 1 - k) % CPF_M_DEMAND_RING] == p->line_hash) return 1;
  return 0;
}

/* The only candidate of a probed page owns the probe, so when it reached the queue for sure and
   its line is surely in the demand-line filter, it is dropped EV_LATE. A candidate that the block
   need not have made counts too, because a probe of its page shows that the block made it. */
static int late_drop_sure(const cpf_model_t *m, const cpf_m_pred_t *p, const cpf_m_probe_t *probe) {
  int throttled = 0;
  int k;
  if (p->guess || p->tlb_seen) return 0;
  if (discard_after(m, p->created, 0) != NEVER) return 0;
  if (!history_allows(m, p, p->level, &throttled) || throttled) return 0;
  if (!cpf_m_engine_enabled(m, p->engine)) return 0;
  if (recent_hash_possible(m, p)) return 0;
  if (p->hop_valid && track_only_possible(m, p)) return 0;
  for (k = 0; k < m->probe_count; k++) {
    const cpf_m_probe_t *other = &m->probe_fifo[(m->probe_head + k) % CPF_M_PROBE_FIFO];
    if (other != probe && other->vpn == probe->vpn && other->asid == probe->asid &&
        other->priv == probe->priv && other->cycle >= p->created)
      return 0;
  }
  return demand_filter_held(m, p, probe->first);
}

/* Every reporting candidate of a probed page may be dropped late in its probe cycle, and its
   late verdict is counted here rather than when it leaves the match window. */
static void late_probe(cpf_model_t *m, const cpf_m_probe_t *probe) {
  cpf_m_pred_t *late[CPF_M_FILL_STARTS];
  cpf_m_pred_t *only = NULL;
  int candidates = 0;
  int count = 0;
  int line;
  int k;

  for (line = 0; line < 64; line++) {
    uint64_t vline = (probe->vpn << 6) | (uint64_t)line;
    int i;
    for (i = m->pred_hash[pred_bucket(vline)]; i >= 0; i = m->pred[i].next) {
      cpf_m_pred_t *p = &m->pred[i];
      if (p->state != PRED_LIVE || p->vline != vline || p->asid != probe->asid ||
          p->priv != probe->priv)
        continue;
      candidates++;
      only = p;
      if (!p->late_report || p->probation || p->late_possible || !is_corr(p->requester) ||
          !demand_filter_possible(m, p))
        continue;
      p->late_possible = 1;
      if (count < CPF_M_FILL_STARTS) {
        late[count++] = p;
      } else {
        cpf_m_late_verdict(m, p->root, 1, 0);
      }
    }
  }
  for (k = 0; k < count; k++) {
    int sure = candidates == 1 && late[k] == only && late_drop_sure(m, only, probe);
    late[k]->late_sure = sure;
    cpf_m_late_verdict(m, late[k]->root, 1, sure);
  }
}

/* A hop candidate surely met a twin of its filter hash when the model is sure that it reached
   the queue at L1 and is the only candidate of its page, and the twin was either issued before
   the candidate was made and fewer than 32 issues ago, or translated before the
   candidate was made and still held by an entry that no check, demand access, event or
   register write can have dropped since. */
static int track_only_sure(const cpf_model_t *m, const cpf_m_pred_t *p) {
  uint32_t hash = cpf_model_filter_hash(p->vline, (uint32_t)p->ctx);
  uint64_t seq = m->recent_count > CPF_M_RECENT_FILTER ? m->recent_count - CPF_M_RECENT_FILTER : 0;
  uint64_t pline = (p->ppn << 6) | (p->vline & 63);
  int throttled = 0;
  int i;

  if (p->ambiguous || p->guess || p->hop_unsure || p->probation) return 0;
  if (p->hop.index < 0 || p->hop.index >= m->ct_entries || m->ct[p->hop.index].uncertain) return 0;
  if (discard_after(m, p->created, 0) != NEVER) return 0;
  if (history_allows(m, p, LEVEL_L1, &throttled) != 1 || throttled) return 0;
  for (i = 0; i < CPF_M_MODEL_TRACKER; i++)
    if (m->track[i].valid && m->track[i].dropped == 0 && m->track[i].pline == pline) return 0;

  for (; seq < m->recent_count; seq++) {
    int slot = (int)(seq % CPF_M_RECENT_RING);
    const cpf_m_issue_t *issued;
    /* every issue writes the filter, also one whose line the model does not know */
    if (m->recent_ctx[slot] != p->ctx ||
        cpf_model_filter_hash(m->recent_vline[slot], (uint32_t)m->recent_ctx[slot]) != hash ||
        m->requests - m->recent_requests[slot] >= CPF_M_RECENT_FILTER)
      continue;
    issued = issue_find(m->issue_vline, vline_key(m->recent_vline[slot], p->asid));
    if (issued != NULL && issued->cycle < p->created) return 1;
  }
  for (i = m->pred_filter[hash]; i >= 0; i = m->pred[i].filter_next) {
    const cpf_m_pred_t *q = &m->pred[i];
    if (q->state == PRED_LIVE && q->vline != p->vline && q->ctx == p->ctx && q->held_sure &&
        q->tlb_cycle < p->created && q->held_writes == m->window_writes && !q->demanded &&
        discard_after(m, q->created, 0) == NEVER)
      return 1;
  }
  return 0;
}

/* the block's track-only entry hands the continuation to the tracker and nothing issues */
static void track_only_keep(cpf_model_t *m, cpf_m_pred_t *p) {
  uint64_t pline = (p->ppn << 6) | (p->vline & 63);
  (void)tracker_allocate(m, pline, &p->hop, p->ctx, p->priv);
  p->state = PRED_MATCHED;
  late_pending_clear(m, p);
  m->why[WHY_DUPLICATE]++;
  cpf_m_corr_drop(m, 1);
}

static void track_only_allocate(cpf_model_t *m, cpf_m_pred_t *p) {
  uint64_t pline = (p->ppn << 6) | (p->vline & 63);
  int slot;
  int i;
  p->track_only = 1;

  /* Two hop candidates of the line with other continuations may both become track-only, and
     the block keeps the one that hands over first, so a live entry keeps this one as a guess. */
  for (i = 0; i < CPF_M_MODEL_TRACKER; i++) {
    cpf_m_track_t *t = &m->track[i];
    if (!t->valid || t->dropped != 0 || t->pline != pline) continue;
    if (tracker_holds(t, &p->hop)) return;
    tracker_add_alt(m, t, &p->hop);
    t->ambiguous = 1;
    p->ambiguous = 1;
    return;
  }
  slot = tracker_allocate(m, pline, &p->hop, p->ctx, p->priv);
  m->track[slot].possible = 1;
  p->ambiguous = 1;
}

/* The ring reuses its oldest entry, which is the last of its bucket's list, and that list
   must end before it, or a reuse at the head of the same bucket would point to itself. */
static void xlate_unlink(cpf_model_t *m, int index) {
  unsigned bucket = xlate_bucket(m->xlate[index].ppn);
  int x = m->xlate_by_ppn[bucket];
  int steps;
  if (x == index) {
    m->xlate_by_ppn[bucket] = -1;
    return;
  }
  for (steps = 0; x >= 0 && steps < CPF_M_XLATE_RING; steps++) {
    if (m->xlate[x].next == index) {
      m->xlate[x].next = -1;
      return;
    }
    x = m->xlate[x].next;
  }
}

void cpf_model_response(cpf_model_t *m, int status, uint64_t ppn) {
  cpf_m_probe_t probe;
  cpf_m_xlate_t *x;
  int index;
  int line;
  int oldest = -1;
  int owners = 0;
  int page_candidates = 0;
  int filtered = 0;
  uint64_t recent;

  cpf_m_context_settle(m);
  recent = last_discard(m);

  if (m->probe_count == 0) return;
  /* the undefined status 3 is a fault */
  if (status != TLB_HIT && status != TLB_MISS) status = TLB_FAULT;
  probe = m->probe_fifo[m->probe_head];
  m->probe_head = (m->probe_head + 1) % CPF_M_PROBE_FIFO;
  m->probe_count--;

  if (status == TLB_MISS) m->tlb_response_miss++;
  if (status == TLB_FAULT) m->tlb_response_fault++;
  /* an entry dropped by a discard from the cycle before its probe was chosen until this
     response leaves the response uncounted */
  if (recent != NEVER && recent + 2 >= probe.first) filtered = 1;

  index = m->xlate_head;
  m->xlate_head = (m->xlate_head + 1) % CPF_M_XLATE_RING;
  x = &m->xlate[index];
  xlate_unlink(m, index);
  x->vpn = probe.vpn;
  x->ppn = ppn;
  x->asid = probe.asid;
  x->priv = probe.priv;
  x->status = status;
  x->cycle = m->cycle;
  x->probed = probe.cycle;
  x->probe_mark = probe.mark;
  x->next = -1;
  if (status == TLB_HIT) {
    unsigned bucket = xlate_bucket(ppn);
    x->next = m->xlate_by_ppn[bucket];
    m->xlate_by_ppn[bucket] = index;
  }

  for (line = 0; line < 64; line++) {
    uint64_t vline = (probe.vpn << 6) | (uint64_t)line;
    int i;
    for (i = m->pred_hash[pred_bucket(vline)]; i >= 0; i = m->pred[i].next) {
      const cpf_m_pred_t *p = &m->pred[i];
      if (p->state == PRED_LIVE && p->vline == vline && p->asid == probe.asid &&
          p->priv == probe.priv)
        page_candidates++;
    }
  }

  for (line = 0; line < 64; line++) {
    uint64_t vline = (probe.vpn << 6) | (uint64_t)line;
    int i;
    for (i = m->pred_hash[pred_bucket(vline)]; i >= 0; i = m->pred[i].next) {
      cpf_m_pred_t *p = &m->pred[i];
      if (p->state != PRED_LIVE || p->vline != vline || p->asid != probe.asid ||
          p->priv != probe.priv)
        continue;
      p->tlb_seen = 1;
      p->tlb_cycle = m->cycle;
      if (status == TLB_HIT && p->hit_cycle == 0) p->hit_cycle = m->cycle;
      p->tlb_status = status;
      p->ppn = ppn;
      p->window_bad = status == TLB_HIT && !cpf_m_window_ok(&m->regs, ppn);
      if (status == TLB_HIT && !p->window_bad && !p->probation) {
        uint32_t hash = cpf_model_filter_hash(vline, (uint32_t)p->ctx);
        int track_only = p->hop_valid && p->level == LEVEL_L1 &&
                         cpf_m_engine_enabled(m, ENGINE_CORR) && track_only_possible(m, p);
        if (track_only && page_candidates == 1 && track_only_sure(m, p)) {
          track_only_keep(m, p);
        } else if (track_only) {
          track_only_allocate(m, p);
        }

        /* an entry that surely passed its checks stays translated until the port shows it */
        p->held_sure = !track_only && page_candidates == 1 && !p->ambiguous && !p->guess &&
                       cpf_m_engine_enabled(m, p->engine) &&
                       discard_after(m, p->created, 0) == NEVER &&
                       !(is_corr(p->requester) && demand_filter_possible(m, p)) &&
                       !recent_hash_at_probe(m, p, probe.first_recent) &&
                       !cpf_model_tracker_live(m, (ppn << 6) | (uint64_t)line);
        p->held_writes = m->window_writes;
        m->translated_vline[hash] = vline;
        m->translated_valid[hash] = 1;
      }
      if (!p->probation && is_corr(p->requester) && demand_filter_possible(m, p)) filtered = 1;
      /* an entry that the recent-line filter drops in its probe cycle discards its response */
      if (!p->probation && recent_hash_at_probe(m, p, probe.first_recent)) {
        filtered = 1;
        p->recent_filtered = 1;
      }
      /* Any probation candidate of the page can be the one the block answered, also when the
         model gives the response to an older candidate or to the confident twin of the same
         chain, so its restore stays possible. */
      if (p->probation && p->root >= 0 && status == TLB_HIT && !p->window_bad) {
        if (m->ct[p->root].conf_high < 1) m->ct[p->root].conf_high = 1;
        m->probation_possible++;
      }
      if (!p->resolved && !p->guess) owners++;
      if (!p->resolved && !p->guess && (oldest < 0 || p->created < m->pred[oldest].created))
        oldest = i;
    }
  }

  /* the response near a discard, or of an entry that a hash filter dropped beside its probe,
     may be discarded */
  if (status != TLB_HIT && filtered) m->tlb_near_discard++;

  /* confidence verdicts go to the oldest unresolved candidate of the page */
  if (oldest >= 0 && !m->pred[oldest].probation && is_corr(m->pred[oldest].requester) &&
      demand_filter_possible(m, &m->pred[oldest])) {
    cpf_m_pred_t *p = &m->pred[oldest];
    p->resolved = 1;
    if (p->root >= 0 && response_decrements(p, status)) cpf_m_confidence_maybe(m, p->root);
  } else if (oldest >= 0 && m->pred[oldest].ambiguous && m->pred[oldest].root >= 0 && owners > 1) {
    /* The block may not have made this candidate, and then the probe is another one's of
       the page, so its decrement or restore is only possible. */
    cpf_m_pred_t *p = &m->pred[oldest];
    p->resolved = 1;
    if (response_decrements(p, status)) {
      cpf_m_confidence_maybe(m, p->root);
    } else if (status == TLB_HIT && m->ct[p->root].conf_high < 1) {
      m->ct[p->root].conf_high = 1;
    }
  } else if (oldest >= 0) {
    cpf_m_pred_t *p = &m->pred[oldest];
    p->resolved = 1;
    if (p->root >= 0 && response_decrements(p, status)) cpf_m_confidence(m, p->root, -1);
    if (p->root >= 0 && p->probation && status == TLB_HIT && !p->window_bad) {
      cpf_m_confidence(m, p->root, 0);
      cpf_m_event(m, CPF_EV_PROBATION, 1);
      m->probation_possible--;
    }

    /* a chain that is only allowed may be a probation chain in the block */
    if (p->root >= 0 && p->ambiguous && !p->probation && status == TLB_HIT && !p->window_bad &&
        m->ct[p->root].conf_high < 1)
      m->ct[p->root].conf_high = 1;
  }
}

/* request port */

/* 1 when the requester enters LOW with no candidate that can still reach the arbiter */
static int accuracy_set(cpf_model_t *m, int requester, int accuracy_class) {
  int quiet = 1;
  if (accuracy_class == CLASS_LOW && m->accuracy_class[requester] != CLASS_LOW) {
    int i;
    m->shadow_candidates[requester] = 0;
    m->shadow_uses[requester] = 0;
    m->shadow_rise[requester] = 0;
    m->shadow_sample[requester] = CPF_M_SHADOW_STATE_IDLE;
    m->shadow_window_inserts[requester] = 0;
    m->shadow_window_uses[requester] = 0;
    m->rise_pending[requester] = 0;
    memset(m->shadow_head[requester], 0, sizeof(m->shadow_head[requester]));

    /* candidates made before the class change can still reach the arbiter after it */
    for (i = 0; i < m->order_count; i++) {
      const cpf_m_pred_t *p = &m->pred[m->pred_order[(m->order_head + i) % CPF_M_PRED_POOL]];
      if (p->state == PRED_LIVE && p->requester == requester) {
        m->shadow_candidates[requester]++;
        shadow_record(m, requester, p->created, p->vline, 0);
        quiet = 0;
      }
    }
  }
  if (accuracy_class != CLASS_LOW) m->shadow_sample[requester] = CPF_M_SHADOW_STATE_IDLE;
  m->accuracy_class[requester] = accuracy_class;
  return quiet;
}

static int accuracy_of(const cpf_model_t *m, int used) {
  uint64_t high = CPF_M_FIELD(m->regs.arbiter, CPF_ARBITER_ACCURACY_HIGH);
  uint64_t low = CPF_M_FIELD(m->regs.arbiter, CPF_ARBITER_ACCURACY_LOW);
  uint64_t scaled = (uint64_t)used * 256;
  if (scaled >= high * CPF_M_ACCURACY_WINDOW) return CLASS_HIGH;
  if (scaled < low * CPF_M_ACCURACY_WINDOW) return CLASS_LOW;
  return CLASS_MID;
}

/* The used count of a window that began at a rise is known only as a range. When its two ends
   give different classes, the lower one is kept and the higher one stays allowed: a possible
   MID is a rise that the next issue shows, and a possible HIGH allows its action for the next
   window. */
static void accuracy_issue(cpf_model_t *m, int requester) {
  int lowest;
  int highest;
  int entering;
  if (++m->accuracy_issued[requester] < CPF_M_ACCURACY_WINDOW) return;
  lowest = accuracy_of(m, m->accuracy_used[requester]);
  highest = accuracy_of(m, m->accuracy_used_high[requester]);
  entering = lowest == CLASS_LOW && m->accuracy_class[requester] != CLASS_LOW;
  if (accuracy_set(m, requester, lowest) && entering && highest == CLASS_LOW)
    m->shadow_exact[requester] = 1;
  m->accuracy_alt_high[requester] = highest == CLASS_HIGH && lowest != CLASS_HIGH;
  m->rise_forced[requester] = lowest == CLASS_LOW && highest != CLASS_LOW;
  m->rise_used[requester] = 0;
  m->accuracy_issued[requester] = 0;
  m->accuracy_used[requester] = 0;
  m->accuracy_used_high[requester] = 0;
}

/* The first issue of a LOW requester shows that a shadow rise happened, which restarted its
   window. The rise is not visible, so the used events since it was first possible may be in
   the new window. A possible HIGH of an unsure window end stays allowed. */
static void accuracy_rise(cpf_model_t *m, int requester) {
  (void)accuracy_set(m, requester, CLASS_MID);
  m->shadow_rise[requester] = 0;
  m->accuracy_issued[requester] = 0;
  m->accuracy_used[requester] = 0;
  m->accuracy_used_high[requester] = m->rise_used[requester];
  m->rise_forced[requester] = 0;
  m->rise_used[requester] = 0;
}

static int continuation_possible(const cpf_model_t *m, const cpf_m_pred_t *p, int level,
                                 int *hop);
static int line_has_hop(const cpf_model_t *m, uint64_t vline, int ctx);

/* live candidates of one line and context, of any requester */
static int line_candidates(const cpf_model_t *m, uint64_t vline, int ctx) {
  int count = 0;
  int i;
  for (i = m->pred_hash[pred_bucket(vline)]; i >= 0; i = m->pred[i].next)
    if (m->pred[i].state == PRED_LIVE && m->pred[i].vline == vline && m->pred[i].ctx == ctx) count++;
  return count;
}

static int hop_same(const cpf_m_hop_t *a, const cpf_m_hop_t *b) {
  return a->index == b->index && a->offset == b->offset && a->width == b->width &&
         a->sign == b->sign && a->budget == b->budget && a->friendly == b->friendly;
}

static void request_matched(cpf_model_t *m, int index, uint64_t pline, int level) {
  cpf_m_pred_t *p = &m->pred[index];
  int attached = 0;
  int attached_track_only = 0;
  int attached_unsure = 0;
  int bare = 0;
  int hop = -1;
  int i;

  /* the own continuation of the only candidate of its line surely leaves with it */
  if (level == LEVEL_L1 && continuation_possible(m, p, level, &hop)) m->hop_possible++;
  if (level == LEVEL_L1 && p->hop_valid && !p->ambiguous && !p->guess &&
      line_candidates(m, p->vline, p->ctx) == 1)
    m->hop_sure++;

  /* another candidate of the line without a continuation may be the one that the block issued */
  for (i = m->pred_hash[pred_bucket(p->vline)]; i >= 0 && p->hop_valid; i = m->pred[i].next) {
    const cpf_m_pred_t *other = &m->pred[i];
    if (other != p && other->state == PRED_LIVE && other->vline == p->vline &&
        other->asid == p->asid && other->ctx == p->ctx && !other->hop_valid && !other->probation)
      bare = 1;
  }

  p->state = PRED_MATCHED;
  late_pending_clear(m, p);
  if (p->root >= 0) cpf_m_confidence(m, p->root, 1);
  if (p->late_report && !p->probation) cpf_m_late_verdict(m, p->root, 0, 1);

  if (!p->hop_valid) {
    /* a duplicate hop candidate of the same full line and context passed its continuation */
    for (i = m->pred_hash[pred_bucket(p->vline)]; i >= 0; i = m->pred[i].next) {
      cpf_m_pred_t *other = &m->pred[i];
      if (other->state == PRED_LIVE && other->vline == p->vline && other->asid == p->asid &&
          other->ctx == p->ctx && other->hop_valid && !other->probation) {
        other->state = PRED_MATCHED;
        cpf_m_corr_drop(m, 0);
        p->hop_valid = 1;
        p->hop = other->hop;
        attached = 1;
        attached_track_only = other->track_only;
        attached_unsure = other->ambiguous || other->guess;
        break;
      }
    }
  }
  if (p->hop_valid && level == LEVEL_L1) {
    int held = cpf_model_tracker_live(m, pline);
    int slot = tracker_allocate(m, pline, &p->hop, p->ctx, p->priv);
    cpf_m_event(m, CPF_EV_HOP_ISSUED, 1);

    /* A continuation that only an alternative tree gives, or that names an entry written by
       a tree the model is unsure of, may be missing in the block. */
    if (p->hop.index == CPF_M_ALT_INDEX ||
        (p->hop.index >= 0 && p->hop.index < m->ct_entries && m->ct[p->hop.index].uncertain))
      m->track[slot].possible = 1;

    /* A hop that became a track-only entry left this request without its continuation, and
       a fill may have consumed the entry that it gave the tracker. */
    if (attached_track_only && !held) m->track[slot].possible = 1;

    /* A continuation that only a candidate the model is unsure of gives may be missing when a
       candidate of the line without one may have been issued instead. */
    if (!held && (attached_unsure || (bare && (p->ambiguous || p->guess))))
      m->track[slot].possible = 1;

    /* The hop may have reached the line only after the entry was translated, and then the
       entry kept its friendly trigger, with any word that qualified from the candidate on. */
    if (attached && p->engine != ENGINE_CORR) {
      cpf_m_hop_t friendly = p->friendly;
      int valid = p->friendly_valid;
      if (!valid) valid = cpf_m_friendly_capture(m, p->cpc, p->ctx, p->priv, &friendly);
      if (valid) {
        friendly.mask |= cpf_m_friendly_masks(m, p->cpc, p->ctx, p->created);
        tracker_add_alt(m, &m->track[slot], &friendly);
        m->track[slot].ambiguous = 1;
      }
    }

    /* The ports do not show which of the duplicate hop candidates of a line reached the
       queue first, and the block keeps the continuation of that one. */
    for (i = m->pred_hash[pred_bucket(p->vline)]; i >= 0; i = m->pred[i].next) {
      const cpf_m_pred_t *other = &m->pred[i];
      if (other == p || other->vline != p->vline || other->asid != p->asid ||
          other->ctx != p->ctx || !other->hop_valid || other->probation ||
          (other->state != PRED_LIVE && other->state != PRED_MATCHED) ||
          other->created + CPF_M_HOP_RACE < p->created ||
          p->created + CPF_M_HOP_RACE < other->created || hop_same(&other->hop, &p->hop))
        continue;
      tracker_add_alt(m, &m->track[slot], &other->hop);
      m->track[slot].ambiguous = 1;
    }
  } else if (p->hop_valid) {
    cpf_m_event(m, CPF_EV_HOP_DEMOTED, 1);
  } else if (level == LEVEL_L1 && p->engine != ENGINE_CORR) {
    /* The block looks the trigger up a cycle after insertion, between the model's lookup at
       the candidate and this issue, so a trigger that differs between the two is a guess. */
    cpf_m_hop_t now;
    int now_valid = cpf_m_friendly_capture_since(m, p->cpc, p->ctx, p->priv, p->created, &now);
    int same = now_valid == p->friendly_valid &&
               (!now_valid || (now.index == p->friendly.index && now.mask == p->friendly.mask));
    if (p->friendly_valid || now_valid) {
      int held = cpf_model_tracker_live(m, pline);
      int slot = tracker_allocate(m, pline, p->friendly_valid ? &p->friendly : &now, p->ctx, p->priv);
      uint64_t since = p->created;
      uint32_t masks;
      int older_bare = 0;

      /* The queue entry may be that of an older duplicate candidate of the line, which may
         have found no trigger. */
      for (i = m->pred_hash[pred_bucket(p->vline)]; i >= 0; i = m->pred[i].next) {
        const cpf_m_pred_t *other = &m->pred[i];
        if (other->state == PRED_LIVE && other->vline == p->vline && other->asid == p->asid &&
            other->ctx == p->ctx && other->requester == p->requester && other->created < since) {
          since = other->created;
          if (!other->friendly_valid) older_bare = 1;
        }
      }
      masks = cpf_m_friendly_masks(m, p->cpc, p->ctx, since);
      if (!same) m->track[slot].ambiguous = 1;

      /* words that qualified at some cycle before the issue may be in the block's mask */
      if (m->track[slot].hop.friendly && m->track[slot].alts == 0 &&
          (masks & ~m->track[slot].hop.mask)) {
        cpf_m_hop_t wider = m->track[slot].hop;
        wider.mask = masks & ~m->track[slot].hop.mask;
        tracker_add_alt(m, &m->track[slot], &wider);
        m->track[slot].ambiguous = 1;
      }
      /* a friendly flag that only a tree the block may have lost gives may find no trigger */
      if (!held && (p->friendly_valid == 2 || now_valid == 2 || older_bare))
        m->track[slot].possible = 1;
    }
  }
}

/* The entry of a request was live from its own DTLB hit until the request was accepted, and
   that hit is no later than the last hit of its page that maps the line. An access of its
   filter hash compared in that time, at least three cycles before the acceptance, must have
   cancelled the request. */
static int demanded_sure(const cpf_m_pred_t *p, const cpf_m_xlate_t *last_hit) {
  return p->demanded && p->demanded_cycle + 1 >= last_hit->cycle;
}

/* An entry that holds a hop continuation is not compared. A request at L2 holds none, because
   a demoted hop loses its continuation and an attach raises the entry to L1. At L1 the entry
   may hold the prediction's own continuation, one that the block's table gives where the
   model's misses, or one handed over by a hop candidate of the same line. */
static int line_has_hop(const cpf_model_t *m, uint64_t vline, int ctx) {
  int i;
  for (i = m->pred_hash[pred_bucket(vline)]; i >= 0; i = m->pred[i].next) {
    const cpf_m_pred_t *other = &m->pred[i];
    if (other->state == PRED_LIVE && other->vline == vline && other->ctx == ctx &&
        other->hop_valid && !other->probation)
      return 1;
  }
  return 0;
}

/* hop is the line's answer of line_has_hop, or -1 before it is asked */
static int continuation_possible(const cpf_model_t *m, const cpf_m_pred_t *p, int level,
                                 int *hop) {
  if (level == LEVEL_L2) return 0;
  if (p->hop_valid || p->hop_unsure) return 1;
  if (*hop < 0) *hop = line_has_hop(m, p->vline, p->ctx);
  return *hop;
}

/* A cancelled correlation request is explained by a demand access of its filter hash. Its late
   verdict is sure only for a single reporting candidate that was surely demanded with no flush,
   context or privilege event since it was made, because such an event may have cancelled the
   request first and then it counts EV_FLUSHED and sends no verdict. */
static int cancel_demanded(cpf_model_t *m, uint64_t ppn, int line, int level, int requester,
                           int asid) {
  cpf_m_pred_t *chosen = NULL;
  const cpf_m_xlate_t *chosen_hit = NULL;
  uint64_t previous = NEVER;
  int candidates = 0;
  int hashed = 0;
  int hop = -1;
  int sure;
  int x;

  for (x = m->xlate_by_ppn[xlate_bucket(ppn)]; x >= 0; x = m->xlate[x].next) {
    const cpf_m_xlate_t *t = &m->xlate[x];
    uint64_t vline;
    uint64_t seen;
    int i;
    if (t->cycle > previous) break;
    previous = t->cycle;
    if (t->ppn != ppn || t->status != TLB_HIT || t->asid != asid) continue;
    vline = (t->vpn << 6) | (uint64_t)line;

    /* a line that the model did not predict needs only a recent access of its hash */
    seen = m->demand_filter_cycle[cpf_model_filter_hash(vline, (uint32_t)m->ctx)];
    if (seen != 0 && seen + CPF_M_DUP_LIFE > m->cycle) hashed = 1;

    for (i = m->pred_hash[pred_bucket(vline)]; i >= 0; i = m->pred[i].next) {
      cpf_m_pred_t *p = &m->pred[i];
      if (p->state != PRED_LIVE || p->vline != vline || p->asid != asid ||
          p->requester != requester || p->priv != t->priv || !p->demanded || p->probation)
        continue;
      if (chosen != p) candidates++;
      if (chosen == NULL) {
        chosen = p;
        chosen_hit = t;
      }
    }
  }
  if (chosen == NULL) return hashed;

  chosen->state = PRED_MATCHED;
  late_pending_clear(m, chosen);
  sure = candidates == 1 && !chosen->ambiguous && !chosen->guess &&
         demanded_sure(chosen, chosen_hit) && !continuation_possible(m, chosen, level, &hop) &&
         discard_after(m, chosen->created, 0) == NEVER;
  cpf_m_corr_drop(m, sure);
  if (chosen->late_report && !chosen->late_sure) {
    cpf_m_late_verdict(m, chosen->root, 1, sure);
    if (sure) m->cancelled_late_sure++;
  }
  return 2;
}

/* The load ID of a correlation request is the index of its root entry. Where the model is
   unsure which way of the set the block gave the root's key, any way of that set is allowed. */
static int root_index_ok(const cpf_model_t *m, const cpf_m_pred_t *p, int load_id) {
  int set = p->root_set;
  if (p->root >= 0) {
    const cpf_m_ct_t *e = &m->ct[p->root];
    if (load_id == p->root) return 1;
    set = p->root / CPF_M_CT_WAYS;
    if (!e->uncertain && !e->index_unsure && !m->ct_lost[set] &&
        e->alloc_cycle + CPF_M_SETTLE < p->created)
      return 0;
  }
  return set >= 0 && load_id < m->ct_entries && load_id / CPF_M_CT_WAYS == set;
}

int cpf_model_request(cpf_model_t *m, uint64_t pline, int level, int requester, int load_id,
                      int asid, int cancel) {
  uint64_t ppn = pline >> 6;
  int line = (int)(pline & 63);
  int result = CPF_CHECK_NO_TRANSLATION;
  int engine;
  int rise = 0;
  int x;
  int load_other = 0;
  uint64_t previous = NEVER;
  uint64_t known_vline = NEVER;

  cpf_m_context_settle(m);

  asid &= 0xFFFF;
  requester &= 7;
  level &= 1;
  load_id &= CPF_M_LOAD_ID_MASK;
  engine = cpf_model_requester_engine(requester);
  m->request_calls++;

  if (cancel) {
    uint64_t t = cancelling_discard(m);
    int demanded = requester < CPF_REQ_COUNT && is_corr(requester)
                       ? cancel_demanded(m, ppn, line, level, requester, asid)
                       : 0;
    m->cancelled++;
    if (demanded) m->cancelled_demanded++;
    if (!demanded && t == NEVER) return CPF_CHECK_CANCEL;
    if (requester < CPF_REQ_COUNT && is_corr(requester) && demanded != 2) cpf_m_corr_drop(m, 0);
    return CPF_CHECK_PREDICTED;
  }

  m->requests++;
  cpf_m_event(m, CPF_EV_ISSUED, 1);
  if (requester == CPF_REQ_STRIDE)
    m->load_change[load_id & (CPF_M_LOADS - 1)] -= CPF_M_LOAD_ISSUE_COST;

  if (!cpf_m_window_ok(&m->regs_cycle, ppn)) {
    result = CPF_CHECK_WINDOW;
  } else if (!(CPF_M_FIELD(m->regs_cycle.ctrl, CPF_CTRL_ENABLE) &&
               ((CPF_M_FIELD(m->regs_cycle.ctrl, CPF_CTRL_ENGINE_ENABLE) >> engine) & 1))) {
    result = CPF_CHECK_DISABLED;
  } else if (requester >= CPF_REQ_COUNT) {
    result = CPF_CHECK_NO_PREDICTION;
  } else {
    for (x = m->xlate_by_ppn[xlate_bucket(ppn)]; x >= 0 && result != CPF_CHECK_PREDICTED;
         x = m->xlate[x].next) {
      const cpf_m_xlate_t *t = &m->xlate[x];
      uint64_t vline;
      int hop = -1;
      int i;
      if (t->cycle > previous) break;
      previous = t->cycle;
      if (t->ppn != ppn || t->status != TLB_HIT || t->asid != asid) continue;
      vline = (t->vpn << 6) | (uint64_t)line;
      if (known_vline == NEVER) known_vline = vline;
      if (result == CPF_CHECK_NO_TRANSLATION) result = CPF_CHECK_NO_PREDICTION;
      for (i = m->pred_hash[pred_bucket(vline)]; i >= 0; i = m->pred[i].next) {
        cpf_m_pred_t *p = &m->pred[i];
        int allowed;
        if (p->state != PRED_LIVE || p->vline != vline || p->asid != asid ||
            p->requester != requester || p->priv != t->priv)
          continue;
        if ((requester == CPF_REQ_STRIDE && (int)(p->cpc % CPF_M_LOADS) != load_id) ||
            (is_corr(requester) && !root_index_ok(m, p, load_id))) {
          load_other = 1;
          continue;
        }
        /* every hit of a hot page leads to the same predictions again */
        if (p->allowed_request != m->request_calls) {
          p->allowed_request = m->request_calls;
          p->allowed = history_allows(m, p, level, NULL);
        }
        allowed = p->allowed;

        /* A hop candidate of the same line that attaches to the untranslated entry raises it
           to L1, so an entry that was queued at L2 can leave at L1. */
        if (!allowed && level == LEVEL_L1 && !p->probation && line_has_hop(m, vline, p->ctx) &&
            history_allows(m, p, LEVEL_L2, NULL))
          allowed = 1;
        if (p->probation) {
          result = CPF_CHECK_PROBATION;
        } else if (pred_killed(m, p)) {
          result = CPF_CHECK_DISCARDED;
        } else if (!allowed) {
          if (result != CPF_CHECK_DISCARDED)
            result = m->accuracy_class[requester] == CLASS_LOW ? CPF_CHECK_SHADOW : CPF_CHECK_LEVEL;
        } else if (is_corr(requester) && demand_filter_sure(m, p, t->probe_mark)) {
          if (result != CPF_CHECK_DISCARDED) result = CPF_CHECK_DEMAND_FILTER;
        } else if (is_corr(requester) && demanded_sure(p, t) &&
                   !continuation_possible(m, p, level, &hop)) {
          if (result != CPF_CHECK_DISCARDED) result = CPF_CHECK_DEMANDED;
        } else {
          if (is_corr(requester) && !p->ambiguous && !p->guess && allowed == 1) {
            m->corr_request_exact++;
          } else if (is_corr(requester)) {
            m->corr_request_allowed++;
          }
          request_matched(m, i, pline, level);
          known_vline = vline;
          rise = allowed == 2;
          result = CPF_CHECK_PREDICTED;
          break;
        }
      }
    }
  }

  if (rise && m->accuracy_class[requester] == CLASS_LOW) accuracy_rise(m, requester);
  if (requester < CPF_REQ_COUNT) accuracy_issue(m, requester);

  if (known_vline != NEVER) {
    issue_record(m->issue_vline, vline_key(known_vline, asid), m->cycle, pline);
    m->recent_vline[m->recent_count % CPF_M_RECENT_RING] = known_vline;
    m->recent_ctx[m->recent_count % CPF_M_RECENT_RING] = m->ctx;
    m->recent_requests[m->recent_count % CPF_M_RECENT_RING] = m->requests;
    m->recent_count++;
  }
  issue_record(m->issue_pline, pline, m->cycle, pline);

  /* a stride request carries the load ID of a trigger of its line, a correlation request the
     index of its root entry, and every other request 0 */
  if (result == CPF_CHECK_NO_PREDICTION && load_other) result = CPF_CHECK_LOAD_ID;
  if (requester == CPF_REQ_STRIDE && load_id >= CPF_M_LOADS) result = CPF_CHECK_LOAD_ID;
  if ((requester == CPF_REQ_STREAM || requester == CPF_REQ_SPATIAL) && load_id != 0)
    result = CPF_CHECK_LOAD_ID;
  if (is_corr(requester) && load_id >= m->ct_entries) result = CPF_CHECK_LOAD_ID;
  if (result != CPF_CHECK_PREDICTED) m->unpredicted++;

  /* a refused correlation request at L1 may carry a continuation, and is counted once as refused */
  if (result != CPF_CHECK_PREDICTED && requester < CPF_REQ_COUNT && is_corr(requester) &&
      level == LEVEL_L1)
    m->hop_possible++;

  /* name a prediction that left the match window unmatched, the usual cause */
  if (result == CPF_CHECK_NO_PREDICTION && known_vline != NEVER) {
    const cpf_m_issue_t *gone =
        issue_find(m->retired_vline, vline_key(known_vline, asid) ^ ((uint64_t)requester << 58));
    if (gone != NULL)
      printf("refmodel: cycle %llu: virtual line 0x%llx of requester %d was predicted at cycle "
             "%llu and left the match window at cycle %llu\n",
             (unsigned long long)m->cycle, (unsigned long long)known_vline, requester,
             (unsigned long long)gone->pline, (unsigned long long)gone->cycle);
    else
      printf("refmodel: cycle %llu: virtual line 0x%llx of requester %d was never predicted\n",
             (unsigned long long)m->cycle, (unsigned long long)known_vline, requester);
  }
  return result;
}

/* end of test */

static int counter_read(const cpf_model_t *m, int code) { return m->dut_event_read[code] != 0; }

static const int bounded_codes[] = {CPF_EV_TLB_MISS,     CPF_EV_TLB_FAULT,      CPF_EV_LATE_HELD,
                                    CPF_EV_HOP_ISSUED,   CPF_EV_TREE_RECORDED,  CPF_EV_TRIGGER_BUSY,
                                    CPF_EV_LOAD_SILENCED};

/* EV_TRIGGER_BUSY: tree triggers inside a tree that both hold, or after a sure trigger of the
   same cycle, must be counted. The others may be, and so may every extractor job that found two
   earlier jobs. */
int cpf_model_event_bounds(const cpf_model_t *m, int code, uint64_t *low, uint64_t *high) {
  switch (code) {
    case CPF_EV_ISSUED:
      *low = m->model_event[CPF_EV_ISSUED];
      *high = *low;
      return 1;
    case CPF_EV_TLB_MISS:
      *high = m->tlb_response_miss;
      *low = *high > m->tlb_near_discard ? *high - m->tlb_near_discard : 0;
      return 1;
    case CPF_EV_TLB_FAULT:
      *high = m->tlb_response_fault;
      *low = *high > m->tlb_near_discard ? *high - m->tlb_near_discard : 0;
      return 1;
    case CPF_EV_LATE_HELD:
      *low = m->model_event[CPF_EV_LATE_HELD];
      *high = *low + m->late_held_possible;
      return 1;
    case CPF_EV_HOP_ISSUED:
      *low = m->hop_sure;
      *high = m->hop_possible;
      return 1;
    case CPF_EV_TREE_RECORDED:
      *low = m->trees_sure;
      *high = m->model_event[CPF_EV_TREE_RECORDED] + m->trees_alt;
      return 1;
    /* ranges given to the tests that pin them, and not compared at the end of every test */
    case CPF_EV_PROBATION:
      *low = m->model_event[CPF_EV_PROBATION];
      *high = *low + m->probation_possible;
      return 1;
    case CPF_EV_SHADOW:
      *low = m->shadow_inserts_sure;
      *high = *low + m->shadow_inserts_possible;
      return 1;
    case CPF_EV_SHADOW_USE:
      *low = m->shadow_uses_sure;
      *high = m->shadow_uses_possible;
      return 1;
    case CPF_EV_LOAD_SILENCED:
      *low = m->model_event[CPF_EV_LOAD_SILENCED];
      *high = *low;
      return 1;
    case CPF_EV_TRIGGER_BUSY:
      *low = m->busy_sure;
      *high = m->busy_sure + m->busy_possible + m->job_drops_possible;
      return 1;
    default:
      *low = 0;
      *high = 0;
      return 0;
  }
}

void cpf_model_corr_tally(const cpf_model_t *m, uint64_t tally[4]) {
  tally[0] = m->corr_request_exact;
  tally[1] = m->corr_request_allowed;
  tally[2] = m->corr_drop_exact;
  tally[3] = m->corr_drop_allowed;
}

int cpf_model_early_bounds(const cpf_model_t *m, int index, int *low, int *high) {
  if (index < 0 || index >= m->ct_entries) return 0;
  *low = m->ct[index].early_low;
  *high = m->ct[index].early_high;
  return 1;
}

void cpf_model_finish(cpf_model_t *m, cpf_model_summary_t *summary) {
  uint64_t mismatches = 0;
  int any_read = 0;
  int code;
  int w;

  while (m->order_count > 0) pred_retire_oldest(m);
  for (code = 0; code < CPF_M_EVENTS; code++) any_read |= counter_read(m, code);

  printf("refmodel: unmatched predictions:");
  for (w = 0; w < WHY_COUNT; w++) printf(" %s=%llu", why_name[w], (unsigned long long)m->why[w]);
  printf("\n");
  printf("refmodel: fills with unexplained predictions=%llu\n",
         (unsigned long long)m->fill_capacity);
  printf("refmodel: cancelled=%llu (after a demand access %llu, sure late verdicts %llu) "
         "uncertain_trees=%llu register_mismatches=%llu\n",
         (unsigned long long)m->cancelled, (unsigned long long)m->cancelled_demanded,
         (unsigned long long)m->cancelled_late_sure, (unsigned long long)m->trees_uncertain,
         (unsigned long long)m->register_mismatch);
  printf("refmodel: early-counter events=%llu early lookups sure=%llu possible=%llu\n",
         (unsigned long long)m->early_events, (unsigned long long)m->early_sure,
         (unsigned long long)m->early_possible);
  printf("refmodel: tracker continuations lost past %d a line=%llu\n", CPF_M_TRACK_ALTS + 1,
         (unsigned long long)m->track_alts_lost);

  if (!any_read) {
    printf("refmodel: mismatch: the event counters were never read over APB, so the drop counts "
           "could not be checked\n");
    mismatches++;
  } else {
    uint64_t capacity = 0;
    uint64_t bound;
    uint64_t busy;
    static const int capacity_codes[4] = {CPF_EV_START_FULL, CPF_EV_TRACKER_FULL,
                                          CPF_EV_QUEUE_FULL, CPF_EV_ENGINE_FULL};
    int i;

    for (code = 0; code < CPF_M_EVENTS; code++) {
      if (counter_read(m, code))
        printf("refmodel: %-22s dut %10llu model %10llu\n", event_name[code],
               (unsigned long long)m->dut_event[code], (unsigned long long)m->model_event[code]);
    }

    if (m->dut_event_read[CPF_EV_ISSUED] != 1) {
      printf("refmodel: mismatch: EV_ISSUED %s, %llu requests were issued at the port\n",
             counter_read(m, CPF_EV_ISSUED) ? "differs from the port count" : "was not read",
             (unsigned long long)m->model_event[CPF_EV_ISSUED]);
      mismatches++;
    }

    /* every compared counter must lie in the range that the model allows */
    for (i = 0; i < (int)(sizeof(bounded_codes) / sizeof(bounded_codes[0])); i++) {
      uint64_t low;
      uint64_t high;
      code = bounded_codes[i];
      (void)cpf_model_event_bounds(m, code, &low, &high);
      printf("refmodel: %-22s dut %10llu allowed %llu to %llu\n", event_name[code],
             (unsigned long long)m->dut_event[code], (unsigned long long)low,
             (unsigned long long)high);
      if (!counter_read(m, code) || m->dut_event[code] < low || m->dut_event[code] > high) {
        printf("refmodel: mismatch: %s %s, the model allows %llu to %llu\n", event_name[code],
               counter_read(m, code) ? "out of range" : "was not read", (unsigned long long)low,
               (unsigned long long)high);
        mismatches++;
      }
    }
    if (counter_read(m, CPF_EV_TREE_RECORDED) &&
        m->dut_event[CPF_EV_TREE_RECORDED] <= m->model_event[CPF_EV_TREE_RECORDED]) {
      m->table_divergence =
          m->model_event[CPF_EV_TREE_RECORDED] - m->dut_event[CPF_EV_TREE_RECORDED];
      printf("refmodel: trees recorded by the model and lost by the block: %llu\n",
             (unsigned long long)m->table_divergence);
    }

    /* capacity drops: one chain start, tracker entry or queue slot hides at most a whole
       budget of candidates, one engine buffer entry at most a region */
    for (i = 0; i < 4; i++) {
      if (!counter_read(m, capacity_codes[i])) {
        printf("refmodel: mismatch: %s was not read\n", event_name[capacity_codes[i]]);
        mismatches++;
      }
    }
    capacity = m->why[WHY_CAPACITY];
    /* EV_TRIGGER_BUSY also counts fill triggers lost to two busy line buffers, each at most
       16 starts. Only the counts above the tree triggers that the model is sure of can be
       such jobs, and only fills that left predictions unexplained are covered. */
    busy = m->dut_event[CPF_EV_TRIGGER_BUSY] > m->busy_sure
               ? m->dut_event[CPF_EV_TRIGGER_BUSY] - m->busy_sure
               : 0;
    if (busy > m->fill_capacity) busy = m->fill_capacity;
    bound = (uint64_t)CPF_M_BUDGET * (m->dut_event[CPF_EV_START_FULL] +
                                      m->dut_event[CPF_EV_TRACKER_FULL] +
                                      m->dut_event[CPF_EV_QUEUE_FULL]) +
            (uint64_t)CPF_M_REGION_LINES * m->dut_event[CPF_EV_ENGINE_FULL] +
            (uint64_t)CPF_M_BUDGET * CPF_M_FILL_STARTS * busy;
    if (capacity > bound) {
      printf("refmodel: mismatch: %llu predicted requests were neither issued nor explained, the "
             "capacity counters cover %llu\n",
             (unsigned long long)capacity, (unsigned long long)bound);
      mismatches++;
    }
  }

  summary->requests = m->requests;
  summary->unpredicted = m->unpredicted;
  summary->mismatches = mismatches;
  summary->corr_request_exact = m->corr_request_exact;
  summary->corr_request_allowed = m->corr_request_allowed;
  summary->corr_drop_exact = m->corr_drop_exact;
  summary->corr_drop_allowed = m->corr_drop_allowed;
}
