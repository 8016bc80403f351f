#include <stdlib.h>
#include <string.h>

#include "cpf_model_state.h"
#include "cpf_regs.h"

#define MASK48 0x0000FFFFFFFFFFFFull

/* hashes and address rules */

uint32_t cpf_model_cpc(uint64_t pc) {
  uint64_t fold = (pc >> 1) ^ (pc >> 11) ^ (pc >> 21) ^ (pc >> 31) ^ ((pc >> 41) & 0x7F);
  return (uint32_t)(fold & 0x3FF);
}

uint32_t cpf_model_pctag(uint64_t pc) {
  uint64_t fold = (pc >> 1) ^ (pc >> 7) ^ (pc >> 13) ^ (pc >> 19) ^ (pc >> 25) ^ (pc >> 31) ^
                  (pc >> 37) ^ ((pc >> 43) & 0x1F);
  return (uint32_t)(fold & 0x3F);
}

uint32_t cpf_model_filter_hash(uint64_t vline, uint32_t ctx) {
  uint64_t fold = (vline & 0xFFFF) ^ ((vline >> 16) & 0xFFFF) ^ (((vline >> 32) & 0x3FF) << 6) ^
                  (ctx & 7);
  return (uint32_t)(fold & 0xFFFF);
}

uint32_t cpf_model_line_hash(uint64_t vline) {
  uint64_t fold = (vline & 0xFFF) ^ ((vline >> 12) & 0xFFF) ^ ((vline >> 24) & 0xFFF) ^
                  ((vline >> 36) & 0x3F);
  return (uint32_t)fold;
}

int cpf_model_requester_engine(int requester) {
  return (requester & 4) ? ENGINE_CORR : (requester & 3);
}

int cpf_model_canonical(uint64_t addr) {
  uint64_t top = addr >> 47;
  return top == 0 || top == 0x1FFFF;
}

int cpf_model_first_page(uint64_t addr) { return (addr >> 12) == 0; }

static uint64_t sext32(uint64_t value) { return (uint64_t)(int64_t)(int32_t)(uint32_t)value; }

static uint64_t sext12(uint32_t imm) {
  uint64_t value = imm & 0xFFF;
  return (value & 0x800) ? (value | ~0xFFFull) : value;
}

static uint64_t shift_right_arith(uint64_t value, unsigned amount) {
  if (value >> 63) return ~((~value) >> amount);
  return value >> amount;
}

uint64_t cpf_model_alu(int op, int word_form, uint64_t a, uint64_t b) {
  unsigned amount = (unsigned)(word_form ? (b & 31) : (b & 63));
  uint64_t result;

  switch (op) {
    case CPF_OP_LOAD:
    case CPF_OP_FP_LOAD:
    case CPF_OP_ADD:
      result = a + b;
      break;
    case CPF_OP_SUB:
      result = a - b;
      break;
    case CPF_OP_SLL:
      result = word_form ? (uint64_t)((uint32_t)a << amount) : a << amount;
      break;
    case CPF_OP_SRL:
      result = word_form ? (uint64_t)((uint32_t)a >> amount) : a >> amount;
      break;
    case CPF_OP_SRA:
      result = word_form ? shift_right_arith(sext32(a), amount) : shift_right_arith(a, amount);
      break;
    case CPF_OP_AND:
      result = a & b;
      break;
    case CPF_OP_OR:
      result = a | b;
      break;
    case CPF_OP_XOR:
      result = a ^ b;
      break;
    default:
      result = 0;
      break;
  }
  return word_form ? sext32(result) : result;
}

void cpf_model_decode(uint32_t insn, cpf_model_decode_t *decode) {
  uint32_t opcode = insn & 0x7F;
  uint32_t funct3 = (insn >> 12) & 7;
  uint32_t funct7 = insn >> 25;
  uint32_t funct6 = insn >> 26;
  uint32_t rd = (insn >> 7) & 31;
  uint32_t imm_i = (insn >> 20) & 0xFFF;
  int op = CPF_OP_NONE;
  int writer = 0;

  memset(decode, 0, sizeof(*decode));
  decode->width = 3;
  decode->sign = 1;

  switch (opcode) {
    case 0x03:
      writer = 1;
      if (funct3 == 7) {
        op = CPF_OP_OTHER;
      } else {
        op = CPF_OP_LOAD;
        decode->width = (int)(funct3 & 3);
        decode->sign = (funct3 & 4) == 0;
        decode->imm = (int32_t)imm_i;
      }
      break;
    case 0x07:
      if (funct3 >= 1 && funct3 <= 3) {
        op = CPF_OP_FP_LOAD;
        decode->width = (int)funct3;
        decode->imm = (int32_t)imm_i;
      }
      break;
    case 0x13:
      writer = 1;
      decode->imm_form = 1;
      decode->imm = (int32_t)imm_i;
      switch (funct3) {
        case 0: op = CPF_OP_ADD; break;
        case 4: op = CPF_OP_XOR; break;
        case 6: op = CPF_OP_OR; break;
        case 7: op = CPF_OP_AND; break;
        case 1: op = funct6 == 0 ? CPF_OP_SLL : CPF_OP_OTHER; break;
        case 5: op = funct6 == 0 ? CPF_OP_SRL : (funct6 == 0x10 ? CPF_OP_SRA : CPF_OP_OTHER); break;
        default: op = CPF_OP_OTHER; break;
      }
      if (op == CPF_OP_SLL || op == CPF_OP_SRL || op == CPF_OP_SRA) decode->imm = (int32_t)(imm_i & 63);
      break;
    case 0x1B:
      writer = 1;
      decode->imm_form = 1;
      decode->word_form = 1;
      decode->imm = (int32_t)imm_i;
      if (funct3 == 0) {
        op = CPF_OP_ADD;
      } else if (funct3 == 1 && funct7 == 0) {
        op = CPF_OP_SLL;
      } else if (funct3 == 5 && funct7 == 0) {
        op = CPF_OP_SRL;
      } else if (funct3 == 5 && funct7 == 0x20) {
        op = CPF_OP_SRA;
      } else {
        op = CPF_OP_OTHER;
      }
      if (op == CPF_OP_SLL || op == CPF_OP_SRL || op == CPF_OP_SRA) decode->imm = (int32_t)(imm_i & 31);
      break;
    case 0x33:
      writer = 1;
      if (funct7 == 0) {
        static const int plain[8] = {CPF_OP_ADD, CPF_OP_SLL, CPF_OP_OTHER, CPF_OP_OTHER,
                                     CPF_OP_XOR, CPF_OP_SRL, CPF_OP_OR,    CPF_OP_AND};
        op = plain[funct3];
      } else if (funct7 == 0x20 && funct3 == 0) {
        op = CPF_OP_SUB;
      } else if (funct7 == 0x20 && funct3 == 5) {
        op = CPF_OP_SRA;
      } else {
        op = CPF_OP_OTHER;
      }
      break;
    case 0x3B:
      writer = 1;
      decode->word_form = 1;
      if (funct7 == 0 && funct3 == 0) {
        op = CPF_OP_ADD;
      } else if (funct7 == 0 && funct3 == 1) {
        op = CPF_OP_SLL;
      } else if (funct7 == 0 && funct3 == 5) {
        op = CPF_OP_SRL;
      } else if (funct7 == 0x20 && funct3 == 0) {
        op = CPF_OP_SUB;
      } else if (funct7 == 0x20 && funct3 == 5) {
        op = CPF_OP_SRA;
      } else {
        op = CPF_OP_OTHER;
        decode->word_form = 0;
      }
      break;
    case 0x37:
    case 0x17:
    case 0x6F:
    case 0x67:
    case 0x2F:
      writer = 1;
      op = CPF_OP_OTHER;
      break;
    case 0x73:
      if (funct3 != 0) {
        writer = 1;
        op = CPF_OP_OTHER;
      }
      break;
    case 0x53:
      if ((insn >> 27) == 0x14 || (insn >> 27) == 0x18 || (insn >> 27) == 0x1C) {
        writer = 1;
        op = CPF_OP_OTHER;
      }
      break;
    case 0x57:
      if (funct3 == 7 || (funct3 == 2 && funct6 == 0x10)) {
        writer = 1;
        op = CPF_OP_OTHER;
      }
      break;
    default:
      break;
  }

  /* a write to x0 is no write, and an other-writer to x0 has no integer destination */
  if (op == CPF_OP_OTHER && rd == 0) op = CPF_OP_NONE;
  decode->op = op;
  decode->writes_rd = writer && rd != 0;
}

uint64_t cpf_model_extract(const uint32_t *data, int offset, int width, int sign) {
  int bytes = 1 << width;
  uint64_t value = 0;
  int i;

  for (i = 0; i < bytes; i++) {
    int index = offset + i;
    uint64_t byte = 0;
    if (index < 64) byte = (data[index >> 2] >> (8 * (index & 3))) & 0xFF;
    value |= byte << (8 * i);
  }
  if (sign && bytes < 8 && ((value >> (8 * bytes - 1)) & 1)) value |= ~0ull << (8 * bytes);
  return value;
}

int cpf_model_fork_budget(int remaining) { return remaining / 2; }

int cpf_model_action(int pressure, int accuracy_class) {
  static const int table[4][3] = {
      {ACTION_ISSUE, ACTION_ISSUE, ACTION_SHADOW},
      {ACTION_ISSUE, ACTION_ISSUE, ACTION_SHADOW},
      {ACTION_ISSUE, ACTION_DEMOTE, ACTION_SHADOW},
      {ACTION_DEMOTE, ACTION_DROP, ACTION_SHADOW},
  };
  return table[pressure & 3][accuracy_class < 3 ? accuracy_class : CLASS_LOW];
}

int cpf_m_window_ok(const cpf_m_regs_t *regs, uint64_t ppn) {
  int w;
  for (w = 0; w < CPF_M_WINDOWS; w++) {
    uint64_t base = ((uint64_t)(regs->win[w][1] & CPF_WIN_BASE_HI_MASK) << 32) | regs->win[w][0];
    uint64_t limit = ((uint64_t)(regs->win[w][3] & CPF_WIN_LIMIT_HI_MASK) << 32) | regs->win[w][2];
    if ((regs->win[w][3] & CPF_WIN_ENABLE_MASK) && ppn >= base && ppn <= limit) return 1;
  }
  return 0;
}

int cpf_model_window_ok(const cpf_model_t *model, uint64_t ppn) {
  return cpf_m_window_ok(&model->regs, ppn);
}

int cpf_m_engine_enabled(const cpf_model_t *m, int engine) {
  uint32_t enables = CPF_M_FIELD(m->regs.ctrl, CPF_CTRL_ENGINE_ENABLE);
  return CPF_M_FIELD(m->regs.ctrl, CPF_CTRL_ENABLE) && ((enables >> engine) & 1);
}

void cpf_m_event(cpf_model_t *m, int code, int count) { m->model_event[code] += (uint64_t)count; }

/* creation and reset */

static void regs_reset(cpf_m_regs_t *regs) {
  int w;
  regs->ctrl = CPF_CTRL_RESET;
  regs->theta = CPF_THETA_RESET;
  regs->epoch = CPF_EPOCH_RESET;
  regs->extract = CPF_EXTRACT_RESET;
  regs->conf = CPF_CONF_RESET;
  regs->tracker = CPF_TRACKER_RESET;
  regs->arbiter = CPF_ARBITER_RESET;
  regs->baseline = CPF_BASELINE_RESET;
  for (w = 0; w < CPF_M_WINDOWS; w++) {
    regs->win[w][0] = w == 0 ? CPF_WIN0_BASE_LO_RESET : CPF_WINN_BASE_LO_RESET;
    regs->win[w][1] = w == 0 ? CPF_WIN0_BASE_HI_RESET : CPF_WINN_BASE_HI_RESET;
    regs->win[w][2] = w == 0 ? CPF_WIN0_LIMIT_LO_RESET : CPF_WINN_LIMIT_LO_RESET;
    regs->win[w][3] = w == 0 ? CPF_WIN0_LIMIT_HI_RESET : CPF_WINN_LIMIT_HI_RESET;
  }
}

cpf_model_t *cpf_model_create(int commit_width, int ct_entries, int node_entries) {
  cpf_model_t *m = (cpf_model_t *)calloc(1, sizeof(cpf_model_t));
  if (m == NULL) return NULL;
  if (ct_entries < CPF_M_CT_WAYS) ct_entries = CPF_M_CT_WAYS;
  if (ct_entries > CPF_M_CT_MAX) ct_entries = CPF_M_CT_MAX;
  if (node_entries > CPF_M_NODE_MAX) node_entries = CPF_M_NODE_MAX;
  if (commit_width > CPF_M_COMMIT_WIDTH_MAX) commit_width = CPF_M_COMMIT_WIDTH_MAX;
  m->commit_width = commit_width;
  m->ct_entries = ct_entries;
  m->ct_sets = ct_entries / CPF_M_CT_WAYS;
  m->node_entries = node_entries;
  cpf_model_reset(m);
  return m;
}

void cpf_model_destroy(cpf_model_t *model) { free(model); }

void cpf_model_reset(cpf_model_t *m) {
  int commit_width = m->commit_width;
  int ct_entries = m->ct_entries;
  int ct_sets = m->ct_sets;
  int node_entries = m->node_entries;
  uint64_t cycle = m->cycle;
  uint64_t keep_requests = m->requests;
  uint64_t keep_unpredicted = m->unpredicted;
  uint64_t keep_mismatch = m->register_mismatch;
  uint64_t keep_lost = m->track_alts_lost;
  uint64_t keep_tally[4];
  int i;

  keep_tally[0] = m->corr_request_exact;
  keep_tally[1] = m->corr_request_allowed;
  keep_tally[2] = m->corr_drop_exact;
  keep_tally[3] = m->corr_drop_allowed;

  memset(m, 0, sizeof(*m));
  m->commit_width = commit_width;
  m->ct_entries = ct_entries;
  m->ct_sets = ct_sets;
  m->node_entries = node_entries;
  m->cycle = cycle;
  m->requests = keep_requests;
  m->unpredicted = keep_unpredicted;
  m->register_mismatch = keep_mismatch;
  m->track_alts_lost = keep_lost;
  m->corr_request_exact = keep_tally[0];
  m->corr_request_allowed = keep_tally[1];
  m->corr_drop_exact = keep_tally[2];
  m->corr_drop_allowed = keep_tally[3];

  regs_reset(&m->regs);
  for (i = 0; i < CPF_M_LOADS; i++) {
    m->load_use[i] = CPF_M_LOAD_USE_RESET;
    m->load_probe_count[i] = 0;
  }
  m->priv = 3;
  m->asid_valid[0] = 1;
  m->asid_allocated = -1;
  m->busy_until = 0;
  m->epoch_seen = 0;
  cpf_m_scoreboard_reset(m);
}

/* register access */

static int reg_kind(int offset, uint32_t **field, uint32_t *mask, cpf_model_t *m) {
  /* 0 unmapped, 1 RO, 2 RW, 3 RW held, 4 WO, 5 event */
  *field = NULL;
  *mask = 0;
  if (offset & 3) return 0;
  switch (offset) {
    case CPF_REG_ID: return 1;
    case CPF_REG_CTRL:
      *field = &m->regs.ctrl;
      *mask = CPF_CTRL_ENABLE_MASK | CPF_CTRL_ENGINE_ENABLE_MASK | CPF_CTRL_PAGE_CROSS_ALLOW_MASK;
      return 3;
    case CPF_REG_THETA:
      *field = &m->regs.theta;
      *mask = CPF_THETA_MISS_L1_MASK | CPF_THETA_MISS_L2_MASK | CPF_THETA_COV_MASK;
      return 2;
    case CPF_REG_EPOCH:
      *field = &m->regs.epoch;
      *mask = CPF_EPOCH_LENGTH_MASK | CPF_EPOCH_USE_COUNT_MASK;
      return 2;
    case CPF_REG_EXTRACT:
      *field = &m->regs.extract;
      *mask = CPF_EXTRACT_OFFSET_DIV_MASK;
      return 2;
    case CPF_REG_CONF:
      *field = &m->regs.conf;
      *mask = CPF_CONF_INIT_MASK | CPF_CONF_PROBATION_PERIOD_MASK;
      return 2;
    case CPF_REG_TRACKER:
      *field = &m->regs.tracker;
      *mask = CPF_TRACKER_AGE_MASK;
      return 2;
    case CPF_REG_ARBITER:
      *field = &m->regs.arbiter;
      *mask = CPF_ARBITER_PRIORITY_CORR_MASK | CPF_ARBITER_PRIORITY_STRIDE_MASK |
              CPF_ARBITER_PRIORITY_STREAM_MASK | CPF_ARBITER_PRIORITY_SPATIAL_MASK |
              CPF_ARBITER_ACCURACY_HIGH_MASK | CPF_ARBITER_ACCURACY_LOW_MASK;
      return 2;
    case CPF_REG_BASELINE:
      *field = &m->regs.baseline;
      *mask = CPF_BASELINE_STRIDE_DEGREE_MASK | CPF_BASELINE_STRIDE_DISTANCE_MASK |
              CPF_BASELINE_STREAM_DEGREE_MASK | CPF_BASELINE_STREAM_DISTANCE_MASK;
      return 2;
    case CPF_REG_COUNTER_CLEAR: return 4;
    default: break;
  }
  if (offset >= (int)CPF_REG_WIN_BASE_LO(0) && offset <= (int)CPF_REG_WIN_LIMIT_HI(CPF_NUM_WINDOWS - 1)) {
    int window = (offset - (int)CPF_REG_WIN_BASE_LO(0)) >> 4;
    int word = (offset >> 2) & 3;
    static const uint32_t masks[4] = {CPF_WIN_BASE_LO_MASK, CPF_WIN_BASE_HI_MASK,
                                      CPF_WIN_LIMIT_LO_MASK,
                                      CPF_WIN_LIMIT_HI_MASK | CPF_WIN_ENABLE_MASK};
    *field = &m->regs.win[window][word];
    *mask = masks[word];
    return 3;
  }
  if (offset >= (int)CPF_REG_EVENT(0) && offset <= (int)CPF_REG_EVENT(CPF_NUM_EVENTS - 1)) return 5;
  return 0;
}

uint64_t cpf_model_register(const cpf_model_t *model, int offset) {
  uint32_t *field;
  uint32_t mask;
  int kind = reg_kind(offset, &field, &mask, (cpf_model_t *)model);
  if (kind == 1) return CPF_ID_VALUE;
  if (field != NULL) return *field & mask;
  return 0;
}

static void counters_clear(cpf_model_t *m) {
  int i;
  memset(m->model_event, 0, sizeof(m->model_event));
  memset(m->why, 0, sizeof(m->why));
  for (i = 0; i < CPF_M_READ_HISTORY; i++) m->issued_history[i] = 0;
  m->tlb_response_miss = 0;
  m->tlb_response_fault = 0;
  m->tlb_near_discard = 0;
  m->window_writes = 0;
  m->table_divergence = 0;
  m->trees_uncertain = 0;
  m->late_held_possible = 0;
  m->trees_sure = 0;
  m->busy_sure = 0;
  m->busy_possible = 0;
  m->job_drops_possible = 0;
  m->hop_sure = 0;
  m->hop_possible = 0;
  m->probation_possible = 0;
  m->shadow_inserts_sure = 0;
  m->shadow_inserts_possible = 0;
  m->shadow_uses_sure = 0;
  m->shadow_uses_possible = 0;
}

int cpf_model_apb(cpf_model_t *m, int write, int addr, uint32_t wdata, uint32_t rdata, int error) {
  uint32_t *field;
  uint32_t mask;
  int offset = addr & 0xFFF;
  int kind = reg_kind(offset, &field, &mask, m);
  int expect_error = kind == 0 || (write && (kind == 1 || kind == 5));
  int mismatch = 0;

  if (error != expect_error) {
    mismatch = 1;
  } else if (write && !error) {
    if (kind == 4) {
      if (wdata & CPF_COUNTER_CLEAR_MASK) counters_clear(m);
    } else if (field != NULL) {
      *field = wdata & mask;
      if (kind == 3) m->window_writes++;
      /* the entry scanned in this cycle is judged in the next, under the new value */
      if (field == &m->regs.theta && m->selecting && m->sample_scan_cycle == m->cycle)
        m->judged_theta[m->sample_scan_index] = m->regs.theta;
    }
  } else if (!write && !error) {
    if (kind == 5) {
      int code = (offset - (int)CPF_REG_EVENT(0)) >> 2;
      m->dut_event[code] = rdata;
      m->dut_event_read[code] = 1;
      if (code == CPF_EV_ISSUED) {
        /* the counter may trail the port by a few cycles */
        uint32_t newest = (uint32_t)m->model_event[CPF_EV_ISSUED];
        uint32_t oldest = (uint32_t)m->issued_history[(m->cycle + 1) % CPF_M_READ_HISTORY];
        if ((uint32_t)(rdata - oldest) > (uint32_t)(newest - oldest)) m->dut_event_read[code] = 2;
      }
    } else if (rdata != (uint32_t)cpf_model_register(m, offset)) {
      mismatch = 1;
    }
  }
  if (mismatch) m->register_mismatch++;
  return mismatch;
}

/* asid map and context */

/* entries and waiting loads of an invalidated tag */
static void histogram_view_invalidate(cpf_m_histogram_view_t *v, int ctx) {
  int i;
  for (i = 0; i < CPF_M_HISTOGRAM; i++)
    if (v->entry[i].valid && v->entry[i].ctx == ctx) v->entry[i].valid = 0;
  if (v->alloc_old_ctx == ctx) v->alloc_old_valid = 0;
  for (i = v->pending - 1; i >= 0; i--) {
    if (v->pending_ctx[i] != ctx) continue;
    if (i == 0 && v->pending == 2) {
      v->pending_cpc[0] = v->pending_cpc[1];
      v->pending_ctx[0] = v->pending_ctx[1];
      v->pending_word[0] = v->pending_word[1];
    }
    v->pending--;
  }
}

static void invalidate_ctx(cpf_model_t *m, int ctx) {
  int i;
  m->ctx_invalidated[ctx] = m->cycle + 1;
  for (i = 0; i < m->ct_entries; i++)
    if (m->ct[i].valid && m->ct[i].ctx == ctx) m->ct[i].valid = 0;
  for (i = 0; i < CPF_M_SP; i++)
    if (m->sp[i].valid && m->sp[i].ctx == ctx) m->sp[i].valid = 0;
  for (i = 0; i < CPF_M_SP_ALT; i++)
    if (m->sp_alt[i].valid && m->sp_alt[i].ctx == ctx) m->sp_alt[i].valid = 0;
  for (i = 0; i < CPF_M_MODEL_TRACKER; i++)
    if (m->track[i].valid && m->track[i].ctx == ctx) m->track[i].valid = 0;
  histogram_view_invalidate(&m->histogram, ctx);
  for (i = 0; i < m->histogram_views; i++) histogram_view_invalidate(&m->histogram_view[i], ctx);
  for (i = 0; i < CPF_M_HISTOGRAM_GONE; i++)
    if (m->histogram_gone[i].ctx == ctx) m->histogram_gone[i].valid = 0;
  for (i = 0; i < CPF_M_HISTOGRAM_GHOSTS; i++)
    if (m->histogram_ghost[i].ctx == ctx) m->histogram_ghost[i].valid = 0;
  for (i = 0; i < CPF_M_ALT_EDGES; i++)
    if (m->alt_edge[i].valid && m->alt_edge[i].ctx == ctx) m->alt_edge[i].valid = 0;
}

/* A tracker entry dropped by an event sampled at edge t still consumes a beat sampled at
   edge t + 1, which starts nothing. */
static void track_drop(cpf_model_t *m, cpf_m_track_t *t) {
  if (t->valid && t->dropped == 0) t->dropped = m->cycle + 1;
}

/* The next tree can open once the abort is reported, one to three cycles after it, so a
   trigger before then may find the detector busy. */
static void tree_abort(cpf_model_t *m) {
  int i;
  for (i = 0; i < CPF_M_ALT_TREES; i++) m->alt_tree[i].open = 0;
  if (m->tree.open) {
    m->tree.open = 0;
    cpf_m_event(m, CPF_EV_TREE_ABORT, 1);
    if (m->busy_until < m->cycle + CPF_M_ABORT_SETTLE)
      m->busy_until = m->cycle + CPF_M_ABORT_SETTLE;
  }
}

/* Ages are those of the start of the cycle, and the switches of a cycle update them at the
   start of the next one. */
void cpf_m_asid_cycle(cpf_model_t *m) {
  if (m->asid_allocated >= 0) m->asid_age[m->asid_allocated] = ++m->asid_clock;
  if (m->asid_switched) m->asid_age[m->ctx] = ++m->asid_clock;
  m->asid_allocated = -1;
  m->asid_switched = 0;
  m->asid_hits = 0;
  m->asid_start_ctx = m->ctx;
  m->start_priv = m->priv;
}

static int asid_lru(const cpf_model_t *m, int skip) {
  int victim = -1;
  int i;
  for (i = 0; i < CPF_M_ASID_MAP; i++) {
    if (i == m->asid_start_ctx || ((skip >> i) & 1)) continue;
    if (victim < 0 || m->asid_age[i] < m->asid_age[victim]) victim = i;
  }
  return victim;
}

static int asid_allocate(cpf_model_t *m) {
  int ctx = -1;
  int i;

  /* every missing record of a cycle shares one tag */
  if (m->asid_allocated >= 0) return m->asid_allocated;
  for (i = 0; i < CPF_M_ASID_MAP && ctx < 0; i++)
    if (!m->asid_valid[i]) ctx = i;
  if (ctx < 0) ctx = asid_lru(m, m->asid_hits);
  if (ctx < 0) ctx = asid_lru(m, 0);
  invalidate_ctx(m, ctx);
  m->asid_allocated = ctx;
  return ctx;
}

static void context_change(cpf_model_t *m, int asid, int priv, int switch_record) {
  int i;
  int ctx = -1;

  tree_abort(m);
  if (switch_record) {
    for (i = 0; i < CPF_M_ASID_MAP; i++)
      if (m->asid_valid[i] && m->asid_value[i] == asid && i != m->asid_allocated) ctx = i;
    if (ctx >= 0) {
      m->asid_hits |= 1 << ctx;
    } else {
      ctx = asid_allocate(m);
      m->asid_valid[ctx] = 1;
      m->asid_value[ctx] = asid;
    }
    m->ctx = ctx;
    m->asid = asid;
    m->asid_switched = 1;
  }
  m->priv = priv;
  m->context_pending = 1;
}

/* The queue, the tracker and the chain contexts compare their work with the context tag and
   privilege that the last lane of a commit cycle leaves, so records of one cycle that change
   the privilege and change it back discard nothing but the tree. Called once the lanes of the
   cycle are in. */
void cpf_m_context_settle(cpf_model_t *m) {
  int i;
  if (!m->context_pending) return;
  m->context_pending = 0;
  if (m->ctx == m->asid_start_ctx && m->priv == m->start_priv) return;

  /* old-context tracker entries can only end as context drops */
  for (i = 0; i < CPF_M_MODEL_TRACKER; i++) track_drop(m, &m->track[i]);
  cpf_m_discard_event(m);
}

/* correlation table */

static int ct_find(const cpf_model_t *m, uint32_t cpc, uint32_t pctag, int ctx, int priv) {
  int set = (int)(cpc % (uint32_t)m->ct_sets);
  int way;
  for (way = 0; way < CPF_M_CT_WAYS; way++) {
    const cpf_m_ct_t *e = &m->ct[set * CPF_M_CT_WAYS + way];
    if (e->valid && e->cpc == cpc && e->pctag == pctag && e->ctx == ctx && e->priv == priv)
      return set * CPF_M_CT_WAYS + way;
  }
  return -1;
}

int cpf_m_ct_find_load(const cpf_model_t *m, uint32_t cpc, uint32_t pctag, int ctx, int priv) {
  return ct_find(m, cpc, pctag, ctx, priv);
}

int cpf_m_ct_key_ok(const cpf_model_t *m, int index, uint32_t cpc, uint32_t pctag) {
  if (index < 0 || index >= m->ct_entries) return 0;
  return m->ct[index].valid && m->ct[index].cpc == cpc && m->ct[index].pctag == pctag;
}

/* The model keeps its best value of the confidence and bounds on the block's value, because
   verdicts of nearby cycles can reach the table in another order, and the counter saturates. */
static int conf_after(int conf, int change) {
  if (change > 0) return conf < 3 ? conf + 1 : 3;
  if (change < 0) return conf > 0 ? conf - 1 : 0;
  return 1;
}

/* way of the lowest confidence, the oldest allocation among equals, among the ways whose
   recent bit is clear, or among all four when every way is recent */
static int ct_rank_victim(const int *conf, const uint64_t *allocated, int recent) {
  int all = (recent & 0xF) == 0xF;
  int way;
  int best = -1;
  for (way = 0; way < CPF_M_CT_WAYS; way++) {
    if (!all && ((recent >> way) & 1)) continue;
    if (best < 0 || conf[way] < conf[best] ||
        (conf[way] == conf[best] && allocated[way] < allocated[best]))
      best = way;
  }
  return best;
}

/* The victims of every recent mask that the block may hold, with a way at 1 only where one
   allows it and at 0 only where zero allows it. Clears tells whether every way may be recent
   (1) and whether one may not be (2). */
static int ct_rank_victims(const int *conf, const uint64_t *allocated, int one, int zero,
                           int *clears) {
  int victims = 0;
  int mask;
  *clears = 0;
  for (mask = 0; mask < (1 << CPF_M_CT_WAYS); mask++) {
    if ((mask & ~one & 0xF) != 0 || (~mask & ~zero & 0xF) != 0) continue;
    victims |= 1 << ct_rank_victim(conf, allocated, mask);
    *clears |= mask == 0xF ? 1 : 2;
  }
  return victims;
}

/* The recent bits that the block may hold at an edge write of this cycle or later. A lookup
   sets the bit in the block by recent_sure, and an edge write before every later one. */
static void ct_recent_masks(const cpf_model_t *m, int set, int *recent, int *one, int *zero) {
  int way;
  *recent = 0;
  *one = 0;
  *zero = 0;
  for (way = 0; way < CPF_M_CT_WAYS; way++) {
    const cpf_m_ct_t *e = &m->ct[set * CPF_M_CT_WAYS + way];
    int unsure = e->uncertain || e->recent_unsure;
    if (e->recent) *recent |= 1 << way;
    if (e->recent || unsure) *one |= 1 << way;
    if (!e->recent || unsure || (!e->recent_edge && e->recent_sure >= m->cycle))
      *zero |= 1 << way;
  }
}

static void ct_recent_unsure(cpf_m_ct_t *e, uint64_t until) {
  if (!e->valid) return;
  if (!e->recent_unsure || e->recent_unsure_until < until) e->recent_unsure_until = until;
  e->recent_unsure = 1;
}

static void alt_edge_keep(cpf_model_t *m, const cpf_m_ct_t *old);

/* The block may have kept the model's victim and evicted the way it keeps instead, so the way
   and the new entry become uncertain and the victim's slots stay possible. */
static void ct_victim_swap(cpf_model_t *m, int set, int kept, int fresh, uint64_t fresh_cycle,
                           const cpf_m_ct_t *old) {
  cpf_m_ct_t *k = &m->ct[set * CPF_M_CT_WAYS + kept];
  int i;
  m->ct_lost[set] = 1;
  if (k->valid && k->alloc_cycle <= fresh_cycle) k->uncertain = 1;
  if (m->ct[fresh].valid && m->ct[fresh].alloc_cycle == fresh_cycle) m->ct[fresh].uncertain = 1;
  if (!old->valid) return;

  /* every other victim of one write keeps the same old entry once */
  for (i = 0; i < CPF_M_EVICTED; i++) {
    const cpf_m_ct_t *lost = &m->evicted[i];
    if (lost->valid && lost->cpc == old->cpc && lost->pctag == old->pctag &&
        lost->ctx == old->ctx && lost->priv == old->priv && lost->alloc_cycle == old->alloc_cycle)
      break;
  }
  if (i == CPF_M_EVICTED) {
    m->evicted[m->evicted_head] = *old;
    m->evicted_head = (m->evicted_head + 1) % CPF_M_EVICTED;
  }
  alt_edge_keep(m, old);
}

/* every further victim of a recorded allocation, each taken once */
static void ct_alloc_swaps(cpf_model_t *m, int r, int victims) {
  int set = m->alloc[r].set;
  int victim;
  for (victim = 0; victim < CPF_M_CT_WAYS; victim++) {
    if (!((victims >> victim) & 1) || victim == m->alloc[r].victim ||
        ((m->alloc[r].flagged >> victim) & 1))
      continue;
    m->alloc[r].flagged |= 1 << victim;
    ct_victim_swap(m, set, victim, set * CPF_M_CT_WAYS + m->alloc[r].victim, m->alloc[r].cycle,
                   &m->alloc[r].old);
  }
}

/* A verdict that the model applies after an allocation in its set may have reached the
   block's table before the block's edge write, which ranks the victim with it. */
static void ct_verdict_after_write(cpf_model_t *m, int root, int change) {
  int set = root / CPF_M_CT_WAYS;
  int way = root % CPF_M_CT_WAYS;
  int r;
  for (r = 0; r < CPF_M_ALLOCS; r++) {
    int victims;
    int clears;
    if (!m->alloc[r].valid || m->alloc[r].set != set) continue;
    if (m->alloc[r].until != 0 && m->cycle + CPF_M_VERDICT_FIRST >= m->alloc[r].until) continue;
    m->alloc[r].conf[way] = conf_after(m->alloc[r].conf[way], change);
    victims = ct_rank_victims(m->alloc[r].conf, m->alloc[r].allocated, m->alloc[r].recent_one,
                              m->alloc[r].recent_zero, &clears);
    ct_alloc_swaps(m, r, victims);
  }
}

/* A lookup that the model makes after an allocation in its set may set the bit in the block
   before the block's edge write, which then ranks the victim with it, and the write's clear
   may come after the lookup. */
static void ct_recent_after_write(cpf_model_t *m, int index) {
  int set = index / CPF_M_CT_WAYS;
  int way = index % CPF_M_CT_WAYS;
  int r;
  for (r = 0; r < CPF_M_ALLOCS; r++) {
    int victims;
    int clears;
    int other;
    if (!m->alloc[r].valid || m->alloc[r].set != set || way == m->alloc[r].victim) continue;
    if (m->alloc[r].until != 0 && m->cycle > m->alloc[r].until) continue;
    if (m->ct[index].alloc_cycle > m->alloc[r].cycle) continue;
    if (m->alloc[r].clears & 1) ct_recent_unsure(&m->ct[index], m->alloc[r].until);
    if ((m->alloc[r].recent_one >> way) & 1) continue;
    m->alloc[r].recent_one |= 1 << way;
    victims = ct_rank_victims(m->alloc[r].conf, m->alloc[r].allocated, m->alloc[r].recent_one,
                              m->alloc[r].recent_zero, &clears);
    if ((clears & 1) && !(m->alloc[r].clears & 1))
      for (other = 0; other < CPF_M_CT_WAYS; other++)
        if (other != m->alloc[r].victim)
          ct_recent_unsure(&m->ct[set * CPF_M_CT_WAYS + other], m->alloc[r].until);
    m->alloc[r].clears |= clears;
    ct_alloc_swaps(m, r, victims);
  }
}

/* An edge write, a demand lookup, a hop or friendly lookup or an executor lookup of the entry,
   which the block makes up to lag edges after the model. A lookup that the block need not make
   only makes the bit possible. */
static void ct_touch(cpf_model_t *m, int index, uint64_t lag, int sure) {
  cpf_m_ct_t *e;
  if (index < 0 || index >= m->ct_entries) return;
  e = &m->ct[index];
  if (!e->valid) return;
  ct_recent_after_write(m, index);
  if (!sure) {
    if (!e->recent) ct_recent_unsure(e, m->cycle + lag);
    return;
  }
  if (e->recent_unsure && m->cycle > e->recent_unsure_until) e->recent_unsure = 0;
  if (!e->recent || m->cycle + lag < e->recent_sure) e->recent_sure = m->cycle + lag;
  e->recent = 1;
}

/* Verdicts the model applied before an allocation over a full set may reach the block's
   table after its edge write, in fifo order, so the victim of every such cut is possible, and
   so is that of every recent mask that the block may hold. */
static int ct_victim_before(cpf_model_t *m, int set, int victim, int fresh, int *conf,
                             uint64_t *allocated, int one, int zero, const cpf_m_ct_t *old) {
  int order[CPF_M_VERDICTS];
  int count = 0;
  int flagged = 0;
  int cut;
  int i;
  for (i = 0; i < CPF_M_VERDICTS; i++) {
    const cpf_m_verdict_t *v = &m->verdict[(m->verdict_head + i) % CPF_M_VERDICTS];
    if (!v->valid || v->index / CPF_M_CT_WAYS != set) continue;
    if (v->cycle + CPF_M_VERDICT_LAST < m->cycle + 1) continue;
    if (v->cycle < m->ct[v->index].alloc_cycle) continue;
    order[count++] = (m->verdict_head + i) % CPF_M_VERDICTS;
  }
  /* the last cut applies every verdict, and leaves only the recent bits unsure */
  for (cut = 0; cut <= count; cut++) {
    int before[CPF_M_CT_WAYS];
    int alternatives;
    int alternative;
    int clears;
    memcpy(before, conf, sizeof(before));
    for (i = count - 1; i >= cut; i--)
      before[m->verdict[order[i]].index % CPF_M_CT_WAYS] = m->verdict[order[i]].before;
    alternatives = ct_rank_victims(before, allocated, one, zero, &clears);
    for (alternative = 0; alternative < CPF_M_CT_WAYS; alternative++) {
      if (!((alternatives >> alternative) & 1) || alternative == victim ||
          ((flagged >> alternative) & 1))
        continue;
      flagged |= 1 << alternative;
      ct_victim_swap(m, set, alternative, fresh, m->cycle, old);
    }
  }
  return flagged;
}

void cpf_m_confidence(cpf_model_t *m, int root, int change) {
  cpf_m_ct_t *e;
  cpf_m_verdict_t *verdict;
  int next;
  int slip_up;
  int slip_down;
  if (root < 0 || root >= m->ct_entries) return;
  e = &m->ct[root];
  if (!e->valid) return;
  verdict = &m->verdict[m->verdict_head];
  m->verdict_head = (m->verdict_head + 1) % CPF_M_VERDICTS;
  verdict->valid = 1;
  verdict->cycle = m->cycle;
  verdict->index = root;
  verdict->before = e->conf;
  ct_verdict_after_write(m, root, change);
  slip_up = e->conf_up != 0 && m->cycle - e->conf_up <= CPF_M_VERDICT_SLIP;
  slip_down = e->conf_down != 0 && m->cycle - e->conf_down <= CPF_M_VERDICT_SLIP;
  if (change > 0) {
    next = e->conf < 3 ? e->conf + 1 : 3;
    e->conf_low = e->conf_low < 3 ? e->conf_low + 1 : 3;
    e->conf_high = e->conf_high < 3 ? e->conf_high + 1 : 3;
    if (slip_down && e->conf_low > 0) e->conf_low--;
    e->conf_up = m->cycle;
  } else if (change < 0) {
    next = e->conf > 0 ? e->conf - 1 : 0;
    e->conf_low = e->conf_low > 0 ? e->conf_low - 1 : 0;
    e->conf_high = e->conf_high > 0 ? e->conf_high - 1 : 0;
    if (slip_up && e->conf_high < 3) e->conf_high++;
    e->conf_down = m->cycle;
  } else {
    next = 1;
    e->conf_low = slip_down ? 0 : 1;
    e->conf_high = slip_up ? 2 : 1;
  }
  e->conf_guess = 0;
  if (next != 0) e->probation = 0;
  if (next != e->conf) {
    e->conf_prev = e->conf;
    e->conf = next;
    e->conf_changed = m->cycle;
  }
  if (e->conf_low > e->conf) e->conf_low = e->conf;
  if (e->conf_high < e->conf) e->conf_high = e->conf;
  if (e->conf_low > 0) e->probation_unsure = 0;
}

/* a decrement that the block may not have made */
void cpf_m_confidence_maybe(cpf_model_t *m, int root) {
  cpf_m_ct_t *e;
  if (root < 0 || root >= m->ct_entries || !m->ct[root].valid) return;
  e = &m->ct[root];
  e->conf_guess = 1;
  if (e->conf_low > 0) e->conf_low--;
}

static int sp_allocate(cpf_model_t *m, uint32_t cpc, uint32_t pctag, int reg, int ctx,
                       int unsure) {
  int i;
  int victim = -1;
  for (i = 0; i < CPF_M_SP; i++) {
    cpf_m_sp_t *s = &m->sp[i];
    if (s->valid && s->cpc == cpc && s->pctag == pctag && s->reg == reg && s->ctx == ctx) return i;
  }
  for (i = 0; i < CPF_M_SP && victim < 0; i++)
    if (!m->sp[i].valid) victim = i;
  if (victim < 0) {
    victim = m->sp_pointer;
    m->sp_pointer = (m->sp_pointer + 1) % CPF_M_SP;
  }

  /* An allocation of a tree that the block may not have recorded leaves the block's entries
     apart from the model's until eight further allocations, so the block may still hold the
     victim, trained on. */
  if (m->sp[victim].valid && (unsure || m->sp_unsure > 0)) {
    m->sp_alt[m->sp_alt_head] = m->sp[victim];
    m->sp_alt[m->sp_alt_head].alloc_until = 0;
    m->sp_alt_head = (m->sp_alt_head + 1) % CPF_M_SP_ALT;
  }
  if (unsure) {
    m->sp_unsure = CPF_M_SP;
  } else if (m->sp_unsure > 0) {
    m->sp_unsure--;
  }
  m->sp[victim].valid = 1;
  m->sp[victim].cpc = cpc;
  m->sp[victim].pctag = pctag;
  m->sp[victim].reg = reg;
  m->sp[victim].ctx = ctx;
  m->sp[victim].prev_value = m->sp[victim].value;
  m->sp[victim].prev_conf = 0;
  m->sp[victim].value = m->regfile[reg];
  m->sp[victim].conf = 0;
  m->sp[victim].changed = m->cycle;
  return victim;
}

static int set_uncertain(const cpf_model_t *m, uint32_t cpc);

/* a state of a source-predictor entry that the block may hold, allocated now with the
   register's committed value */
static void sp_alt_add(cpf_model_t *m, uint32_t cpc, uint32_t pctag, int reg, int ctx) {
  cpf_m_sp_t *s;
  int i;
  uint64_t value = reg != 0 ? m->regfile[reg] : 0;

  /* a state with the same prediction gives every chain that this one can give */
  for (i = 0; i < CPF_M_SP_ALT; i++) {
    s = &m->sp_alt[i];
    if (s->valid && s->cpc == cpc && s->pctag == pctag && s->ctx == ctx && s->value == value)
      return;
  }
  for (i = 0; i < CPF_M_SP; i++) {
    s = &m->sp[i];
    if (s->valid && s->cpc == cpc && s->pctag == pctag && s->ctx == ctx && s->value == value)
      return;
  }
  s = &m->sp_alt[m->sp_alt_head];
  m->sp_alt_head = (m->sp_alt_head + 1) % CPF_M_SP_ALT;
  memset(s, 0, sizeof(*s));
  s->valid = 1;
  s->cpc = cpc;
  s->pctag = pctag;
  s->reg = reg;
  s->ctx = ctx;
  s->value = value;
  s->changed = m->cycle;
}

/* the successor slot that an edge to this child writes, without its source-predictor entry */
static cpf_m_succ_t succ_of_node(const cpf_m_node_t *child) {
  cpf_m_succ_t succ;
  memset(&succ, 0, sizeof(succ));
  succ.cpc = child->cpc;
  succ.pctag = child->pctag;
  succ.op = child->op;
  succ.word_form = child->word_form;
  succ.operand = child->operand;
  succ.chain_second = child->chain_second;
  succ.imm = child->imm;
  succ.width = child->width;
  succ.sign = child->sign;
  succ.target = child->target;
  return succ;
}

static void ct_write_edge(cpf_model_t *m, const cpf_m_node_t *parent, const cpf_m_node_t *child) {
  cpf_m_tree_t *t = &m->tree;
  cpf_m_succ_t succ;
  cpf_m_ct_t *e;
  int index = ct_find(m, parent->cpc, parent->pctag, t->ctx, t->priv);
  int s;
  int slot = -1;
  int pending;
  int early_high;
  int early_unsure;
  int index_unsure;
  int allocated;
  int full = 0;
  int conf[CPF_M_CT_WAYS];
  uint64_t order[CPF_M_CT_WAYS];
  int recent = 0;
  int recent_one = 0;
  int recent_zero = 0;
  int clears = 0;
  uint32_t early_turns = 0;
  cpf_m_ct_t old;

  succ = succ_of_node(child);
  succ.sp_idx = child->operand == OPERAND_PREDICTED
                    ? sp_allocate(m, child->cpc, child->pctag, child->sp_reg, t->ctx, t->uncertain)
                    : 0;
  if (child->operand == OPERAND_PREDICTED && m->sp[succ.sp_idx].changed == m->cycle)
    m->sp[succ.sp_idx].alloc_until = ~0ull;

  allocated = index < 0;
  if (index < 0) {
    int set = (int)(parent->cpc % (uint32_t)m->ct_sets);
    int way;
    int best = -1;
    for (way = 0; way < CPF_M_CT_WAYS && best < 0; way++)
      if (!m->ct[set * CPF_M_CT_WAYS + way].valid) best = set * CPF_M_CT_WAYS + way;
    for (way = 0; way < CPF_M_CT_WAYS; way++) {
      conf[way] = m->ct[set * CPF_M_CT_WAYS + way].conf;
      order[way] = m->ct[set * CPF_M_CT_WAYS + way].allocated;
    }
    if (best < 0) {
      ct_recent_masks(m, set, &recent, &recent_one, &recent_zero);
      best = set * CPF_M_CT_WAYS + ct_rank_victim(conf, order, recent);
    }
    index = best;
    e = &m->ct[index];
    full = e->valid;
    if (full) old = *e;
    if (e->valid && (t->uncertain || set_uncertain(m, parent->cpc))) {
      m->ct_lost[set] = 1;
      m->evicted[m->evicted_head] = *e;
      m->evicted_head = (m->evicted_head + 1) % CPF_M_EVICTED;
    }
    pending = e->late_pending;
    early_high = e->early_high;
    early_unsure = e->valid && (t->uncertain || set_uncertain(m, parent->cpc));
    early_turns = e->early_turns;

    /* A way that only a tree the model is unsure of filled may be free in the block, which
       then gives the key a lower way, so the index of the key is unsure too. */
    index_unsure = m->ct_lost[set];
    for (way = 0; way < CPF_M_CT_WAYS; way++) {
      const cpf_m_ct_t *o = &m->ct[set * CPF_M_CT_WAYS + way];
      if (o->valid && (o->uncertain || o->index_unsure)) index_unsure = 1;
    }
    memset(e, 0, sizeof(*e));
    /* verdicts of the old owner's demanded entries still reach this index */
    e->late_pending = pending;
    /* the block may have kept the old owner, and its early counter with it */
    e->late_turns = 1;
    e->early_turns = 1;
    if (early_unsure) {
      e->early_high = early_high;
      e->early_turns |= early_turns;
    }
    e->index_unsure = index_unsure;
    e->alloc_until = CPF_M_UNTIL_PENDING;
    e->recent = 1;
    e->recent_edge = 1;
    e->recent_sure = m->cycle;
    if (t->uncertain) ct_recent_unsure(e, CPF_M_UNTIL_PENDING);
    e->valid = 1;
    e->cpc = parent->cpc;
    e->pctag = parent->pctag;
    e->ctx = t->ctx;
    e->priv = t->priv;
    e->conf = (int)CPF_M_FIELD(m->regs.conf, CPF_CONF_INIT);
    e->conf_low = e->conf;
    e->conf_high = e->conf;

    /* A key that a tree the model is unsure of evicted may still be in the block's table with
       its older confidence, raised by verdicts of chains that the model followed only through
       alternative edges, which give no verdict. */
    for (way = 0; way < CPF_M_EVICTED; way++) {
      cpf_m_ct_t *lost = &m->evicted[way];
      if (lost->valid && lost->cpc == e->cpc && lost->pctag == e->pctag && lost->ctx == e->ctx &&
          lost->priv == e->priv) {
        if (lost->conf_low < e->conf_low) e->conf_low = lost->conf_low;
        e->conf_high = 3;
        lost->valid = 0;
      }
    }
    e->conf_prev = e->conf;
    e->conf_changed = m->cycle;
    e->allocated = ++m->ct_order;
    e->alloc_cycle = m->cycle;

    /* The write clears the recent bits of the other ways when every way was recent. A lookup
       that the block may make after the write keeps its bit, and the block may clear the bits
       where the model does not, or keep them where it does. */
    if (full) {
      int victims = ct_rank_victims(conf, order, recent_one, recent_zero, &clears);
      (void)victims;
      for (way = 0; way < CPF_M_CT_WAYS; way++) {
        cpf_m_ct_t *o = &m->ct[set * CPF_M_CT_WAYS + way];
        if (o == e || !o->valid) continue;
        if (recent == 0xF) {
          if ((clears & 2) || (!o->recent_edge && o->recent_sure >= m->cycle))
            ct_recent_unsure(o, CPF_M_UNTIL_PENDING);
          o->recent = 0;
          o->recent_edge = 0;
          o->recent_sure = ~0ull;
        } else if (clears & 1) {
          ct_recent_unsure(o, CPF_M_UNTIL_PENDING);
        }
      }
    }

    /* the verdicts and lookups near the write may rank another victim in the block */
    if (full) {
      int r = m->alloc_head;
      m->alloc_head = (m->alloc_head + 1) % CPF_M_ALLOCS;
      memset(&m->alloc[r], 0, sizeof(m->alloc[r]));
      m->alloc[r].valid = 1;
      m->alloc[r].cycle = m->cycle;
      m->alloc[r].set = set;
      m->alloc[r].victim = index % CPF_M_CT_WAYS;
      memcpy(m->alloc[r].conf, conf, sizeof(conf));
      memcpy(m->alloc[r].allocated, order, sizeof(order));
      m->alloc[r].recent_one = recent_one;
      m->alloc[r].recent_zero = recent_zero;
      m->alloc[r].clears = clears;
      m->alloc[r].old = old;
      m->alloc[r].flagged = ct_victim_before(m, set, index % CPF_M_CT_WAYS, index, conf, order,
                                             recent_one, recent_zero, &old);
    }
  } else if (t->uncertain) {
    /* the block may not have recorded the tree */
    if (!m->ct[index].recent) ct_recent_unsure(&m->ct[index], CPF_M_UNTIL_PENDING);
  } else {
    e = &m->ct[index];
    if (e->recent_unsure && m->cycle > e->recent_unsure_until) e->recent_unsure = 0;
    e->recent = 1;
    e->recent_edge = 1;
  }

  /* A tree the block may not have recorded can change the level and friendly flag of an
     entry, so the old ones stay possible until a tree that both record writes the entry. */
  e = &m->ct[index];
  if (e->written != 0 && (parent->level != e->level || parent->friendly != e->friendly)) {
    e->level_alt_valid = 1;
    e->level_alt = e->level;
    e->friendly_alt = e->friendly;
    e->level_settled = ~0ull;
  }
  if (e->level_alt_valid && !t->uncertain && e->level_settled == ~0ull)
    e->level_settled = m->cycle + CPF_M_SETTLE;
  e->is_load = parent->is_load;
  e->width = parent->width;
  e->sign = parent->sign;
  e->friendly = parent->friendly;
  e->level = parent->level;
  /* The block may not hold an entry that only unsure trees wrote, and then it allocates the
     entry at this write, without a mark sent before. */
  if (!allocated && e->alias && e->uncertain && e->sure_written == 0) e->alias_unsure = 1;
  e->written = m->cycle;
  if (!t->uncertain) e->sure_written = m->cycle;
  e->uncertain |= t->uncertain;
  /* A new entry takes no alias mark that was sent before its write. The block writes the
     edge some cycles after the model, so a mark sent near the write may have come before or
     after it in the block. */
  if (!allocated && m->alias_epoch[e->cpc] && !e->alias &&
      e->alloc_cycle <= m->alias_sent[e->cpc] + CPF_M_SETTLE) {
    e->alias = 1;
    e->alias_unsure = 1;
  }
  if (allocated && m->alias_epoch[e->cpc] && m->cycle - m->alias_sent[e->cpc] <= CPF_M_SETTLE)
    e->uncertain = 1;

  for (s = 0; s < CPF_M_SLOTS && slot < 0; s++)
    if (e->slot[s].valid && e->slot[s].succ.cpc == succ.cpc &&
        e->slot[s].succ.pctag == succ.pctag && e->slot[s].succ.op == succ.op)
      slot = s;
  if (slot >= 0) {
    if (e->slot[slot].count < 3) e->slot[slot].count++;
    e->slot[slot].succ = succ;
    if (!t->uncertain) e->slot[slot].unsure = 0;
  } else {
    for (s = 0; s < CPF_M_SLOTS && slot < 0; s++)
      if (!e->slot[s].valid) slot = s;
    if (slot >= 0) e->slot[slot].unsure = t->uncertain;
    if (slot < 0) {
      for (s = 0; s < CPF_M_SLOTS; s++)
        if (e->slot[s].count > 0) e->slot[s].count--;
      for (s = 0; s < CPF_M_SLOTS && slot < 0; s++)
        if (e->slot[s].count == 0) slot = s;
      if (slot >= 0) {
        e->slot[slot].prev_valid = 1;
        e->slot[slot].prev = e->slot[slot].succ;
        e->slot[slot].replaced = m->cycle;
        e->slot[slot].prev_unsure = t->uncertain;
        e->slot[slot].unsure = 0;
      }
    }
    if (slot >= 0) {
      e->slot[slot].valid = 1;
      e->slot[slot].succ = succ;
      e->slot[slot].count = 1;
    }
  }
  cpf_m_event(m, CPF_EV_EDGE_WRITTEN, 1);
}

/* detector */

static void tree_paths(cpf_m_tree_t *t) {
  int i;
  for (i = 1; i < t->nodes; i++) {
    if (t->node[i].target) {
      int j = i;
      while (j > 0 && !t->node[j].on_path) {
        t->node[j].on_path = 1;
        j = t->node[j].parent;
      }
    }
  }
}

static void tree_close(cpf_model_t *m, int closing_written) {
  cpf_m_tree_t *t = &m->tree;
  int ahead = m->fifo_level + m->fifo_written - closing_written;
  int i;

  tree_paths(t);
  for (i = 1; i < t->nodes; i++)
    if (t->node[i].on_path) ct_write_edge(m, &t->node[t->node[i].parent], &t->node[i]);
  if (t->uncertain) {
    m->trees_uncertain++;
  } else {
    m->trees_sure++;
  }
  cpf_m_event(m, CPF_EV_TREE_RECORDED, 1);
  t->open = 0;

  /* The hardware still drains its fifo and walks the paths. The records ahead of the closing
     one include those of lower lanes in its own cycle, and a part of four still costs a cycle. */
  m->busy_until = m->cycle + (uint64_t)((ahead + CPF_M_DETECT_WIDTH - 1) / CPF_M_DETECT_WIDTH) +
                  (uint64_t)m->node_entries + 8;
  for (i = 0; i < CPF_M_SP; i++)
    if (m->sp[i].alloc_until == ~0ull) m->sp[i].alloc_until = m->busy_until;
  for (i = 0; i < CPF_M_ALLOCS; i++)
    if (m->alloc[i].valid && m->alloc[i].cycle == m->cycle && m->alloc[i].until == 0)
      m->alloc[i].until = m->busy_until;
  for (i = 0; i < m->ct_entries; i++) {
    if (m->ct[i].alloc_until == CPF_M_UNTIL_PENDING) m->ct[i].alloc_until = m->busy_until;
    if (m->ct[i].recent_unsure_until == CPF_M_UNTIL_PENDING)
      m->ct[i].recent_unsure_until = m->busy_until;
  }
}

static const cpf_m_cand_t *cand_lookup(const cpf_m_cand_t *table, uint32_t cpc) {
  int i;
  for (i = 0; i < CPF_M_CAND; i++)
    if (table[i].valid && table[i].cpc == cpc) return &table[i];
  return NULL;
}

/* The model rewrites its candidates when the scan ends, and the block matches commit records
   against the new ones from that cycle at the earliest and from the 51st edge after the
   epoch's end at the latest. A tree opened in between is followed twice, the second time
   against the old candidates. */
static int cands_settling(const cpf_model_t *m) {
  return m->epoch_seen && !m->selecting && m->cycle < m->epoch_end + CPF_M_CAND_SETTLE;
}

/* A load of another tag after the settle may teach the block that tag when the model learned
   its own tag inside the settle interval, and the load that teaches a tag is matched with it. */
static int alt_tag_teaches(const cpf_model_t *m, const cpf_m_cand_t *cand, uint32_t pctag) {
  return cand->tag_valid && cand->pctag != pctag && cand->tag_unsure && !cand->alt_tag_valid &&
         !cands_settling(m) && (!cand->alias || cand->alias_unsure);
}

static const cpf_m_cand_t *tree_cands(const cpf_model_t *m, const cpf_m_tree_t *t) {
  return t->old_cands ? m->cand_old : m->cand;
}

static void tree_init(cpf_model_t *m, cpf_m_tree_t *t, const cpf_m_cand_t *cand, uint32_t cpc,
                      uint32_t pctag, const cpf_model_decode_t *d, int rd, int uncertain) {
  int i;

  memset(t, 0, sizeof(*t));
  t->open = 1;
  t->ctx = m->ctx;
  t->priv = m->priv;
  t->friendly = cand->friendly;
  t->level = cand->level;
  t->uncertain = uncertain;
  for (i = 0; i < CPF_M_REGS; i++) t->map[i] = -1;
  t->node[0].cpc = cpc;
  t->node[0].pctag = pctag;
  t->node[0].op = CPF_OP_LOAD;
  t->node[0].is_load = 1;
  t->node[0].width = d->width;
  t->node[0].sign = d->sign;
  t->node[0].parent = -1;
  t->node[0].friendly = cand->friendly;
  t->node[0].level = cand->level;
  t->nodes = 1;
  if (rd != 0) t->map[rd] = 0;
}

static void tree_open(cpf_model_t *m, const cpf_m_cand_t *cand, uint32_t cpc, uint32_t pctag,
                      const cpf_model_decode_t *d, int rd, int uncertain) {
  tree_init(m, &m->tree, cand, cpc, pctag, d, rd, uncertain);
  m->fifo_level = 0;
}

/* A load is a target of the model's own tree by the tag and mark the model holds, and of an
   alternative tree also by the tag or unmarked candidate that the block may hold instead. */
static int cand_target(const cpf_model_t *m, const cpf_m_cand_t *cand, uint32_t pctag, int alt) {
  return cand != NULL && cand->target && (!cand->alias || (alt && cand->alias_unsure)) &&
         (!cand->tag_valid || cand->pctag == pctag ||
          (alt && cand->alt_tag_valid && cand->alt_pctag == pctag) ||
          (alt && alt_tag_teaches(m, cand, pctag)));
}

/* decides one record for a tree, and tells whether the tree closes at it */
static int tree_node(cpf_model_t *m, cpf_m_tree_t *t, const cpf_model_decode_t *d, uint32_t cpc,
                     uint32_t pctag, int rd, int rs1, int rs2) {
  int parent = -1;
  int operand = OPERAND_IMM;
  int chain_second = 0;
  int sp_reg = 0;
  int is_load = d->op == CPF_OP_LOAD || d->op == CPF_OP_FP_LOAD;
  int supported = d->op >= CPF_OP_ADD && d->op <= CPF_OP_XOR;

  t->count++;

  if (is_load) {
    if (rs1 != 0) parent = t->map[rs1];
  } else if (supported && d->imm_form) {
    if (rs1 != 0) parent = t->map[rs1];
  } else if (supported) {
    int n1 = rs1 != 0 ? t->map[rs1] : -1;
    int n2 = rs2 != 0 ? t->map[rs2] : -1;
    if (n1 >= 0 && n2 >= 0) {
      if (n1 == n2) {
        parent = n1;
        operand = OPERAND_CHAIN;
      }
    } else if (n1 >= 0) {
      parent = n1;
      operand = OPERAND_PREDICTED;
      sp_reg = rs2;
    } else if (n2 >= 0) {
      parent = n2;
      operand = OPERAND_PREDICTED;
      sp_reg = rs1;
      chain_second = 1;
    }
  }

  if (parent >= 0) {
    cpf_m_node_t *n = &t->node[t->nodes];
    const cpf_m_cand_t *cand = cand_lookup(tree_cands(m, t), cpc);
    memset(n, 0, sizeof(*n));
    n->cpc = cpc;
    n->pctag = pctag;
    n->op = d->op;
    n->word_form = d->word_form;
    n->operand = operand;
    n->chain_second = chain_second;
    n->imm = (uint32_t)d->imm & 0xFFF;
    n->sp_reg = sp_reg;
    n->width = d->width;
    n->sign = d->sign;
    n->is_load = d->op == CPF_OP_LOAD;
    n->fp = d->op == CPF_OP_FP_LOAD;
    n->parent = parent;
    n->target = is_load && cand_target(m, cand, pctag, t != &m->tree);
    n->friendly = is_load && cand != NULL && cand->friendly;
    n->level = is_load && cand != NULL ? cand->level : LEVEL_L1;
    if (d->writes_rd && d->op != CPF_OP_FP_LOAD) t->map[rd] = t->nodes;
    t->nodes++;
  } else if (d->writes_rd) {
    t->map[rd] = -1;
  }

  return t->nodes >= m->node_entries || t->count >= CPF_M_TREE_WINDOW - 1;
}

static void tree_step(cpf_model_t *m, const cpf_model_decode_t *d, uint32_t cpc, uint32_t pctag,
                      int rd, int rs1, int rs2) {
  int is_load = d->op == CPF_OP_LOAD || d->op == CPF_OP_FP_LOAD;

  /* A child load that only the block's possible tag or mark makes a target gives the block's
     tree more paths than the model's. The tree is then also followed as an alternative tree
     from this record on, once, because that copy takes every later such load as well. */
  if (is_load && !m->tree.forked && rs1 != 0 && m->tree.map[rs1] >= 0) {
    const cpf_m_cand_t *cand = cand_lookup(tree_cands(m, &m->tree), cpc);
    if (!cand_target(m, cand, pctag, 0) && cand_target(m, cand, pctag, 1)) {
      int i;
      m->tree.forked = 1;
      for (i = 0; i < CPF_M_ALT_TREES; i++) {
        if (!m->alt_tree[i].open) {
          m->alt_tree[i] = m->tree;
          m->alt_tree[i].uncertain = 1;
          break;
        }
      }
    }
  }
  if (d->writes_rd || is_load) m->fifo_written++;
  if (tree_node(m, &m->tree, d, cpc, pctag, rd, rs1, rs2)) tree_close(m, d->writes_rd || is_load);
}

/* alternative trees */

static int succ_same(const cpf_m_succ_t *a, const cpf_m_succ_t *b) {
  return a->cpc == b->cpc && a->pctag == b->pctag && a->op == b->op &&
         a->word_form == b->word_form && a->operand == b->operand &&
         a->chain_second == b->chain_second && a->imm == b->imm && a->width == b->width &&
         a->sign == b->sign;
}

/* the next entry of the alternative edge ring, written at this cycle */
static void alt_edge_push(cpf_model_t *m, uint32_t cpc, uint32_t pctag, int ctx, int priv,
                          int is_load, int width, int sign, int friendly, int level,
                          const cpf_m_succ_t *succ) {
  cpf_m_alt_edge_t *a = &m->alt_edge[m->alt_edge_head];
  m->alt_edge_head = (m->alt_edge_head + 1) % CPF_M_ALT_EDGES;
  if (!a->valid) m->alt_edges++;
  a->valid = 1;
  a->cpc = cpc;
  a->pctag = pctag;
  a->ctx = ctx;
  a->priv = priv;
  a->is_load = is_load;
  a->width = width;
  a->sign = sign;
  a->friendly = friendly;
  a->level = level;
  a->succ = *succ;
  a->written = m->cycle;
}

/* The block may hold the entry in place of one the model keeps, so a full set makes the
   model's victim uncertain. */
static void alt_edge_add(cpf_model_t *m, const cpf_m_tree_t *t, const cpf_m_node_t *parent,
                         const cpf_m_node_t *child) {
  cpf_m_alt_edge_t *a;
  cpf_m_succ_t succ;
  int i;

  succ = succ_of_node(child);
  succ.sp_idx = -1;
  if (child->operand == OPERAND_PREDICTED)
    sp_alt_add(m, child->cpc, child->pctag, child->sp_reg, t->ctx);

  for (i = 0; i < CPF_M_ALT_EDGES; i++) {
    a = &m->alt_edge[i];
    if (a->valid && a->cpc == parent->cpc && a->pctag == parent->pctag && a->ctx == t->ctx &&
        a->priv == t->priv && a->is_load == parent->is_load && a->width == parent->width &&
        a->sign == parent->sign && a->friendly == parent->friendly &&
        a->level == parent->level && succ_same(&a->succ, &succ)) {
      a->written = m->cycle;
      return;
    }
  }

  if (ct_find(m, parent->cpc, parent->pctag, t->ctx, t->priv) < 0) {
    int set = (int)(parent->cpc % (uint32_t)m->ct_sets);
    int way;
    int conf[CPF_M_CT_WAYS];
    uint64_t order[CPF_M_CT_WAYS];
    int recent;
    int one;
    int zero;
    int clears;
    int victims;
    for (way = 0; way < CPF_M_CT_WAYS; way++) {
      const cpf_m_ct_t *e = &m->ct[set * CPF_M_CT_WAYS + way];
      if (!e->valid) break;
      conf[way] = e->conf;
      order[way] = e->allocated;
    }
    if (way == CPF_M_CT_WAYS) {
      ct_recent_masks(m, set, &recent, &one, &zero);
      victims = ct_rank_victims(conf, order, one, zero, &clears);
      m->ct_lost[set] = 1;
      for (way = 0; way < CPF_M_CT_WAYS; way++) {
        if ((victims >> way) & 1) m->ct[set * CPF_M_CT_WAYS + way].uncertain = 1;
        if (clears & 1) ct_recent_unsure(&m->ct[set * CPF_M_CT_WAYS + way], m->cycle + CPF_M_SETTLE);
      }
    }
  }

  alt_edge_push(m, parent->cpc, parent->pctag, t->ctx, t->priv, parent->is_load, parent->width,
                parent->sign, parent->friendly, parent->level, &succ);
}

/* the slots of an entry that the block may still hold */
static void alt_edge_keep(cpf_model_t *m, const cpf_m_ct_t *old) {
  int s;
  int i;
  for (s = 0; s < CPF_M_SLOTS; s++) {
    cpf_m_succ_t succ;
    if (!old->slot[s].valid) continue;
    succ = old->slot[s].succ;
    succ.sp_idx = -1;

    /* an edge already kept is only refreshed, so that the ring holds more distinct edges */
    for (i = 0; i < CPF_M_ALT_EDGES; i++) {
      cpf_m_alt_edge_t *a = &m->alt_edge[i];
      if (a->valid && a->cpc == old->cpc && a->pctag == old->pctag && a->ctx == old->ctx &&
          a->priv == old->priv && a->is_load == old->is_load && a->width == old->width &&
          a->sign == old->sign && a->friendly == old->friendly && a->level == old->level &&
          succ_same(&a->succ, &succ)) {
        a->written = m->cycle;
        break;
      }
    }
    if (i < CPF_M_ALT_EDGES) continue;
    alt_edge_push(m, old->cpc, old->pctag, old->ctx, old->priv, old->is_load, old->width,
                  old->sign, old->friendly, old->level, &succ);
  }
}

static void alt_tree_close(cpf_model_t *m, cpf_m_tree_t *t) {
  int i;
  tree_paths(t);
  for (i = 1; i < t->nodes; i++)
    if (t->node[i].on_path) alt_edge_add(m, t, &t->node[t->node[i].parent], &t->node[i]);
  t->open = 0;

  /* a copy of the model's tree is the same tree of the block */
  if (!t->forked) m->trees_alt++;
}

static void alt_tree_open(cpf_model_t *m, const cpf_m_cand_t *cand, uint32_t cpc, uint32_t pctag,
                          const cpf_model_decode_t *d, int rd, int old_cands) {
  int i;
  for (i = 0; i < CPF_M_ALT_TREES; i++) {
    if (!m->alt_tree[i].open) {
      tree_init(m, &m->alt_tree[i], cand, cpc, pctag, d, rd, 1);
      m->alt_tree[i].old_cands = old_cands;
      break;
    }
  }

  /* the twin that the block opens against the old candidates */
  if (!old_cands && cands_settling(m)) {
    const cpf_m_cand_t *old = cand_lookup(m->cand_old, cpc);
    if (old != NULL && !old->alias && (!old->tag_valid || old->pctag == pctag))
      alt_tree_open(m, old, cpc, pctag, d, rd, 1);
  }
}

static int alt_friendly(const cpf_model_t *m, uint32_t cpc, uint32_t pctag, int ctx, int priv) {
  int i;
  for (i = 0; i < CPF_M_ALT_EDGES && m->alt_edges > 0; i++) {
    const cpf_m_alt_edge_t *a = &m->alt_edge[i];
    if (a->valid && a->is_load && a->friendly && a->cpc == cpc && a->pctag == pctag &&
        a->ctx == ctx && a->priv == priv)
      return i;
  }
  return -1;
}

/* whether the model's entry or an alternative tree holds the key at another level */
static int alt_level(const cpf_model_t *m, uint32_t cpc, uint32_t pctag, int ctx, int priv,
                     int level) {
  int entry = ct_find(m, cpc, pctag, ctx, priv);
  int i;
  if (m->alt_edges == 0) return 0;
  if (entry >= 0 && m->ct[entry].level != level) return 1;

  /* a tree that both record settles the level */
  for (i = 0; i < CPF_M_ALT_EDGES; i++) {
    const cpf_m_alt_edge_t *a = &m->alt_edge[i];
    if (a->valid && a->cpc == cpc && a->pctag == pctag && a->ctx == ctx && a->priv == priv &&
        a->level != level && (entry < 0 || a->written > m->ct[entry].sure_written))
      return 1;
  }
  return 0;
}

static int alt_key(const cpf_model_t *m, uint32_t cpc, uint32_t pctag, int ctx, int priv,
                   int load) {
  int i;
  if (m->alt_edges == 0) return -1;
  for (i = 0; i < CPF_M_ALT_EDGES; i++) {
    const cpf_m_alt_edge_t *a = &m->alt_edge[i];
    if (a->valid && a->cpc == cpc && a->pctag == pctag && a->ctx == ctx && a->priv == priv &&
        (!load || a->is_load))
      return i;
  }
  return -1;
}

/* source predictor */

static void sp_reeval(cpf_model_t *m, int index);

static void sp_set(cpf_model_t *m, int index, uint64_t value, int conf) {
  cpf_m_sp_t *s = &m->sp[index];
  if (s->value == value && s->conf == conf) return;
  s->prev_value = s->value;
  s->prev_conf = s->conf;
  s->value = value;
  s->conf = conf;
  s->changed = m->cycle;
  sp_reeval(m, index);
}

/* candidates, aliasing and tree triggers */

static void alias_mark_as(cpf_model_t *m, uint32_t cpc, int unsure) {
  int i;
  m->alias_epoch[cpc] = 1;
  m->alias_sent[cpc] = m->cycle;
  m->alias_unsure[cpc] = (uint8_t)unsure;
  for (i = 0; i < m->ct_entries; i++) {
    /* the block writes an entry up to the idle bound after the model, maybe after the mark */
    int fresh = m->cycle <= m->ct[i].alloc_cycle + CPF_M_SETTLE;
    if (!m->ct[i].valid || m->ct[i].cpc != cpc) continue;
    m->ct[i].alias_unsure = (unsure || fresh) && (!m->ct[i].alias || m->ct[i].alias_unsure);
    m->ct[i].alias = 1;
  }
}

static void alias_mark(cpf_model_t *m, uint32_t cpc) { alias_mark_as(m, cpc, 0); }

/* an entry that only trees the model is unsure of wrote, which the block may not hold */
static int ct_maybe_absent(const cpf_m_ct_t *e) { return e->uncertain && e->sure_written == 0; }

/* A lookup that matches two entries marks the cPC for sure only when the block surely holds
   two of them. */
static void alias_mark_matched(cpf_model_t *m, uint32_t cpc, const int *matched, int matches) {
  int present = 0;
  int i;
  for (i = 0; i < matches; i++) present += !ct_maybe_absent(&m->ct[matched[i]]);
  alias_mark_as(m, cpc, present < 2);
}

static void trigger_note(cpf_model_t *m, int sure) {
  if (!m->trigger_seen || m->trigger_cycle != m->cycle) {
    m->trigger_seen = 1;
    m->trigger_cycle = m->cycle;
    m->trigger_sure = 0;
  }
  m->trigger_sure |= sure;
}

/* tag learning and alias marks, from integer and floating-point loads alike */
static void load_learn(cpf_model_t *m, uint32_t cpc, uint32_t pctag) {
  cpf_m_cand_t *cand = (cpf_m_cand_t *)cand_lookup(m->cand, cpc);
  const cpf_m_cand_t *old = cand_lookup(m->cand_old, cpc);

  /* A record between the scan end and the settle may be matched against the old candidates,
     which would not mark it, so its mark is only possible until a load after the settle. */
  if (cand != NULL) {
    int learned_here = 0;
    if (!cand->tag_valid) {
      cand->tag_valid = 1;
      cand->pctag = pctag;
      cand->tag_unsure = cands_settling(m);
    } else if (alt_tag_teaches(m, cand, pctag)) {
      /* a block that did not learn the earlier tag learns this one and marks nothing */
      cand->alt_tag_valid = 1;
      cand->alt_pctag = pctag;
      learned_here = 1;
      if (!cand->alias) alias_mark_as(m, cpc, 1);
      cand->alias = 1;
      cand->alias_unsure = 1;
    } else if (cand->pctag != pctag && !cand->alias && cand->alt_tag_valid &&
               cand->alt_pctag == pctag && !cands_settling(m)) {
      /* a load of the tag that the block may have learned instead is possibly a trigger */
      cand->alias = 1;
      cand->alias_unsure = 1;
      alias_mark_as(m, cpc, 1);
    } else if (cand->pctag != pctag && !cand->alias) {
      int old_marks = old != NULL && old->tag_valid && old->pctag != pctag && !old->alias;
      cand->alias = 1;
      cand->alias_unsure = cands_settling(m);
      alias_mark_as(m, cpc, cands_settling(m) && !old_marks);
    } else if (cand->pctag != pctag && (m->alias_unsure[cpc] || cand->alias_unsure) &&
               !cands_settling(m) && !(cand->alt_tag_valid && cand->alt_pctag == pctag)) {
      cand->alias_unsure = 0;
      alias_mark(m, cpc);
    } else if (cand->pctag == pctag && cand->alt_tag_valid && cand->alias &&
               cand->alias_unsure && !cands_settling(m)) {
      /* the earlier tag aliases a candidate that learned the later one */
      cand->alias_unsure = 0;
      alias_mark(m, cpc);
    }
    /* the tag is settled once the mark is sure or a load of it comes first after the settle */
    if (!cands_settling(m) && !learned_here &&
        ((cand->alias && !cand->alias_unsure) || (cand->pctag == pctag && !cand->alt_tag_valid)))
      cand->tag_unsure = 0;
  }
}

static void load_lookup(cpf_model_t *m, const cpf_model_decode_t *d, uint32_t cpc, uint32_t pctag,
                        int rd) {
  cpf_m_cand_t *cand = (cpf_m_cand_t *)cand_lookup(m->cand, cpc);
  const cpf_m_cand_t *old = cand_lookup(m->cand_old, cpc);
  int settling = m->epoch_seen && m->cycle < m->epoch_end + CPF_M_EPOCH_SETTLE;
  int use_seen = 0;
  int low_seen = 0;

  load_learn(m, cpc, pctag);

  /* a trigger of a disabled engine is neither opened nor counted */
  if (!cpf_m_engine_enabled(m, ENGINE_CORR)) return;

  if (cand != NULL) {
    use_seen = cand->use;
    low_seen = cand->use_low;
  }

  /* A root's decrement reaches the candidate table two cycles after it, so a load of the
     root's cycle or of the next two sees the count from before it. A root that spent the last
     use is therefore followed by busy triggers. */
  if (cand != NULL && cand->decremented &&
      m->cycle <= cand->decrement_cycle + CPF_M_USE_SETTLE) {
    use_seen = cand->use_before;
    low_seen = cand->use_low_before;
  }

  /* The block may open its tree at any trigger up to the idle bound, so the model opens at the
     first and keeps the use count as a range: use if every uncertain opening was busy in the
     block, use_low if every one opened. A block tree the model does not follow can stay open
     for a whole window after its root, so the bound is pushed past that window.
     Only the first trigger of a cycle can open a tree, so a later one is busy for sure once an
     earlier one surely was a trigger, which needs a use count that is surely nonzero. */
  if (cand != NULL && !cand->alias && cand->pctag == pctag && use_seen > 0) {
    int sure = low_seen > 0 && !settling;
    int earlier = m->trigger_seen && m->trigger_cycle == m->cycle;
    if (m->tree.open || (earlier && m->trigger_sure)) {
      int certain = (earlier && m->trigger_sure) || (m->tree.open && !m->tree.uncertain);
      cpf_m_event(m, CPF_EV_TRIGGER_BUSY, 1);
      if (sure && certain) {
        m->busy_sure++;
      } else {
        m->busy_possible++;
      }
      if (m->tree.open && m->tree.uncertain) m->late_close = m->insns + CPF_M_TREE_WINDOW - 1;

      /* The block may have been busy at the model's root and idle here, and then opened a
         tree in place of the model's. It may do so at every such trigger while the model's
         tree is unsure, so each one may spend a use, and a later lane behind a trigger that is
         not sure may be the first of its cycle. */
      if (!certain && (!earlier || !m->trigger_sure)) {
        alt_tree_open(m, cand, cpc, pctag, d, rd, 0);
        if (cand->use_low > 0) cand->use_low--;
      }
    } else {
      int busy = m->cycle <= m->busy_until || m->late_close != 0 || settling || earlier;
      int uncertain = busy || low_seen == 0;

      /* a second decrement before the first one lands keeps the widest range */
      cand->decremented = 1;
      cand->decrement_cycle = m->cycle;
      cand->use_before = use_seen;
      cand->use_low_before = cand->use_low;
      if (!busy && cand->use > 0) cand->use--;
      if (cand->use_low > 0) cand->use_low--;
      if (busy) m->late_close = m->insns + CPF_M_TREE_WINDOW - 1;
      if (busy) m->busy_possible++;
      tree_open(m, cand, cpc, pctag, d, rd, uncertain);
      if (cands_settling(m)) {
        const cpf_m_cand_t *twin = cand_lookup(m->cand_old, cpc);
        if (twin != NULL && !twin->alias && (!twin->tag_valid || twin->pctag == pctag))
          alt_tree_open(m, twin, cpc, pctag, d, rd, 1);
      }
    }
    trigger_note(m, sure);
  } else if (cand != NULL && cand->alias && cand->alias_unsure &&
             (cand->pctag == pctag || (cand->alt_tag_valid && cand->alt_pctag == pctag)) &&
             use_seen > 0 && !cands_settling(m)) {
    /* The block's candidate may be unaliased, and then this load is a trigger. A tree it
       opens here is followed beside the model's, and its use is only possibly spent. */
    if (m->tree.open || (m->trigger_seen && m->trigger_cycle == m->cycle)) {
      m->busy_possible++;
      if (m->tree.open && m->tree.uncertain) {
        m->late_close = m->insns + CPF_M_TREE_WINDOW - 1;
        alt_tree_open(m, cand, cpc, pctag, d, rd, 0);
      }
    } else {
      m->busy_possible++;
      m->late_close = m->insns + CPF_M_TREE_WINDOW - 1;
      if (cand->use_low > 0) cand->use_low--;
      alt_tree_open(m, cand, cpc, pctag, d, rd, 0);
    }
    trigger_note(m, 0);
  } else if (settling && old != NULL && !old->alias && (!old->tag_valid || old->pctag == pctag) &&
             old->use > 0) {
    /* The hardware may still select from the previous epoch's table. A tree that the model
       is unsure the block opened may have left it idle for this one. */
    m->busy_possible++;
    if (!m->tree.open) {
      tree_open(m, old, cpc, pctag, d, rd, 1);
      m->tree.old_cands = 1;
    } else if (m->tree.uncertain) {
      m->late_close = m->insns + CPF_M_TREE_WINDOW - 1;
      alt_tree_open(m, old, cpc, pctag, d, rd, 1);
    }
    trigger_note(m, 0);
  }
}

/* offset histogram of friendly producer loads */

/* A word qualifies for sure when it does at its lowest count with the other counters at their
   highest, and possibly when it does at its highest count with the others at their lowest. */
static uint32_t histogram_mask_range(const cpf_model_t *m, const cpf_m_histogram_t *h,
                                     int possible) {
  uint32_t divisor = CPF_M_FIELD(m->regs.extract, CPF_EXTRACT_OFFSET_DIV);
  uint32_t low = 0;
  uint32_t high = 0;
  uint32_t mask = 0;
  int k;
  for (k = 0; k < 8; k++) {
    low += h->count[k];
    high += h->count[k] + h->spread[k];
  }
  for (k = 0; k < 8; k++) {
    uint32_t top = h->count[k] + h->spread[k];
    uint32_t word = possible ? top : h->count[k];
    uint32_t others = possible ? low - h->count[k] : high - top;
    if (word * divisor > word + others) mask |= 1u << k;
  }
  return mask;
}

/* words that qualify whatever value each counter holds in its range */
static uint32_t histogram_mask(const cpf_model_t *m, const cpf_m_histogram_t *h) {
  return histogram_mask_range(m, h, 0);
}

/* words that qualify for some value of each counter in its range */
static uint32_t histogram_words(const cpf_model_t *m, const cpf_m_histogram_t *h) {
  return histogram_mask_range(m, h, 1);
}

static const cpf_m_histogram_view_t *histogram_view(const cpf_model_t *m, int view) {
  return view == 0 ? &m->histogram : &m->histogram_view[view - 1];
}

static const cpf_m_histogram_t *histogram_find(const cpf_m_histogram_view_t *v, uint32_t cpc,
                                               int ctx) {
  int i;
  for (i = 0; i < CPF_M_HISTOGRAM; i++)
    if (v->entry[i].valid && v->entry[i].cpc == cpc && v->entry[i].ctx == ctx) return &v->entry[i];
  return NULL;
}

/* every qualifying mask of a histogram entry from a cycle on, in every view, because the block
   reads it at a queue insertion that the model does not time */
static uint32_t friendly_masks(const cpf_model_t *m, uint32_t cpc, int ctx, uint64_t since,
                               int gone_only) {
  uint32_t masks = 0;
  int view;
  int k;
  int n;
  for (view = gone_only ? m->histogram_views + 1 : 0;
       view <= m->histogram_views + CPF_M_HISTOGRAM_GONE; view++) {
    const cpf_m_histogram_t *h;
    uint64_t before = 0;
    int earlier = -1;
    if (view <= m->histogram_views) {
      h = histogram_find(histogram_view(m, view), cpc, ctx);
    } else {
      /* an entry of any view replaced since then */
      h = &m->histogram_gone[view - m->histogram_views - 1];
      if (!h->valid || h->cpc != cpc || h->ctx != ctx ||
          m->histogram_gone_cycle[view - m->histogram_views - 1] < since)
        continue;
    }
    if (h == NULL) continue;
    masks |= histogram_words(m, h);
    n = h->mask_changes < CPF_M_MASK_LOG ? h->mask_changes : CPF_M_MASK_LOG;
    for (k = 0; k < n; k++) {
      if (h->mask_cycle[k] >= since || h->mask_changes > CPF_M_MASK_LOG) {
        masks |= h->mask_log[k];
      } else if (earlier < 0 || h->mask_cycle[k] >= before) {
        earlier = k;
        before = h->mask_cycle[k];
      }
    }
    if (earlier >= 0) masks |= h->mask_log[earlier];
  }
  for (k = 0; k < CPF_M_HISTOGRAM_GHOSTS; k++) {
    const cpf_m_histogram_t *h = &m->histogram_ghost[k];
    if (h->valid && h->cpc == cpc && h->ctx == ctx) masks |= histogram_words(m, h);
  }
  return masks;
}

uint32_t cpf_m_friendly_masks(const cpf_model_t *m, uint32_t cpc, int ctx, uint64_t since) {
  return friendly_masks(m, cpc, ctx, since, 0);
}

/* A replaced entry is kept, once for all views that replace it alike, with the cycle of the
   replacement, because a trigger looked up before then may have read its words. */
static void histogram_gone(cpf_model_t *m, const cpf_m_histogram_t *h) {
  int i;
  for (i = 0; i < CPF_M_HISTOGRAM_GONE; i++) {
    cpf_m_histogram_t *g = &m->histogram_gone[i];
    if (g->valid && g->cpc == h->cpc && g->ctx == h->ctx && g->mask_changes == h->mask_changes &&
        memcmp(g->mask_cycle, h->mask_cycle, sizeof(g->mask_cycle)) == 0 &&
        memcmp(g->mask_log, h->mask_log, sizeof(g->mask_log)) == 0) {
      m->histogram_gone_cycle[i] = m->cycle;
      return;
    }
  }
  i = m->histogram_gone_head;
  m->histogram_gone_head = (i + 1) % CPF_M_HISTOGRAM_GONE;
  m->histogram_gone[i] = *h;
  m->histogram_gone_cycle[i] = m->cycle;
}

/* the ranges of an entry widen to hold the counts of another of the same key */
static void histogram_entry_widen(cpf_m_histogram_t *into, const cpf_m_histogram_t *from) {
  int k;
  for (k = 0; k < 8; k++) {
    uint32_t low = from->count[k] < into->count[k] ? from->count[k] : into->count[k];
    uint32_t high = into->count[k] + into->spread[k];
    if (from->count[k] + from->spread[k] > high) high = from->count[k] + from->spread[k];
    into->count[k] = low;
    into->spread[k] = high - low;
  }
}

/* An entry that a view past the limit drops is kept as a ghost, once a key. Past the ghost
   limit the oldest ghost is lost. */
static void histogram_ghost_add(cpf_model_t *m, const cpf_m_histogram_t *h) {
  int i;
  for (i = 0; i < CPF_M_HISTOGRAM_GHOSTS; i++) {
    cpf_m_histogram_t *g = &m->histogram_ghost[i];
    if (g->valid && g->cpc == h->cpc && g->ctx == h->ctx) {
      histogram_entry_widen(g, h);
      return;
    }
  }
  for (i = 0; i < CPF_M_HISTOGRAM_GHOSTS && m->histogram_ghost[i].valid; i++) {
  }
  if (i == CPF_M_HISTOGRAM_GHOSTS) {
    i = m->histogram_ghost_head;
    m->histogram_ghost_head = (i + 1) % CPF_M_HISTOGRAM_GHOSTS;
  }
  m->histogram_ghost[i] = *h;
  m->histogram_ghost[i].mask_changes = 0;
}

/* A ghost may count a load of its key, or have lost it, or be taken again by it, so each
   counter may fall to the load's count and rise by it. */
static void histogram_ghost_count(cpf_model_t *m, uint32_t cpc, uint64_t addr) {
  int word = (int)((addr >> 3) & 7);
  int i;
  int k;
  for (i = 0; i < CPF_M_HISTOGRAM_GHOSTS; i++) {
    cpf_m_histogram_t *g = &m->histogram_ghost[i];
    int halve = 0;
    if (!g->valid || g->cpc != cpc || g->ctx != m->ctx) continue;
    if (g->count[word] + g->spread[word] + 1 > 15) halve = 1;
    for (k = 0; k < 8; k++) {
      uint32_t add = k == word ? 1u : 0u;
      uint32_t high = g->count[k] + g->spread[k] + add;
      uint32_t low = g->count[k] < add ? g->count[k] : add;
      if (halve) low = (g->count[k] >> 1) < add ? (g->count[k] >> 1) : add;
      if (high > 15) high = 15;
      g->count[k] = low;
      g->spread[k] = high - low;
    }
  }
}

/* The entries that a load can take, an invalid entry or the lowest total at the start of the
   cycle, never the entry allocated in the cycle before. Each entry can hold any total from its
   lowest to its highest, and a merged view may not know which entry the block allocated in the
   cycle before, so more than one entry may qualify. A view does not keep the entry indices of
   the block, so a tie may go either way. */
static uint32_t histogram_victims(const cpf_model_t *m, const cpf_m_histogram_view_t *v) {
  uint32_t low[CPF_M_HISTOGRAM];
  uint32_t high[CPF_M_HISTOGRAM];
  uint32_t recent = 0;
  uint32_t victims = 0;
  int none = 1;
  int skip;
  int i;
  int j;
  int k;
  for (j = 0; j < CPF_M_HISTOGRAM; j++)
    if (!v->entry[j].valid) return 1u << j;
  for (j = 0; j < CPF_M_HISTOGRAM; j++) {
    low[j] = 0;
    high[j] = 0;
    for (k = 0; k < 8; k++) {
      low[j] += v->entry[j].count[k];
      high[j] += v->entry[j].count[k] + v->entry[j].spread[k];
    }
  }
  if (v->alloc_cycle + 1 == m->cycle) {
    recent = v->alloc_also;
    if (v->alloc >= 0) recent |= 1u << v->alloc;
    none = v->alloc_none || recent == 0;
  }
  for (skip = none ? -1 : 0; skip < CPF_M_HISTOGRAM; skip++) {
    if (skip >= 0 && !((recent >> skip) & 1)) continue;
    for (j = 0; j < CPF_M_HISTOGRAM; j++) {
      int lowest = j != skip;
      for (i = 0; i < CPF_M_HISTOGRAM && lowest; i++)
        if (i != j && i != skip && low[j] > high[i]) lowest = 0;
      if (lowest) victims |= 1u << j;
    }
  }
  return victims;
}

static void histogram_view_add(cpf_model_t *m, const cpf_m_histogram_view_t *v);

/* the key that the entry taken in the cycle before held, which it still matches */
#define HISTOGRAM_LOST (-2)

static int histogram_old_key(const cpf_model_t *m, const cpf_m_histogram_view_t *v, uint32_t cpc,
                             int ctx) {
  return v->alloc_old_valid && v->alloc_cycle + 1 == m->cycle && v->alloc_old_cpc == cpc &&
         v->alloc_old_ctx == ctx;
}

/* A counted load counts in the cycle after its commit cycle. One entry is allocated a cycle,
   for the lower load that misses. A load with another missing key is not counted, and a counter
   that would pass 15 halves the entry before the counts are added. A load of the old key of the
   entry taken in the cycle before is lost. When more than one entry can be taken, the view
   takes the one of the lowest totals and a new view takes each other, and victim names the
   entry that such a view takes. */
static void histogram_view_cycle(cpf_model_t *m, cpf_m_histogram_view_t *v, int victim) {
  int slot[2];
  int alloc = -1;
  int n = v->pending;
  int miss = 0;
  int i;
  int j;
  int k;

  for (i = 0; i < n; i++) {
    slot[i] = -1;
    for (j = 0; j < CPF_M_HISTOGRAM && slot[i] < 0; j++)
      if (v->entry[j].valid && v->entry[j].cpc == v->pending_cpc[i] &&
          v->entry[j].ctx == v->pending_ctx[i])
        slot[i] = j;

    /* the entry taken in the cycle before still matches its old key and loses the load */
    if (slot[i] < 0 && histogram_old_key(m, v, v->pending_cpc[i], v->pending_ctx[i]))
      slot[i] = HISTOGRAM_LOST;
    if (slot[i] == -1) miss = 1;
  }

  /* every other entry that the load may take */
  if (miss && victim < 0) {
    uint32_t victims = histogram_victims(m, v);
    uint32_t lowest = 0xFFFFFFFF;
    for (j = 0; j < CPF_M_HISTOGRAM; j++) {
      uint32_t total = 0;
      if (!((victims >> j) & 1)) continue;
      for (k = 0; k < 8; k++) total += v->entry[j].count[k];
      if (total < lowest) {
        lowest = total;
        victim = j;
      }
    }
    for (j = 0; j < CPF_M_HISTOGRAM; j++) {
      cpf_m_histogram_view_t other;
      if (j == victim || !((victims >> j) & 1)) continue;
      other = *v;
      histogram_view_cycle(m, &other, j);
      histogram_view_add(m, &other);
    }
  }

  v->pending = 0;
  for (i = 0; i < n; i++) {
    if (slot[i] != -1) continue;
    if (alloc >= 0) {
      if (v->pending_cpc[i] == v->pending_cpc[0] && v->pending_ctx[i] == v->pending_ctx[0])
        slot[i] = alloc;
      continue;
    }
    alloc = victim;
    /* a load that hits the entry taken is lost with its old key */
    for (j = 0; j < n; j++)
      if (j != i && slot[j] == alloc) slot[j] = -1;
    if (v->entry[alloc].valid) histogram_gone(m, &v->entry[alloc]);
    v->alloc_old_valid = v->entry[alloc].valid;
    v->alloc_old_cpc = v->entry[alloc].cpc;
    v->alloc_old_ctx = v->entry[alloc].ctx;
    memset(&v->entry[alloc], 0, sizeof(v->entry[alloc]));
    v->entry[alloc].valid = 1;
    v->entry[alloc].cpc = v->pending_cpc[i];
    v->entry[alloc].ctx = v->pending_ctx[i];
    v->alloc = alloc;
    v->alloc_cycle = m->cycle;
    v->alloc_also = 0;
    v->alloc_none = 0;
    slot[i] = alloc;
  }

  /* A range halves for sure when its lowest count would pass 15 and possibly when its highest
     would, and then spans both outcomes. */
  for (i = 0; i < n; i++) {
    cpf_m_histogram_t *h;
    uint32_t add[8] = {0, 0, 0, 0, 0, 0, 0, 0};
    uint32_t before;
    uint32_t after;
    int halve = 0;
    int may_halve = 0;
    if (slot[i] < 0 || (i == 1 && slot[1] == slot[0])) continue;
    h = &v->entry[slot[i]];
    for (j = i; j < n; j++)
      if (slot[j] == slot[i]) add[v->pending_word[j]]++;
    before = histogram_words(m, h);
    for (k = 0; k < 8; k++) {
      if (h->count[k] + add[k] > 15) halve = 1;
      if (h->count[k] + h->spread[k] + add[k] > 15) may_halve = 1;
    }
    for (k = 0; k < 8; k++) {
      uint32_t high = h->count[k] + h->spread[k];
      uint32_t low;
      if (halve) {
        low = h->count[k] >> 1;
        high >>= 1;
      } else if (may_halve) {
        low = h->count[k] >> 1;
        if (high > 15 - add[k]) high = 15 - add[k];
      } else {
        low = h->count[k];
      }
      h->count[k] = low + add[k];
      h->spread[k] = high - low;
    }
    after = histogram_words(m, h);
    if (after != before || h->mask_changes == 0) {
      h->mask_log[h->mask_changes % CPF_M_MASK_LOG] = after;
      h->mask_cycle[h->mask_changes % CPF_M_MASK_LOG] = m->cycle;
      h->mask_changes++;
    }
  }
}

/* the entry of a view that holds a key, or -1 */
static int histogram_view_key(const cpf_m_histogram_view_t *v, uint32_t cpc, int ctx) {
  int i;
  for (i = 0; i < CPF_M_HISTOGRAM; i++)
    if (v->entry[i].valid && v->entry[i].cpc == cpc && v->entry[i].ctx == ctx) return i;
  return -1;
}

/* the entry of a view that holds a key, looked up first where another view holds it */
static int histogram_view_key_near(const cpf_m_histogram_view_t *v, uint32_t cpc, int ctx,
                                   int hint) {
  const cpf_m_histogram_t *h = &v->entry[hint];
  if (h->valid && h->cpc == cpc && h->ctx == ctx) return hint;
  return histogram_view_key(v, cpc, ctx);
}

/* Two views that hold the same keys, wait on the same loads and match them against the same
   candidates go on alike but for their counts and the entry that each allocated last, so they
   are kept as one whose ranges hold the counts of both. Where each view holds a key is not
   compared, because the block's entry indices are not visible at the ports, and neither are the
   mask logs. The old key of an entry taken in the cycle before must agree, because it decides
   whether a load of that key is lost. */
static int histogram_view_old_same(const cpf_model_t *m, const cpf_m_histogram_view_t *a,
                                   const cpf_m_histogram_view_t *b) {
  int a_live = a->alloc_old_valid && a->alloc_cycle + 1 >= m->cycle;
  int b_live = b->alloc_old_valid && b->alloc_cycle + 1 >= m->cycle;
  if (a_live != b_live) return 0;
  return !a_live || (a->alloc_old_cpc == b->alloc_old_cpc && a->alloc_old_ctx == b->alloc_old_ctx);
}

static int histogram_view_same(const cpf_model_t *m, const cpf_m_histogram_view_t *a,
                               const cpf_m_histogram_view_t *b) {
  int keys = 0;
  int i;
  if (a->old_cands != b->old_cands || a->pending != b->pending || a->lanes != b->lanes ||
      a->lane_cycle != b->lane_cycle || !histogram_view_old_same(m, a, b))
    return 0;
  for (i = 0; i < a->pending; i++)
    if (a->pending_cpc[i] != b->pending_cpc[i] || a->pending_ctx[i] != b->pending_ctx[i] ||
        a->pending_word[i] != b->pending_word[i])
      return 0;
  for (i = 0; i < CPF_M_HISTOGRAM; i++) {
    if (b->entry[i].valid) keys--;
    if (!a->entry[i].valid) continue;
    keys++;
    if (histogram_view_key_near(b, a->entry[i].cpc, a->entry[i].ctx, i) < 0) return 0;
  }
  return keys == 0;
}

/* A signature that two views which histogram_view_same takes alike share, to compare the
   others quickly. */
static uint64_t histogram_view_signature(const cpf_m_histogram_view_t *v) {
  uint64_t signature = (uint64_t)v->old_cands * 0x9E3779B97F4A7C15ull + (uint64_t)v->pending * 31u +
                       (uint64_t)v->lanes * 7u + v->lane_cycle * 0xC2B2AE3D27D4EB4Full;
  int i;
  for (i = 0; i < CPF_M_HISTOGRAM; i++) {
    uint64_t key = ((uint64_t)v->entry[i].cpc << 8 | (uint64_t)v->entry[i].ctx) + 1;
    if (v->entry[i].valid) signature += key * key * 0x165667B19E3779F9ull;
  }
  return signature;
}

/* the entry of a view that holds the key of an entry of another view, or -1 */
static int histogram_view_entry(const cpf_m_histogram_view_t *v,
                                const cpf_m_histogram_view_t *other, int entry) {
  if (entry < 0 || entry >= CPF_M_HISTOGRAM || !other->entry[entry].valid) return -1;
  return histogram_view_key(v, other->entry[entry].cpc, other->entry[entry].ctx);
}

/* the ranges of a view widen to hold the counts of another that holds the same keys */
static void histogram_view_widen(cpf_m_histogram_view_t *into,
                                 const cpf_m_histogram_view_t *from) {
  int i;
  int j;
  for (i = 0; i < CPF_M_HISTOGRAM; i++) {
    const cpf_m_histogram_t *x = &from->entry[i];
    cpf_m_histogram_t *y;
    if (!x->valid) continue;
    j = histogram_view_key(into, x->cpc, x->ctx);
    if (j < 0) continue;
    y = &into->entry[j];
    histogram_entry_widen(y, x);
  }
  into->lossy |= from->lossy;

  /* the entries that either view allocated last */
  if (from->alloc_cycle > into->alloc_cycle) {
    into->alloc = histogram_view_entry(into, from, from->alloc);
    into->alloc_cycle = from->alloc_cycle;
    into->alloc_old_valid = from->alloc_old_valid;
    into->alloc_old_cpc = from->alloc_old_cpc;
    into->alloc_old_ctx = from->alloc_old_ctx;
    into->alloc_also = 0;
    into->alloc_none = 1;
  } else if (from->alloc_cycle < into->alloc_cycle) {
    into->alloc_none = 1;
  } else {
    int entry = histogram_view_entry(into, from, from->alloc);
    if (entry != into->alloc) {
      if (entry >= 0) into->alloc_also |= 1u << entry;
      into->alloc_none |= entry < 0;
    }
    into->alloc_none |= from->alloc_none;
  }
  for (i = 0; i < CPF_M_HISTOGRAM && from->alloc_cycle >= into->alloc_cycle; i++) {
    int entry = (from->alloc_also >> i) & 1 ? histogram_view_entry(into, from, i) : -1;
    if (entry >= 0 && entry != into->alloc) into->alloc_also |= 1u << entry;
  }
}

/* A view past the limit is taken into another. The ranges of the keys that both hold widen,
   the other keys of the view become ghosts, and the view that takes it becomes lossy. */
static void histogram_view_absorb(cpf_model_t *m, cpf_m_histogram_view_t *into,
                                  const cpf_m_histogram_view_t *from) {
  int i;
  int j;
  for (i = 0; i < CPF_M_HISTOGRAM; i++) {
    const cpf_m_histogram_t *x = &from->entry[i];
    if (!x->valid) continue;
    j = histogram_view_key(into, x->cpc, x->ctx);
    if (j >= 0) {
      histogram_entry_widen(&into->entry[j], x);
    } else {
      histogram_ghost_add(m, x);
    }
  }
  into->lossy = 1;
}

/* how far apart two views are, the number of keys that only one of them holds plus the count
   differences of the keys that both hold, counted only up to the limit */
static uint32_t histogram_view_distance(const cpf_m_histogram_view_t *a,
                                        const cpf_m_histogram_view_t *b, uint32_t limit) {
  uint32_t distance = 0;
  int i;
  int j;
  int k;
  for (i = 0; i < CPF_M_HISTOGRAM; i++) {
    const cpf_m_histogram_t *x = &a->entry[i];
    if (!x->valid) continue;
    if (distance > limit) return distance;
    j = histogram_view_key_near(b, x->cpc, x->ctx, i);
    if (j < 0) {
      distance += 256;
      continue;
    }
    for (k = 0; k < 8; k++) {
      uint32_t y = b->entry[j].count[k];
      distance += x->count[k] > y ? x->count[k] - y : y - x->count[k];
    }
  }
  for (i = 0; i < CPF_M_HISTOGRAM; i++)
    if (b->entry[i].valid && histogram_view_key_near(a, b->entry[i].cpc, b->entry[i].ctx, i) < 0)
      distance += 256;
  return distance;
}

/* the view nearest to another that matches loads against the same candidates */
static cpf_m_histogram_view_t *histogram_view_nearest(cpf_model_t *m,
                                                      const cpf_m_histogram_view_t *v,
                                                      const cpf_m_histogram_view_t *skip,
                                                      uint32_t *distance) {
  cpf_m_histogram_view_t *nearest = NULL;
  uint32_t best = 0xFFFFFFFF;
  int i;
  if (!v->old_cands && &m->histogram != skip) {
    nearest = &m->histogram;
    best = histogram_view_distance(v, &m->histogram, 0xFFFFFFFF);
  }
  for (i = 0; i < m->histogram_views; i++) {
    uint32_t apart;
    if (m->histogram_view[i].old_cands != v->old_cands || &m->histogram_view[i] == skip) continue;
    apart = histogram_view_distance(v, &m->histogram_view[i], best);
    if (apart < best) {
      best = apart;
      nearest = &m->histogram_view[i];
    }
  }
  *distance = best;
  return nearest;
}

/* A view that holds the same keys as another widens it. A view beyond the limit is merged
   into the nearest view that matches loads against the same candidates. When no view matches
   loads as it does, the two nearest views of the other kind are merged to make room, because
   the block may hold a view of either kind. */
static void histogram_view_add(cpf_model_t *m, const cpf_m_histogram_view_t *v) {
  cpf_m_histogram_view_t *nearest;
  cpf_m_histogram_view_t *taken = NULL;
  cpf_m_histogram_view_t *partner = NULL;
  uint32_t best = 0xFFFFFFFF;
  uint32_t distance;
  uint64_t signature = histogram_view_signature(v);
  int i;
  if (histogram_view_same(m, v, &m->histogram)) {
    histogram_view_widen(&m->histogram, v);
    return;
  }
  for (i = 0; i < m->histogram_views; i++)
    if (histogram_view_signature(&m->histogram_view[i]) == signature &&
        histogram_view_same(m, v, &m->histogram_view[i])) {
      histogram_view_widen(&m->histogram_view[i], v);
      return;
    }
  if (m->histogram_views < CPF_M_HISTOGRAM_VIEWS) {
    m->histogram_view[m->histogram_views++] = *v;
    return;
  }
  m->histogram_merged++;
  nearest = histogram_view_nearest(m, v, NULL, &distance);
  if (nearest != NULL) {
    histogram_view_absorb(m, nearest, v);
    return;
  }
  for (i = 0; i < m->histogram_views; i++) {
    cpf_m_histogram_view_t *other =
        histogram_view_nearest(m, &m->histogram_view[i], &m->histogram_view[i], &distance);
    if (other != NULL && distance < best) {
      best = distance;
      taken = &m->histogram_view[i];
      partner = other;
    }
  }
  if (taken == NULL) return;
  histogram_view_absorb(m, partner, taken);
  *taken = *v;
}

/* At the end of a selection scan every view gains a twin that keeps matching loads against
   the old candidates. */
void cpf_m_histogram_fork(cpf_model_t *m) {
  int n = m->histogram_views;
  int i;
  cpf_m_histogram_view_t twin = m->histogram;
  for (i = 0; i < n; i++) m->histogram_view[i].old_cands = 0;

  /* both candidate sets count the same loads when they hold the same friendly producers */
  for (i = 0; i < CPF_M_CAND; i++) {
    const cpf_m_cand_t *old = &m->cand_old[i];
    const cpf_m_cand_t *cand = &m->cand[i];
    const cpf_m_cand_t *twin_old = old->valid ? cand_lookup(m->cand, old->cpc) : NULL;
    const cpf_m_cand_t *twin_new = cand->valid ? cand_lookup(m->cand_old, cand->cpc) : NULL;
    if (old->valid && old->friendly && (twin_old == NULL || !twin_old->friendly)) break;
    if (cand->valid && cand->friendly && (twin_new == NULL || !twin_new->friendly)) break;
  }
  if (i == CPF_M_CAND) return;

  twin.old_cands = 1;
  histogram_view_add(m, &twin);
  for (i = 0; i < n; i++) {
    twin = m->histogram_view[i];
    twin.old_cands = 1;
    histogram_view_add(m, &twin);
  }
}

void cpf_m_histogram_cycle(cpf_model_t *m) {
  int settling = m->epoch_seen && !m->selecting && m->cycle < m->epoch_end + CPF_M_CAND_SETTLE;
  uint64_t signature[CPF_M_HISTOGRAM_VIEWS];
  int n = m->histogram_views;
  int i;
  int j;

  /* A view on the old candidates may take the new ones from the records of this cycle, and
     from the 51st edge after the epoch's end it must. */
  for (i = 0; i < n; i++) {
    cpf_m_histogram_view_t *v = &m->histogram_view[i];
    if (!v->old_cands) continue;
    if (settling) {
      cpf_m_histogram_view_t switched = *v;
      switched.old_cands = 0;
      histogram_view_add(m, &switched);
    } else {
      v->old_cands = 0;
    }
  }

  /* views that a choice of victim adds in this cycle have counted already */
  n = m->histogram_views;
  histogram_view_cycle(m, &m->histogram, -1);
  for (i = 0; i < n; i++) histogram_view_cycle(m, &m->histogram_view[i], -1);

  for (i = 0; i < m->histogram_views; i++)
    signature[i] = histogram_view_signature(&m->histogram_view[i]);
  for (i = m->histogram_views - 1; i >= 0; i--) {
    int same = histogram_view_same(m, &m->histogram_view[i], &m->histogram);
    for (j = 0; j < i && !same; j++)
      same = signature[j] == signature[i] &&
             histogram_view_same(m, &m->histogram_view[i], &m->histogram_view[j]);
    if (!same) continue;
    histogram_view_widen(j > 0 ? &m->histogram_view[j - 1] : &m->histogram,
                         &m->histogram_view[i]);
    m->histogram_view[i] = m->histogram_view[m->histogram_views - 1];
    signature[i] = signature[m->histogram_views - 1];
    m->histogram_views--;
  }
}

/* the two lowest lanes of a commit cycle with a load of a friendly candidate are counted */
static void histogram_view_count(cpf_model_t *m, cpf_m_histogram_view_t *v, uint32_t cpc,
                                 uint64_t addr) {
  const cpf_m_cand_t *cand = cand_lookup(v->old_cands ? m->cand_old : m->cand, cpc);
  if (v->lane_cycle != m->cycle) {
    v->lane_cycle = m->cycle;
    v->lanes = 0;
  }
  if (cand == NULL || !cand->friendly || v->lanes >= 2) return;
  v->lanes++;
  v->pending_cpc[v->pending] = cpc;
  v->pending_ctx[v->pending] = m->ctx;
  v->pending_word[v->pending] = (int)((addr >> 3) & 7);
  v->pending++;
}

static void histogram_count(cpf_model_t *m, uint32_t cpc, uint64_t addr) {
  const cpf_m_cand_t *cand = cand_lookup(m->cand, cpc);
  const cpf_m_cand_t *old = cand_lookup(m->cand_old, cpc);
  int i;
  if ((cand != NULL && cand->friendly) || (old != NULL && old->friendly))
    histogram_ghost_count(m, cpc, addr);
  histogram_view_count(m, &m->histogram, cpc, addr);
  for (i = 0; i < m->histogram_views; i++) histogram_view_count(m, &m->histogram_view[i], cpc, addr);
}


/* friendly-producer trigger of a baseline candidate, zero when none is recorded and 2 when it
   rests on a friendly flag that the block may not hold */
static int friendly_capture(const cpf_model_t *m, uint32_t cpc, int ctx, int priv,
                            uint32_t extra, cpf_m_hop_t *trigger) {
  uint32_t common = 0xFFFFFFFF;
  uint32_t others = 0;
  int empty = 0;
  int view;
  int set = (int)(cpc % (uint32_t)m->ct_sets);
  int found = -1;
  int matches = 0;
  int unsure = 0;
  int way;
  int i;
  int edge = -1;
  uint64_t after = 0;
  for (way = 0; way < CPF_M_CT_WAYS; way++) {
    const cpf_m_ct_t *e = &m->ct[set * CPF_M_CT_WAYS + way];
    int alt = e->level_alt_valid && m->cycle < e->level_settled && e->friendly_alt != e->friendly;
    if (!e->valid || !e->is_load || e->cpc != cpc || e->ctx != ctx || e->priv != priv) continue;
    if (!e->friendly && alt_friendly(m, e->cpc, e->pctag, ctx, priv) >= 0) alt = 1;
    if (e->friendly || alt) {
      matches++;
      found = set * CPF_M_CT_WAYS + way;
    }
    unsure |= alt;
  }

  /* A friendly producer that only an alternative tree writes gives a trigger that is allowed,
     also beside a marked entry that the block may not hold when that tree wrote the key after
     the last sure mark. */
  if (matches == 1 && m->ct[found].alias && !m->ct[found].alias_unsure && m->ct[found].uncertain &&
      !m->alias_unsure[cpc])
    after = m->alias_sent[cpc];
  if (matches == 0 || after != 0) {
    for (i = 0; i < CPF_M_ALT_EDGES && m->alt_edges > 0; i++) {
      const cpf_m_alt_edge_t *a = &m->alt_edge[i];
      if (!a->valid || !a->is_load || !a->friendly || a->cpc != cpc || a->ctx != ctx ||
          a->priv != priv || a->written + CPF_M_SETTLE < after)
        continue;
      /* the block may hold either tag's entry alone, so take the newest */
      if (edge < 0 || a->written >= m->alt_edge[edge].written) edge = i;
    }
    if (edge < 0) return 0;
    unsure = 1;
  } else if (matches != 1 || (m->ct[found].alias && !m->ct[found].alias_unsure)) {
    return 0;
  }
  if (matches == 1 && m->ct[found].alias) unsure = 1;

  /* the block may not hold an entry that only trees the model is unsure of wrote */
  if (matches == 1 && m->ct[found].uncertain && m->ct[found].sure_written == 0) unsure = 1;
  /* The block may hold the histogram of any view. The words that every view qualifies for
     sure are recorded, and the others are allowed from the masks at the issue. When some view
     qualifies no word for sure, the views share none, a view took in another past the limit or
     a ghost holds the key, the trigger may be missing. */
  memset(trigger, 0, sizeof(*trigger));
  for (view = 0; view <= m->histogram_views; view++) {
    const cpf_m_histogram_t *h = histogram_find(histogram_view(m, view), cpc, ctx);
    uint32_t mask = h != NULL ? histogram_mask(m, h) : 0;
    if (view == 0) trigger->mask = mask;
    if (mask == 0 || histogram_view(m, view)->lossy) empty = 1;
    common &= mask;
    others |= h != NULL ? histogram_words(m, h) : 0;
  }
  /* the block may hold a ghost's entry, or not */
  for (i = 0; i < CPF_M_HISTOGRAM_GHOSTS; i++) {
    const cpf_m_histogram_t *g = &m->histogram_ghost[i];
    if (!g->valid || g->cpc != cpc || g->ctx != ctx) continue;
    others |= histogram_words(m, g);
    empty = 1;
  }
  /* words of a replaced entry that the lookup may have read */
  if (extra & ~others) empty = 1;
  others |= extra;
  if (others == 0) return 0;
  if (empty || common == 0) {
    unsure = 1;
    if (trigger->mask == 0) trigger->mask = others;
  } else {
    trigger->mask = common;
  }
  trigger->friendly = 1;
  trigger->budget = CPF_M_BUDGET;
  if (edge >= 0) {
    trigger->index = CPF_M_ALT_INDEX;
    trigger->cpc = m->alt_edge[edge].cpc;
    trigger->pctag = m->alt_edge[edge].pctag;
    trigger->width = m->alt_edge[edge].width;
    trigger->sign = m->alt_edge[edge].sign;
    return 2;
  }
  trigger->index = found;
  trigger->cpc = m->ct[found].cpc;
  trigger->pctag = m->ct[found].pctag;
  trigger->width = m->ct[found].width;
  trigger->sign = m->ct[found].sign;
  return unsure ? 2 : 1;
}

int cpf_m_friendly_capture(const cpf_model_t *m, uint32_t cpc, int ctx, int priv,
                           cpf_m_hop_t *trigger) {
  return friendly_capture(m, cpc, ctx, priv, 0, trigger);
}

/* The trigger of a lookup at any cycle from since on, which may also have read an entry that
   was replaced in between. */
int cpf_m_friendly_capture_since(const cpf_model_t *m, uint32_t cpc, int ctx, int priv,
                                 uint64_t since, cpf_m_hop_t *trigger) {
  return friendly_capture(m, cpc, ctx, priv, friendly_masks(m, cpc, ctx, since, 1), trigger);
}

void cpf_model_commit(cpf_model_t *m, int kind, uint64_t pc, uint32_t insn, int rd, int rs1,
                      int rs2, uint64_t value, uint64_t addr, int priv, int asid) {
  cpf_model_decode_t d;
  uint32_t cpc;
  uint32_t pctag;
  int consumers_before;
  int i;

  rd &= 31;
  rs1 &= 31;
  rs2 &= 31;
  priv &= 3;
  asid &= 0xFFFF;

  if (kind == REC_CONTEXT_SWITCH && asid != m->asid) {
    context_change(m, asid, priv, 1);
  } else if (priv != m->priv) {
    context_change(m, m->asid, priv, 0);
  } else if (kind == REC_CONTEXT_SWITCH) {
    m->asid_switched = 1;
  }

  if (kind == REC_TRAP) {
    tree_abort(m);
    return;
  }
  if (kind == REC_FLUSH) {
    tree_abort(m);
    /* Entries with a friendly trigger survive a flush, and so may one whose continuation
       the block may not have merged over its friendly trigger. */
    for (i = 0; i < CPF_M_MODEL_TRACKER; i++) {
      cpf_m_track_t *t = &m->track[i];
      int kept = -1;
      int k;
      if (t->hop.friendly) continue;
      for (k = 0; k < t->alts && kept < 0; k++)
        if (t->alt[k].friendly) kept = k;
      if (t->valid && t->dropped == 0 && kept >= 0 && (t->unsure || t->ambiguous)) {
        t->hop = t->alt[kept];
        t->alts = 0;
        t->possible = 1;
        continue;
      }
      track_drop(m, t);
    }
    cpf_m_discard_event(m);
    return;
  }
  if (kind == REC_CONTEXT_SWITCH) {
    tree_abort(m);
    return;
  }

  cpf_model_decode(insn, &d);
  cpc = cpf_model_cpc(pc);
  pctag = cpf_model_pctag(pc);

  /* past the window of the latest block tree the model could not place */
  m->insns++;
  if (m->late_close != 0 && m->insns > m->late_close) {
    uint64_t idle = m->cycle + (uint64_t)(CPF_M_DETECT_FIFO / CPF_M_DETECT_WIDTH) +
                    (uint64_t)m->node_entries + 8;
    if (idle > m->busy_until) m->busy_until = idle;
    m->late_close = 0;
  }

  /* consumer commit of a source-predictor entry, the first two matches of a cycle only */
  if (m->sp_consumer_cycle != m->cycle) {
    m->sp_consumer_cycle = m->cycle;
    m->sp_consumers = 0;
  }
  consumers_before = m->sp_consumers;
  for (i = 0; i < CPF_M_SP; i++) {
    cpf_m_sp_t *s = &m->sp[i];
    if (s->valid && s->cpc == cpc && s->pctag == pctag && s->ctx == m->ctx) {
      uint64_t current = m->regfile[s->reg];
      if (m->sp_consumers >= 2) continue;
      m->sp_consumers++;
      if (current == s->value) {
        sp_set(m, i, s->value, 1);
      } else {
        sp_set(m, i, current, 0);
      }
    }
  }
  for (i = 0; i < CPF_M_SP_ALT && consumers_before < 2; i++) {
    cpf_m_sp_t *s = &m->sp_alt[i];
    if (s->valid && s->cpc == cpc && s->pctag == pctag && s->ctx == m->ctx) {
      s->conf = m->regfile[s->reg] == s->value;
      s->value = m->regfile[s->reg];
    }
  }

  /* detector sees the record before the root check of the same record */
  if (m->tree.open) tree_step(m, &d, cpc, pctag, rd, rs1, rs2);
  for (i = 0; i < CPF_M_ALT_TREES; i++)
    if (m->alt_tree[i].open && tree_node(m, &m->alt_tree[i], &d, cpc, pctag, rd, rs1, rs2))
      alt_tree_close(m, &m->alt_tree[i]);

  if (d.op == CPF_OP_LOAD) {
    /* a load of a tag invalidated in its commit cycle is not counted and takes no lane */
    if (m->ctx_invalidated[m->ctx] != m->cycle + 1) histogram_count(m, cpc, addr);
    load_lookup(m, &d, cpc, pctag, rd);
  } else if (d.op == CPF_OP_FP_LOAD) {
    load_learn(m, cpc, pctag);
  }

  /* committed register file and source-predictor invalidation */
  if (d.writes_rd && d.op != CPF_OP_FP_LOAD) {
    for (i = 0; i < CPF_M_SP; i++) {
      cpf_m_sp_t *s = &m->sp[i];
      if (s->valid && s->reg == rd && s->value != value && s->conf) sp_set(m, i, s->value, 0);
    }
    for (i = 0; i < CPF_M_SP_ALT; i++) {
      cpf_m_sp_t *s = &m->sp_alt[i];
      if (s->valid && s->reg == rd && s->value != value) s->conf = 0;
    }
    m->regfile[rd] = value;
  }

  /* An entry that the model's tree allocated may be written by the block at any cycle up to
     the idle bound, and consumers before then do not train it. A state that has become the
     model's own is dropped. */
  for (i = 0; i < CPF_M_SP; i++) {
    cpf_m_sp_t *s = &m->sp[i];
    if (s->valid && s->alloc_until != 0 && m->cycle <= s->alloc_until)
      sp_alt_add(m, s->cpc, s->pctag, s->reg, s->ctx);
  }
  for (i = 0; i < CPF_M_SP_ALT; i++) {
    cpf_m_sp_t *a = &m->sp_alt[i];
    int j;
    if (!a->valid) continue;
    for (j = 0; j < CPF_M_SP; j++) {
      const cpf_m_sp_t *s = &m->sp[j];
      if (s->valid && s->cpc == a->cpc && s->pctag == a->pctag && s->ctx == a->ctx &&
          s->value == a->value && s->conf >= a->conf)
        a->valid = 0;
    }
  }
}

/* sample table and epoch */

static uint32_t sample_total(const cpf_m_sample_t *s) {
  return s->count[0] + s->count[1] + s->count[2] + s->count[3];
}

/* The events of one cycle rank the victims on the state at its start, so the entry halved by
   the scan of that cycle ranks by its total before the halving. Entries hit in the cycle are
   skipped, and the allocations go in event order: lane 0, lane 1, fill. */
void cpf_m_sample_settle(cpf_model_t *m) {
  int entry[CPF_M_SAMPLE];
  int taken[CPF_M_SAMPLE];
  uint32_t total[CPF_M_SAMPLE];
  int count = m->sample_events;
  int e;
  int i;

  m->sample_events = 0;
  if (count == 0) return;
  memset(taken, 0, sizeof(taken));
  for (i = 0; i < CPF_M_SAMPLE; i++) {
    total[i] = sample_total(&m->sample[i]);
    if (m->sample_scan_cycle == m->sample_event_cycle && m->sample_scan_cycle != 0 &&
        i == m->sample_scan_index)
      total[i] = sample_total(&m->judged[i]);
  }

  for (e = 0; e < count; e++) {
    entry[e] = -1;
    for (i = 0; i < CPF_M_SAMPLE && entry[e] < 0; i++)
      if (m->sample[i].valid && m->sample[i].cpc == m->sample_event_cpc[e]) entry[e] = i;
    if (entry[e] >= 0) taken[entry[e]] = 1;
  }

  for (e = 0; e < count; e++) {
    int best = -1;
    int earlier;
    if (entry[e] >= 0) continue;
    for (earlier = 0; earlier < e && best < 0; earlier++)
      if (m->sample_event_cpc[earlier] == m->sample_event_cpc[e]) best = entry[earlier];
    for (i = 0; i < CPF_M_SAMPLE && best < 0; i++)
      if (!m->sample[i].valid && !taken[i]) best = i;
    if (best < 0) {
      for (i = 0; i < CPF_M_SAMPLE; i++) {
        if (taken[i] || !m->sample[i].valid) continue;
        if (best < 0 || total[i] < total[best]) best = i;
      }
    }
    if (best < 0) continue;
    if (!taken[best]) {
      memset(&m->sample[best], 0, sizeof(m->sample[best]));
      m->sample[best].valid = 1;
      m->sample[best].cpc = m->sample_event_cpc[e];
      taken[best] = 1;
    }
    entry[e] = best;
  }

  for (e = 0; e < count; e++) {
    cpf_m_sample_t *s;
    if (entry[e] < 0) continue;
    s = &m->sample[entry[e]];
    if (s->count[m->sample_event_which[e]] < CPF_M_SAMPLE_MAX) s->count[m->sample_event_which[e]]++;
  }
}

static void sample_count(cpf_model_t *m, uint32_t cpc, int which) {
  if (m->sample_events > 0 && m->sample_event_cycle != m->cycle) cpf_m_sample_settle(m);
  if (m->sample_events >= CPF_M_SAMPLE) return;
  m->sample_event_cycle = m->cycle;
  m->sample_event_cpc[m->sample_events] = cpc;
  m->sample_event_which[m->sample_events] = which;
  m->sample_events++;
}

/* the four best entries of one category, higher key first, lower index on a tie */
static int category_rank(const cpf_model_t *m, int target, int level, int *rank) {
  int count = 0;
  int i;
  for (i = 0; i < CPF_M_SAMPLE; i++) {
    const cpf_m_sample_t *s = &m->judged[i];
    uint32_t misses = s->count[level ? SAMPLE_L2_MISS : SAMPLE_L1_MISS];
    uint32_t hits = s->count[level ? SAMPLE_L2_PF_HIT : SAMPLE_L1_PF_HIT];
    uint32_t key = target ? misses : hits;
    uint32_t theta_miss = level ? CPF_M_FIELD(m->judged_theta[i], CPF_THETA_MISS_L2)
                                : CPF_M_FIELD(m->judged_theta[i], CPF_THETA_MISS_L1);
    uint32_t theta_cov = CPF_M_FIELD(m->judged_theta[i], CPF_THETA_COV);
    int k;
    if (!s->valid) continue;
    if (target && (misses == 0 || misses < theta_miss)) continue;
    if (!target && (hits == 0 || hits * 256 < theta_cov * (hits + misses))) continue;
    for (k = count; k > 0; k--) {
      const cpf_m_sample_t *other = &m->judged[rank[k - 1]];
      uint32_t other_misses = other->count[level ? SAMPLE_L2_MISS : SAMPLE_L1_MISS];
      uint32_t other_hits = other->count[level ? SAMPLE_L2_PF_HIT : SAMPLE_L1_PF_HIT];
      if ((target ? other_misses : other_hits) >= key) break;
      if (k < CPF_M_TARGETS_PER_LEVEL) rank[k] = rank[k - 1];
    }
    if (k < CPF_M_TARGETS_PER_LEVEL) rank[k] = i;
    if (count < CPF_M_TARGETS_PER_LEVEL) count++;
  }
  return count;
}

/* ranks the entries as judged at their scan cycles and installs the new candidates */
static void selection_finish(cpf_model_t *m) {
  cpf_m_cand_t next[CPF_M_CAND];
  uint32_t taken_cpc[CPF_M_CAND];
  int taken_target[CPF_M_CAND];
  int taken_friendly[CPF_M_CAND];
  int taken_level[CPF_M_CAND];
  int taken_slot[CPF_M_CAND];
  int rank[4][CPF_M_TARGETS_PER_LEVEL];
  int ranked[4];
  int used = 0;
  int category;
  int r;
  int i;

  /* categories in visiting order: L1 target, L1 friendly, L2 target, L2 friendly */
  ranked[0] = category_rank(m, 1, LEVEL_L1, rank[0]);
  ranked[1] = category_rank(m, 0, LEVEL_L1, rank[1]);
  ranked[2] = category_rank(m, 1, LEVEL_L2, rank[2]);
  ranked[3] = category_rank(m, 0, LEVEL_L2, rank[3]);

  for (r = 0; r < CPF_M_TARGETS_PER_LEVEL; r++) {
    for (category = 0; category < 4; category++) {
      uint32_t cpc;
      int found = -1;
      if (r >= ranked[category]) continue;
      cpc = m->judged[rank[category][r]].cpc;
      for (i = 0; i < used && found < 0; i++)
        if (taken_cpc[i] == cpc) found = i;
      if (found < 0 && used < CPF_M_CAND) {
        found = used++;
        taken_cpc[found] = cpc;
        taken_target[found] = 0;
        taken_friendly[found] = 0;
        taken_level[found] = category >= 2 ? LEVEL_L2 : LEVEL_L1;
      }
      if (found < 0) continue;
      if (category == 0 || category == 2) taken_target[found] = 1;
      if (category == 1 || category == 3) taken_friendly[found] = 1;
    }
  }

  /* a candidate already held keeps its slot, new ones take free slots in ascending order */
  memset(next, 0, sizeof(next));
  for (i = 0; i < used; i++) {
    int slot;
    taken_slot[i] = -1;
    for (slot = 0; slot < CPF_M_CAND && taken_slot[i] < 0; slot++)
      if (m->cand[slot].valid && m->cand[slot].cpc == taken_cpc[i]) taken_slot[i] = slot;
    if (taken_slot[i] >= 0) next[taken_slot[i]].valid = 1;
  }
  for (i = 0; i < used; i++) {
    int slot;
    for (slot = 0; slot < CPF_M_CAND && taken_slot[i] < 0; slot++)
      if (!next[slot].valid) taken_slot[i] = slot;
    next[taken_slot[i]].valid = 1;
    next[taken_slot[i]].cpc = taken_cpc[i];
    next[taken_slot[i]].target = taken_target[i];
    next[taken_slot[i]].friendly = taken_friendly[i];
    next[taken_slot[i]].level = taken_level[i];
  }

  /* surviving candidates keep their learned tag */
  for (i = 0; i < CPF_M_CAND; i++) {
    const cpf_m_cand_t *old;
    if (!next[i].valid) continue;
    old = cand_lookup(m->cand, next[i].cpc);
    if (old != NULL && old->tag_valid) {
      next[i].tag_valid = 1;
      next[i].pctag = old->pctag;
      next[i].tag_unsure = old->tag_unsure && !old->alt_tag_valid;
      next[i].alt_tag_valid = old->alt_tag_valid;
      next[i].alt_pctag = old->alt_pctag;
    }
    next[i].use = (int)CPF_M_FIELD(m->regs.epoch, CPF_EPOCH_USE_COUNT);
    next[i].use_low = next[i].use;
  }
  memcpy(m->cand_old, m->cand, sizeof(m->cand));
  memcpy(m->cand, next, sizeof(next));
  cpf_m_histogram_fork(m);
}

/* The epoch ends at the end of the cycle whose lanes reach the length. */
static void epoch_close(cpf_model_t *m) {
  int i;
  for (i = 0; i < m->ct_entries; i++)
    if (m->ct[i].valid && m->ct[i].alias && !m->alias_epoch[m->ct[i].cpc]) {
      m->ct[i].alias = 0;
      m->ct[i].alias_unsure = 0;
    }
  memset(m->alias_epoch, 0, sizeof(m->alias_epoch));
  memset(m->alias_unsure, 0, sizeof(m->alias_unsure));
  m->epoch_end = m->cycle;
  m->epoch_seen = 1;
  m->selecting = 1;
  m->scan_start = m->cycle + 1;
}

/* A selection runs until cycle e+50 of the epoch that ended in cycle e, past its scan. */
void cpf_m_epoch_cycle_end(cpf_model_t *m) {
  uint32_t length = CPF_M_FIELD(m->regs.epoch, CPF_EPOCH_LENGTH);
  int running = m->selecting || (m->epoch_seen && m->cycle < m->epoch_end + CPF_M_CAND_SETTLE);
  if (length == 0) length = 1;
  if (!running && m->epoch_count >= length) {
    m->epoch_count = 0;
    epoch_close(m);
  }
}

/* Selection judges one entry a cycle on the counts before that cycle's events, then halves it. */
void cpf_m_selection_cycle(cpf_model_t *m) {
  uint64_t index;
  int k;
  if (!m->selecting || m->cycle < m->scan_start) return;
  index = m->cycle - m->scan_start;
  m->judged[index] = m->sample[index];
  m->judged_theta[index] = m->regs.theta;
  m->sample_scan_index = (int)index;
  m->sample_scan_cycle = m->cycle;
  for (k = 0; k < 4; k++) m->sample[index].count[k] >>= 1;
  if (index + 1 == CPF_M_SAMPLE) {
    selection_finish(m);
    m->selecting = 0;
  }
}

/* baseline engines */

static void baseline_origin(cpf_model_t *m, cpf_m_origin_t *o, int engine, uint64_t addr,
                            uint32_t cpc) {
  memset(o, 0, sizeof(*o));
  o->cpc = cpc;
  o->created = m->cycle;
  o->asid = m->asid;
  o->ctx = m->ctx;
  o->priv = m->priv;
  o->level = LEVEL_L1;
  o->engine = engine;
  o->requester = engine;
  o->root = -1;
  o->page = addr >> 12;
}

static int stride_victim(cpf_model_t *m) {
  int i;
  for (i = 0; i < CPF_M_STRIDE; i++)
    if (!m->stride[i].valid) return i;
  for (i = 0; i < CPF_M_STRIDE; i++) {
    int victim = (m->stride_pointer + i) % CPF_M_STRIDE;
    if (!((m->stride_hit_mask >> victim) & 1)) {
      m->stride_pointer = (victim + 1) % CPF_M_STRIDE;
      return victim;
    }
  }
  return -1;
}

static void stride_access(cpf_model_t *m, uint32_t cpc, uint64_t addr, int outcome) {
  int missish = outcome == DEMAND_MISS || outcome == DEMAND_PREFETCH_HIT;
  int i;
  int hit = -1;

  for (i = 0; i < CPF_M_STRIDE && hit < 0; i++)
    if (m->stride[i].valid && m->stride[i].cpc == cpc) hit = i;

  if (hit >= 0) {
    cpf_m_stride_t *s = &m->stride[hit];
    uint64_t raw = ((addr & MASK48) - s->last) & MASK48;
    int64_t delta = (raw >> 47) ? (int64_t)(raw | ~MASK48) : (int64_t)raw;
    int fits = delta >= -32768 && delta <= 32767;
    int rule1 = fits && delta == s->stride;

    m->stride_hit_mask |= 1 << hit;
    if (rule1) {
      if (s->conf < 3) s->conf++;
    } else if (s->conf == 0) {
      s->stride = fits ? delta : 0;
    } else {
      s->conf--;
    }
    s->last = addr & MASK48;

    if (rule1 && s->conf >= 2 && s->stride != 0 && missish &&
        m->stride_triggers < CPF_M_STRIDE_PENDING) {
      cpf_m_stride_trigger_t *x = &m->stride_trigger[m->stride_triggers++];
      x->addr = addr;
      x->step = (s->stride >= 64 || s->stride <= -64) ? s->stride : (s->stride > 0 ? 64 : -64);
      x->use = 0;
      x->use_read = 0;
      baseline_origin(m, &x->origin, ENGINE_STRIDE, addr, cpc);
    }
  } else if (missish && !m->stride_alloc_done) {
    int victim = stride_victim(m);
    m->stride_alloc_done = 1;
    if (victim >= 0) {
      m->stride[victim].valid = 1;
      m->stride[victim].cpc = cpc;
      m->stride[victim].last = addr & MASK48;
      m->stride[victim].stride = 0;
      m->stride[victim].conf = 0;
      m->stride_hit_mask |= 1 << victim;
    }
  }
}

/* The trigger reads its load's counter, the enables, degree and distance in cycle t+2, before
   it enters its lane buffer. A flush or context event sampled at edge t+1 drops it unjudged. */
static void stride_judge(cpf_model_t *m, cpf_m_stride_trigger_t *x) {
  int degree = (int)CPF_M_FIELD(m->regs.baseline, CPF_BASELINE_STRIDE_DEGREE);
  int distance = (int)CPF_M_FIELD(m->regs.baseline, CPF_BASELINE_STRIDE_DISTANCE);
  int ctx = m->ctx;
  int priv = m->priv;
  int first = 0;
  int k;

  if (cpf_m_discarded_at(m, x->origin.created + 1)) return;
  if (!cpf_m_engine_enabled(m, ENGINE_STRIDE) || degree == 0) return;

  /* silenced load, and its probe of one candidate */
  if (x->use == 0) {
    int *probe_count = &m->load_probe_count[x->origin.cpc % CPF_M_LOADS];
    if (*probe_count != CPF_M_LOAD_PROBE_TURN) {
      (*probe_count)++;
      cpf_m_event(m, CPF_EV_LOAD_SILENCED, 1);
      return;
    }
    *probe_count = 0;
    first = degree - 1;
  }

  /* An event at edge t+2 comes after the judgement, so the candidates are made under the
     trigger's context and left to the discard rule. */
  m->ctx = x->origin.ctx;
  m->priv = x->origin.priv;
  for (k = first; k < degree; k++) {
    uint64_t candidate = x->addr + (uint64_t)(x->step * (int64_t)(distance + k));
    cpf_m_predict(m, &x->origin, candidate & ~63ull, 0, NULL);
  }
  m->ctx = ctx;
  m->priv = priv;
}

/* Called at the start of every edge: the counter changes of the edge before, the counter that
   the triggers of that edge will read, then the judgement of the triggers of three edges back,
   which the APB writes and events of the edge after their cycle t+2 have not yet reached. */
void cpf_m_stride_cycle(cpf_model_t *m) {
  int kept = 0;
  int i;

  for (i = 0; i < CPF_M_LOADS; i++) {
    int value = m->load_use[i] + m->load_change[i];
    m->load_use[i] = value < 0 ? 0 : (value > CPF_M_LOAD_USE_MAX ? CPF_M_LOAD_USE_MAX : value);
    m->load_change[i] = 0;
  }

  for (i = 0; i < m->stride_triggers; i++) {
    cpf_m_stride_trigger_t *x = &m->stride_trigger[i];
    if (!x->use_read) {
      x->use = m->load_use[x->origin.cpc % CPF_M_LOADS];
      x->use_read = 1;
    }
    if (x->origin.created + 3 <= m->cycle)
      stride_judge(m, x);
    else
      m->stride_trigger[kept++] = *x;
  }
  m->stride_triggers = kept;
}

static void stream_access(cpf_model_t *m, uint32_t cpc, uint64_t addr, int outcome) {
  uint64_t page = (addr >> 12) & 0xFFFFFFFFFull;
  int line = (int)((addr >> 6) & 63);
  int i;
  int hit = -1;

  if (outcome != DEMAND_MISS && outcome != DEMAND_PREFETCH_HIT) return;
  for (i = 0; i < CPF_M_STREAM && hit < 0; i++)
    if (m->stream[i].valid && m->stream[i].page == page) hit = i;

  if (hit >= 0) {
    cpf_m_stream_t *s = &m->stream[hit];
    int trigger = 0;
    m->stream_hit_mask |= 1 << hit;
    if (line != s->last) {
      int move = line > s->last ? 0 : 1;
      if (move == s->direction) {
        if (s->conf < 3) s->conf++;
        trigger = s->conf >= 2;
      } else if (s->conf == 0) {
        s->direction = move;
        s->conf = 1;
      } else {
        s->conf--;
      }
    }
    s->last = line;
    /* the enables, degree and distance are read in the cycle after the access */
    if (trigger && m->stream_pending_count < CPF_M_BASELINE_PENDING) {
      cpf_m_baseline_trigger_t *pending = &m->stream_pending[m->stream_pending_count++];
      pending->due = m->cycle + 1;
      pending->addr = addr;
      pending->line = line;
      pending->direction = s->direction;
      baseline_origin(m, &pending->origin, ENGINE_STREAM, addr, cpc);
    }
  } else if (!m->stream_alloc_done) {
    int victim = -1;
    m->stream_alloc_done = 1;
    for (i = 0; i < CPF_M_STREAM && victim < 0; i++)
      if (!m->stream[i].valid) victim = i;
    for (i = 0; i < CPF_M_STREAM && victim < 0; i++) {
      int candidate = (m->stream_pointer + i) % CPF_M_STREAM;
      if (!((m->stream_hit_mask >> candidate) & 1)) {
        victim = candidate;
        m->stream_pointer = (candidate + 1) % CPF_M_STREAM;
      }
    }
    if (victim >= 0) {
      m->stream[victim].valid = 1;
      m->stream[victim].page = page;
      m->stream[victim].last = line;
      m->stream[victim].direction = 0;
      m->stream[victim].conf = 0;
      m->stream_hit_mask |= 1 << victim;
    }
  }
}

static void pattern_store(cpf_model_t *m, const cpf_m_generation_t *g) {
  cpf_m_pattern_t *entry;
  int i;
  int slot = -1;
  uint32_t own = 1u << g->offset;
  for (i = 0; i < CPF_M_SPATIAL_PATTERN && slot < 0; i++)
    if (m->pattern_next[i].valid && m->pattern_next[i].cpc == g->cpc &&
        m->pattern_next[i].offset == g->offset)
      slot = i;
  if (slot < 0 && g->footprint == own) return;
  for (i = 0; i < CPF_M_SPATIAL_PATTERN && slot < 0; i++)
    if (!m->pattern_next[i].valid) slot = i;
  if (slot < 0) {
    slot = m->pattern_pointer;
    m->pattern_pointer = (m->pattern_pointer + 1) % CPF_M_SPATIAL_PATTERN;
  }
  /* A second store of one key inside the settle window keeps the lines of both earlier
     versions, because the block can still replay either of them. */
  entry = &m->pattern_next[slot];
  if (entry->prev_valid && m->cycle - entry->stored <= CPF_M_PATTERN_SETTLE &&
      entry->prev_cpc == entry->cpc && entry->prev_offset == entry->offset) {
    entry->prev_footprint |= entry->footprint;
  } else {
    entry->prev_valid = entry->valid;
    entry->prev_cpc = entry->cpc;
    entry->prev_offset = entry->offset;
    entry->prev_footprint = entry->footprint;
  }
  entry->stored = m->cycle;
  entry->valid = 1;
  entry->cpc = g->cpc;
  entry->offset = g->offset;
  entry->footprint = g->footprint;
}

static void spatial_access(cpf_model_t *m, uint32_t cpc, uint64_t addr, int outcome) {
  uint32_t tag = (uint32_t)(((addr >> 11) & 0x1FFFFFF) ^ ((addr >> 36) & 0xFFF));
  int line = (int)((addr >> 6) & 31);
  int i;
  int hit = -1;

  for (i = 0; i < CPF_M_SPATIAL_GEN && hit < 0; i++)
    if (m->generation[i].valid && m->generation[i].tag == tag) hit = i;
  if (hit >= 0) {
    m->generation[hit].footprint |= 1u << line;
    m->generation_hit_mask |= 1 << hit;
    return;
  }
  if (outcome != DEMAND_MISS && outcome != DEMAND_PREFETCH_HIT) return;

  /* trigger: replay a learned footprint */
  if (cpf_m_engine_enabled(m, ENGINE_SPATIAL)) {
    uint32_t lines = 0;
    uint32_t other = 0;
    cpf_m_origin_t origin;
    int bit;
    for (i = 0; i < CPF_M_SPATIAL_PATTERN; i++) {
      const cpf_m_pattern_t *p = &m->pattern[i];
      const cpf_m_pattern_t *n = &m->pattern_next[i];
      int recent = m->cycle - p->stored <= CPF_M_PATTERN_SETTLE;
      if (p->valid && p->cpc == cpc && p->offset == line) lines |= p->footprint;
      if (recent && p->prev_valid && p->prev_cpc == cpc && p->prev_offset == line)
        other |= p->prev_footprint;
      if (n->stored == m->cycle && n->valid && n->cpc == cpc && n->offset == line)
        other |= n->footprint;
    }
    lines &= ~(1u << line);
    other &= ~(lines | (1u << line));
    baseline_origin(m, &origin, ENGINE_SPATIAL, addr, cpc);
    for (bit = 0; bit < CPF_M_REGION_LINES; bit++)
      if ((lines >> bit) & 1)
        cpf_m_predict(m, &origin, (addr & ~0x7FFull) | ((uint64_t)bit << 6), 0, NULL);

    /* A pattern written a few cycles before or in the cycle of the lookup may or may not be
       seen by the block, so the lines of either version are offered as unsure. */
    origin.ambiguous = 1;
    for (bit = 0; bit < CPF_M_REGION_LINES; bit++)
      if ((other >> bit) & 1)
        cpf_m_predict(m, &origin, (addr & ~0x7FFull) | ((uint64_t)bit << 6), 0, NULL);
  }

  if (!m->generation_alloc_done) {
    int victim = -1;
    m->generation_alloc_done = 1;
    for (i = 0; i < CPF_M_SPATIAL_GEN && victim < 0; i++)
      if (!m->generation[i].valid) victim = i;
    for (i = 0; i < CPF_M_SPATIAL_GEN && victim < 0; i++) {
      int candidate = (m->generation_pointer + i) % CPF_M_SPATIAL_GEN;
      if (!((m->generation_hit_mask >> candidate) & 1)) {
        victim = candidate;
        m->generation_pointer = (candidate + 1) % CPF_M_SPATIAL_GEN;
      }
    }
    if (victim >= 0) {
      if (m->generation[victim].valid) pattern_store(m, &m->generation[victim]);
      m->generation[victim].valid = 1;
      m->generation[victim].tag = tag;
      m->generation[victim].footprint = 1u << line;
      m->generation[victim].cpc = cpc;
      m->generation[victim].offset = line;
      m->generation_hit_mask |= 1 << victim;
    }
  }
}

static void stream_trigger(cpf_model_t *m, cpf_m_baseline_trigger_t *trigger) {
  int degree = (int)CPF_M_FIELD(m->regs.baseline, CPF_BASELINE_STREAM_DEGREE);
  int distance = (int)CPF_M_FIELD(m->regs.baseline, CPF_BASELINE_STREAM_DISTANCE);
  int k;
  if (!cpf_m_engine_enabled(m, ENGINE_STREAM)) return;
  for (k = 0; k < degree; k++) {
    int target = trigger->direction ? trigger->line - (distance + k) : trigger->line + distance + k;
    if (target < 0 || target > 63) continue;
    cpf_m_predict(m, &trigger->origin, (trigger->addr & ~0xFFFull) | ((uint64_t)target << 6), 0,
                  NULL);
  }
}

/* Called after the register writes of a cycle, so a trigger due in this cycle reads the values
   in force in it. */
void cpf_m_baseline_cycle_end(cpf_model_t *m) {
  int kept = 0;
  int i;
  for (i = 0; i < m->stream_pending_count; i++) {
    if (m->stream_pending[i].due <= m->cycle) {
      stream_trigger(m, &m->stream_pending[i]);
    } else {
      m->stream_pending[kept++] = m->stream_pending[i];
    }
  }
  m->stream_pending_count = kept;
}

/* Entries that the lane 1 access will hit are kept from a lane 0 allocation,
   because an allocation never takes an entry hit by the other lane. */
void cpf_model_demand_peer(cpf_model_t *m, int cpc, uint64_t addr, int outcome) {
  cpf_m_context_settle(m);
  uint64_t page = (addr >> 12) & 0xFFFFFFFFFull;
  uint32_t tag = (uint32_t)(((addr >> 11) & 0x1FFFFFF) ^ ((addr >> 36) & 0xFFF));
  int i;
  cpc &= 0x3FF;
  for (i = 0; i < CPF_M_STRIDE; i++)
    if (m->stride[i].valid && m->stride[i].cpc == (uint32_t)cpc) m->stride_hit_mask |= 1 << i;
  if (outcome == DEMAND_MISS || outcome == DEMAND_PREFETCH_HIT)
    for (i = 0; i < CPF_M_STREAM; i++)
      if (m->stream[i].valid && m->stream[i].page == page) m->stream_hit_mask |= 1 << i;
  for (i = 0; i < CPF_M_SPATIAL_GEN; i++)
    if (m->generation[i].valid && m->generation[i].tag == tag) m->generation_hit_mask |= 1 << i;
}

void cpf_model_demand(cpf_model_t *m, int cpc, uint64_t addr, int outcome) {
  cpf_m_context_settle(m);
  cpc &= 0x3FF;

  if (outcome == DEMAND_MISS) sample_count(m, (uint32_t)cpc, SAMPLE_L1_MISS);
  if (outcome == DEMAND_PREFETCH_HIT) sample_count(m, (uint32_t)cpc, SAMPLE_L1_PF_HIT);

  stride_access(m, (uint32_t)cpc, addr, outcome);
  stream_access(m, (uint32_t)cpc, addr, outcome);
  spatial_access(m, (uint32_t)cpc, addr, outcome);
  cpf_m_demand_filter(m, addr);
  cpf_m_shadow_demand(m, addr, outcome);

  m->epoch_count++;
}

/* chain execution */

static void exec_entry(cpf_model_t *m, cpf_m_origin_t *origin, uint64_t value, int entry,
                       int budget, int forced_slot, int alternatives);

static void exec_step(cpf_model_t *m, cpf_m_origin_t *origin, uint64_t value,
                      const cpf_m_succ_t *s, int budget, int alternatives);

static void alt_exec_key(cpf_model_t *m, cpf_m_origin_t *origin, uint64_t value, uint32_t cpc,
                         uint32_t pctag, int budget);
static void alt_operand_step(cpf_model_t *m, cpf_m_origin_t *origin, uint64_t value,
                             const cpf_m_succ_t *s, int budget, uint64_t operand);

static void reeval_push(cpf_model_t *m, const cpf_m_origin_t *origin, uint64_t value,
                        const cpf_m_succ_t *s, int budget) {
  cpf_m_reeval_t *r = &m->reeval[m->reeval_head];
  m->reeval_head = (m->reeval_head + 1) % CPF_M_REEVAL;
  r->cycle = m->cycle;
  r->sp_idx = s->sp_idx & 7;
  r->value = value;
  r->succ = *s;
  r->budget = budget;
  r->origin = *origin;
}

/* a chain step that read a source prediction is run again when the entry changes soon after,
   because the hardware executes the step some cycles after the model */
static void sp_reeval(cpf_model_t *m, int index) {
  int i;
  for (i = 0; i < CPF_M_REEVAL; i++) {
    cpf_m_reeval_t *r = &m->reeval[i];
    if (r->cycle != 0 && r->sp_idx == index && m->cycle - r->cycle < CPF_M_SETTLE &&
        r->origin.ctx == m->sp[index].ctx) {
      cpf_m_origin_t origin = r->origin;
      cpf_m_succ_t succ = r->succ;
      origin.ambiguous = 1;
      r->cycle = 0;
      exec_step(m, &origin, r->value, &succ, r->budget, 0);
    }
  }
}

/* A tree that the block may have lost can have taken the way of an entry that the block
   kept, so a lookup that misses in such a set may hit in the block. */
static int set_uncertain(const cpf_model_t *m, uint32_t cpc) {
  int set = (int)(cpc % (uint32_t)m->ct_sets);
  int way;
  for (way = 0; way < CPF_M_CT_WAYS; way++)
    if (m->ct[set * CPF_M_CT_WAYS + way].valid && m->ct[set * CPF_M_CT_WAYS + way].uncertain)
      return 1;
  return 0;
}

static void exec_step(cpf_model_t *m, cpf_m_origin_t *origin, uint64_t value,
                      const cpf_m_succ_t *s, int budget, int alternatives) {
  if (origin->predictions >= CPF_M_TRIGGER_LIMIT) return;

  if (s->op == CPF_OP_LOAD || s->op == CPF_OP_FP_LOAD) {
    uint64_t addr = value + sext12(s->imm);
    int left = budget - 1;
    cpf_m_hop_t hop;
    int hop_valid = 0;
    memset(&hop, 0, sizeof(hop));
    if (left == 0) cpf_m_event(m, CPF_EV_BUDGET, 1);
    if (s->op == CPF_OP_LOAD && left >= 1 && origin->level == 0) {
      int next = ct_find(m, s->cpc, s->pctag, origin->ctx, origin->priv);
      m->hop_unsure = next < 0 && set_uncertain(m, s->cpc);
      if (next >= 0) ct_touch(m, next, CPF_M_SETTLE, !origin->ambiguous && !origin->alt);

      /* a continuation that only an alternative tree gives is allowed, not required */
      if (next < 0 && alt_key(m, s->cpc, s->pctag, origin->ctx, origin->priv, 1) >= 0) {
        next = CPF_M_ALT_INDEX;
        origin->ambiguous = 1;
      }
      if (next >= 0 || next == CPF_M_ALT_INDEX) {
        hop_valid = 1;
        hop.index = next;
        hop.cpc = s->cpc;
        hop.pctag = s->pctag;
        hop.offset = (int)(addr & 63);
        hop.width = s->width;
        hop.sign = s->sign;
        hop.budget = left;
      }
    }
    cpf_m_predict(m, origin, addr, hop_valid, &hop);
    m->hop_unsure = 0;
    return;
  }

  if (budget <= 1) {
    cpf_m_event(m, CPF_EV_BUDGET, 1);
    return;
  }

  {
    uint64_t operand;
    uint64_t result;
    int next;

    if (s->operand == OPERAND_CHAIN) {
      operand = value;
    } else if (s->operand == OPERAND_PREDICTED) {
      const cpf_m_sp_t *p = &m->sp[s->sp_idx & 7];
      if (s->sp_idx < 0) {
        int i;
        for (i = 0; i < CPF_M_SP; i++)
          if (m->sp[i].valid && m->sp[i].cpc == s->cpc && m->sp[i].pctag == s->pctag &&
              m->sp[i].ctx == origin->ctx)
            p = &m->sp[i];
        alternatives = 0;
      }
      int recent = m->cycle - p->changed < CPF_M_SETTLE;
      if (alternatives) reeval_push(m, origin, value, s, budget);
      if (recent && p->prev_conf && alternatives && (!p->conf || p->prev_value != p->value)) {
        cpf_m_origin_t other = *origin;
        cpf_m_sp_t saved = *p;
        other.ambiguous = 1;
        m->sp[s->sp_idx & 7].value = saved.prev_value;
        m->sp[s->sp_idx & 7].conf = 1;
        exec_step(m, &other, value, s, budget, 0);
        m->sp[s->sp_idx & 7] = saved;
        origin->predictions = other.predictions;
      }
      {
        int i;
        for (i = 0; i < CPF_M_SP_ALT; i++) {
          const cpf_m_sp_t *a = &m->sp_alt[i];
          cpf_m_origin_t other;
          if (!a->valid || !a->conf || a->cpc != s->cpc || a->pctag != s->pctag ||
              a->ctx != origin->ctx)
            continue;
          if (p->valid && p->conf && p->cpc == s->cpc && p->pctag == s->pctag &&
              p->ctx == origin->ctx && p->value == a->value)
            continue;
          other = *origin;
          other.ambiguous = 1;
          alt_operand_step(m, &other, value, s, budget, a->value);
          origin->predictions = other.predictions;
        }
      }
      if (!p->valid || !p->conf || p->cpc != s->cpc || p->pctag != s->pctag ||
          p->ctx != origin->ctx) {
        cpf_m_event(m, CPF_EV_SOURCE_UNCONFIDENT, 1);
        return;
      }
      operand = p->value;
    } else {
      operand = (s->op == CPF_OP_SLL || s->op == CPF_OP_SRL || s->op == CPF_OP_SRA)
                    ? (uint64_t)(s->imm & 63)
                    : sext12(s->imm);
    }
    result = s->chain_second ? cpf_model_alu(s->op, s->word_form, operand, value)
                             : cpf_model_alu(s->op, s->word_form, value, operand);
    next = ct_find(m, s->cpc, s->pctag, origin->ctx, origin->priv);
    if (origin->alt ||
        (next < 0 && alt_key(m, s->cpc, s->pctag, origin->ctx, origin->priv, 0) >= 0)) {
      cpf_m_origin_t other = *origin;
      other.alt = 1;
      other.ambiguous = 1;
      alt_exec_key(m, &other, result, s->cpc, s->pctag, budget - 1);
      origin->predictions = other.predictions;
      return;
    }
    if (next < 0) {
      cpf_m_event(m, CPF_EV_TABLE_MISS, 1);
      return;
    }
    exec_entry(m, origin, result, next, budget - 1, -1, alternatives);
  }
}

static void exec_entry(cpf_model_t *m, cpf_m_origin_t *origin, uint64_t value, int entry,
                       int budget, int forced_slot, int alternatives) {
  const cpf_m_ct_t *e = &m->ct[entry];
  int live[CPF_M_SLOTS];
  int primary;
  int other;
  int s;

  if (budget <= 0) {
    cpf_m_event(m, CPF_EV_BUDGET, 1);
    return;
  }
  if (!e->valid) {
    cpf_m_event(m, CPF_EV_TABLE_MISS, 1);
    return;
  }
  ct_touch(m, entry, CPF_M_SETTLE, !origin->ambiguous && !origin->alt);
  if (e->uncertain) origin->ambiguous = 1;
  if (m->cycle - e->written < CPF_M_SETTLE && e->written != 0) origin->ambiguous = 1;

  for (s = 0; s < CPF_M_SLOTS; s++) live[s] = e->slot[s].valid;
  if (forced_slot >= 0) {
    if (!live[forced_slot]) {
      cpf_m_event(m, CPF_EV_TABLE_MISS, 1);
      return;
    }
    exec_step(m, origin, value, &e->slot[forced_slot].succ, budget, alternatives);
    return;
  }
  if (!live[0] && !live[1]) {
    cpf_m_event(m, CPF_EV_TABLE_MISS, 1);
    return;
  }

  /* A successor replaced a moment ago may still be the one the hardware reads, and so may
     one that a tree the block may not have recorded replaced. */
  for (s = 0; s < CPF_M_SLOTS && alternatives; s++) {
    if (e->slot[s].prev_valid &&
        (m->cycle - e->slot[s].replaced < CPF_M_SETTLE || e->slot[s].prev_unsure)) {
      cpf_m_origin_t alt = *origin;
      cpf_m_succ_t prev = e->slot[s].prev;
      alt.ambiguous = 1;
      exec_step(m, &alt, value, &prev, live[0] && live[1] ? budget - budget / 2 : budget, 0);
      origin->predictions = alt.predictions;
    }
  }

  /* A tree the block may have recorded instead of the model's can have left other fields in a
     slot of this entry, such as the immediate of another loop iteration. */
  if (alternatives && m->alt_edges > 0) {
    int i;
    for (i = 0; i < CPF_M_ALT_EDGES; i++) {
      const cpf_m_alt_edge_t *a = &m->alt_edge[i];
      cpf_m_origin_t alt;
      if (!a->valid || a->cpc != e->cpc || a->pctag != e->pctag || a->ctx != e->ctx ||
          a->priv != e->priv || (live[0] && succ_same(&a->succ, &e->slot[0].succ)) ||
          (live[1] && succ_same(&a->succ, &e->slot[1].succ)))
        continue;
      alt = *origin;
      alt.alt = 1;
      alt.ambiguous = 1;
      m->alt_steps = 0;
      exec_step(m, &alt, value, &a->succ, budget, 0);
      origin->predictions = alt.predictions;
    }
  }

  /* A successor that only such a tree added to a free slot may be missing in the block, which
     then runs the other successor alone with the whole budget. */
  for (s = 0; s < CPF_M_SLOTS && live[0] && live[1] && alternatives; s++) {
    cpf_m_origin_t alt = *origin;
    if (!e->slot[1 - s].unsure) continue;
    alt.ambiguous = 1;
    exec_step(m, &alt, value, &e->slot[s].succ, budget, 0);
    origin->predictions = alt.predictions;
  }

  if (live[0] && live[1]) {
    int fork = cpf_model_fork_budget(budget);
    primary = e->slot[1].count > e->slot[0].count ? 1 : 0;
    other = 1 - primary;
    if (alternatives && e->written != 0 && m->cycle - e->written < CPF_M_SETTLE && fork > 0) {
      /* counters may still differ from the hardware's, so try the other split too */
      cpf_m_origin_t alt = *origin;
      alt.ambiguous = 1;
      exec_step(m, &alt, value, &e->slot[other].succ, budget - fork, 0);
      alt.late_report = 0;
      exec_step(m, &alt, value, &e->slot[primary].succ, fork, 0);
      origin->predictions = alt.predictions;
    }
    if (fork > 0 && e->slot[other].unsure) {
      cpf_m_origin_t alt = *origin;
      cpf_m_succ_t forked = e->slot[other].succ;
      alt.ambiguous = 1;
      alt.late_report = 0;
      exec_step(m, &alt, value, &forked, fork, alternatives);
      origin->predictions = alt.predictions;
    } else if (fork > 0) {
      cpf_m_succ_t forked = e->slot[other].succ;
      int late_report = origin->late_report;
      origin->late_report = 0;
      exec_step(m, origin, value, &forked, fork, alternatives);
      origin->late_report = late_report;
    } else {
      cpf_m_event(m, CPF_EV_BUDGET, 1);
    }
    if (m->ct[entry].slot[primary].unsure) origin->ambiguous = 1;
    exec_step(m, origin, value, &m->ct[entry].slot[primary].succ, budget - fork, alternatives);
    return;
  }

  exec_step(m, origin, value, &e->slot[live[0] ? 0 : 1].succ, budget, alternatives);
}

static void alt_operand_step(cpf_model_t *m, cpf_m_origin_t *origin, uint64_t value,
                             const cpf_m_succ_t *s, int budget, uint64_t operand) {
  uint64_t result = s->chain_second ? cpf_model_alu(s->op, s->word_form, operand, value)
                                    : cpf_model_alu(s->op, s->word_form, value, operand);
  int next = ct_find(m, s->cpc, s->pctag, origin->ctx, origin->priv);
  if (origin->alt || next < 0) {
    origin->alt = 1;
    alt_exec_key(m, origin, result, s->cpc, s->pctag, budget - 1);
    return;
  }
  exec_entry(m, origin, result, next, budget - 1, -1, 0);
}

/* every successor that the model's entry or an alternative tree gives for a key, each with
   the budget it would have alone */
static void alt_exec_key(cpf_model_t *m, cpf_m_origin_t *origin, uint64_t value, uint32_t cpc,
                         uint32_t pctag, int budget) {
  int entry = ct_find(m, cpc, pctag, origin->ctx, origin->priv);
  int s;
  int i;

  if (budget <= 0 || ++m->alt_steps > CPF_M_ALT_STEPS) return;
  if (entry >= 0)
    for (s = 0; s < CPF_M_SLOTS; s++)
      if (m->ct[entry].slot[s].valid) exec_step(m, origin, value, &m->ct[entry].slot[s].succ, budget, 0);
  for (i = 0; i < CPF_M_ALT_EDGES && m->alt_edges > 0; i++) {
    const cpf_m_alt_edge_t *a = &m->alt_edge[i];
    if (!a->valid || a->cpc != cpc || a->pctag != pctag || a->ctx != origin->ctx ||
        a->priv != origin->priv)
      continue;
    if (entry >= 0 && ((m->ct[entry].slot[0].valid && succ_same(&a->succ, &m->ct[entry].slot[0].succ)) ||
                       (m->ct[entry].slot[1].valid && succ_same(&a->succ, &m->ct[entry].slot[1].succ))))
      continue;
    exec_step(m, origin, value, &a->succ, budget, 0);
  }
}

/* A chain from an entry that only an alternative tree writes is allowed, not required. The
   element is read with the width and sign of that tree's producer. */
static void alt_chain_start(cpf_model_t *m, int edge, const uint32_t *data, int offset,
                            int budget, int requester) {
  const cpf_m_alt_edge_t *a = &m->alt_edge[edge];
  cpf_m_origin_t origin;
  memset(&origin, 0, sizeof(origin));
  origin.requester = requester;
  origin.late_report = requester == CPF_REQ_CORR_DEMAND;
  origin.fill = m->fill_count;
  origin.created = m->cycle;
  origin.asid = m->asid;
  origin.ctx = m->ctx;
  origin.priv = m->priv;
  origin.level = a->level;
  origin.engine = ENGINE_CORR;
  origin.root = -1;
  origin.root_set = (int)(a->cpc % (uint32_t)m->ct_sets);
  origin.ambiguous = 1;
  origin.alt = 1;
  cpf_m_event(m, CPF_EV_CHAIN_START, 1);
  if (alt_level(m, a->cpc, a->pctag, origin.ctx, origin.priv, origin.level) ||
      (requester == CPF_REQ_CORR_FRIENDLY && m->early_mode != EARLY_NONE &&
       origin.level == LEVEL_L1)) {
    cpf_m_origin_t other = origin;
    other.level = 1 - origin.level;
    m->alt_steps = 0;
    alt_exec_key(m, &other, cpf_model_extract(data, offset, a->width, a->sign), a->cpc,
                 a->pctag, budget);
  }
  m->alt_steps = 0;
  alt_exec_key(m, &origin, cpf_model_extract(data, offset, a->width, a->sign), a->cpc, a->pctag,
               budget);
}

static void chain_start(cpf_model_t *m, int entry, uint64_t value, int budget, int probation,
                        int ambiguous, int requester) {
  int early = requester == CPF_REQ_CORR_FRIENDLY ? m->early_mode : EARLY_NONE;
  cpf_m_origin_t origin;
  memset(&origin, 0, sizeof(origin));
  origin.requester = requester;
  origin.late_report = requester == CPF_REQ_CORR_DEMAND;
  origin.fill = m->fill_count;
  origin.created = m->cycle;
  origin.asid = m->asid;
  origin.ctx = m->ctx;
  origin.priv = m->priv;
  origin.level = early == EARLY_L2 ? LEVEL_L2 : m->ct[entry].level;
  origin.engine = ENGINE_CORR;
  origin.probation = probation;
  origin.root = entry;
  origin.root_set = -1;
  origin.ambiguous = ambiguous || early == EARLY_EITHER;
  origin.guess = m->start_guess;
  m->alt_steps = 0;
  cpf_m_event(m, CPF_EV_CHAIN_START, 1);

  /* either level of an unsettled entry, of one that an alternative tree wrote at the other
     level, or of an early friendly lookup that the model cannot place */
  if ((early != EARLY_L2 &&
       ((m->ct[entry].level_alt_valid && m->cycle < m->ct[entry].level_settled) ||
        alt_level(m, m->ct[entry].cpc, m->ct[entry].pctag, origin.ctx, origin.priv,
                  origin.level))) ||
      (early == EARLY_EITHER && origin.level == LEVEL_L1)) {
    cpf_m_origin_t other = origin;
    other.level = 1 - origin.level;
    other.ambiguous = 1;
    origin.ambiguous = 1;
    exec_entry(m, &other, value, entry, budget, -1, 1);
  }
  exec_entry(m, &origin, value, entry, budget, -1, 1);
}

/* A mark that the model applied when it was queued may not have reached the block's table. */
/* An entry that a tree the model is unsure of wrote may stand in the block beside edges of its
   key from other trees, whose chains the model follows without a root, so the verdicts of their
   requests may have raised the block's confidence. */
static int conf_raised_possible(const cpf_model_t *m, const cpf_m_ct_t *e) {
  return e->uncertain && alt_key(m, e->cpc, e->pctag, e->ctx, e->priv, 1) >= 0;
}

static int alias_recent(const cpf_model_t *m, const cpf_m_ct_t *e) {
  return m->alias_sent[e->cpc] != 0 && m->cycle < m->alias_sent[e->cpc] + CPF_M_ALIAS_SETTLE;
}

/* counts a lookup of a zero-confidence entry and tells whether it is its probation turn */
static int probation_turn(cpf_model_t *m, cpf_m_ct_t *e) {
  int period = (int)CPF_M_FIELD(m->regs.conf, CPF_CONF_PROBATION_PERIOD);
  if (e->conf != 0) return 0;
  if (e->probation >= period) {
    e->probation = 0;
    /* The block's count can differ from the model's by lookups whose confidence was
       uncertain, so its turn and restore may come at a nearby lookup. */
    if (e->conf_high < 1) e->conf_high = 1;
    return 1;
  }
  if (e->probation < 15) e->probation++;
  return 0;
}

/* A demand lookup that matches two entries counts in the probation count of each, and a turn
   restarts the count but starts nothing. */
static void probation_count(cpf_model_t *m, cpf_m_ct_t *e) {
  int period = (int)CPF_M_FIELD(m->regs.conf, CPF_CONF_PROBATION_PERIOD);
  if (e->conf_low == 0 && e->conf_high > 0) e->probation_unsure = 1;
  if (e->conf != 0) return;
  if (e->probation >= period) {
    e->probation = 0;
  } else if (e->probation < 15) {
    e->probation++;
  }
}

/* the chains of one tracker hit, one per qualifying word and per 32-bit half of a 4-byte
   producer for a friendly trigger */
static void tracker_starts(cpf_model_t *m, const uint32_t *data, const cpf_m_hop_t *hop,
                           int probation, int ambiguous) {
  int word;
  if (hop->friendly) {
    for (word = 0; word < 8; word++) {
      if (!((hop->mask >> word) & 1)) continue;
      chain_start(m, hop->index, cpf_model_extract(data, word * 8, hop->width, hop->sign),
                  CPF_M_BUDGET, probation, ambiguous, CPF_REQ_CORR_FRIENDLY);
      if (hop->width == 2)
        chain_start(m, hop->index, cpf_model_extract(data, word * 8 + 4, hop->width, hop->sign),
                    CPF_M_BUDGET, probation, ambiguous, CPF_REQ_CORR_FRIENDLY);
    }
    return;
  }
  chain_start(m, hop->index, cpf_model_extract(data, hop->offset, hop->width, hop->sign),
              hop->budget, probation, ambiguous, CPF_REQ_CORR_HOP);
}

/* early-turn count */

static uint32_t early_advance(uint32_t turns) {
  uint32_t top = 1u << (CPF_M_EARLY_TURN - 1);
  uint32_t every = (1u << CPF_M_EARLY_TURN) - 1;
  return ((turns << 1) & every) | ((turns & top) ? 1u : 0u);
}

/* The early counter and the index of an entry that a tree the model is unsure of wrote, or
   that the block may still hold under an older key, are not known exactly. */
static int early_unsure(const cpf_model_t *m, const cpf_m_ct_t *e) {
  int set = (int)(e->cpc % (uint32_t)m->ct_sets);
  return !e->valid || e->uncertain || e->index_unsure || m->ct_lost[set];
}

/* The entry's early-turn count before the lookups of this beat. Further lookups of the entry
   in one beat are alternatives of the block's one lookup, so they only widen the count. */
static uint32_t early_base(const cpf_model_t *m, cpf_m_ct_t *e, int *again) {
  *again = m->early_beat && e->early_fill == m->fill_count;
  if (!*again) {
    e->early_base = e->early_turns;
    if (m->early_beat) e->early_fill = m->fill_count;
  }
  return e->early_base;
}

static void early_leave(cpf_model_t *m, cpf_m_ct_t *e, uint32_t base, int again, int sure) {
  uint32_t next = early_advance(base);
  if (again) {
    e->early_turns |= base | next;
  } else {
    e->early_turns = sure ? next : (base | next);
  }
  /* the block may not have written the entry yet, and then its count stays 0 */
  if (m->cycle <= e->alloc_until) e->early_turns |= 1;
}

/* An early friendly lookup (early counter 3) starts at L2 unless the early-turn count is 15,
   and advances the count. Sure only for a lookup that surely starts chains from an entry
   whose counter the model knows, outside the cycles where a flush or context change may
   discard the beat's starts. */
static void early_decide(cpf_model_t *m, cpf_m_ct_t *e, int sure) {
  uint32_t top = 1u << (CPF_M_EARLY_TURN - 1);
  int again;
  uint32_t base = early_base(m, e, &again);
  int entry_level;
  int l2;

  if (e->early_high < CPF_M_EARLY_MAX) {
    m->early_mode = EARLY_NONE;
    return;
  }
  sure = sure && e->early_low >= CPF_M_EARLY_MAX && !early_unsure(m, e) &&
         !cpf_m_discarded_at(m, m->cycle) && !cpf_m_discarded_at(m, m->cycle - 1);
  if (m->early_beat) sure = sure && m->early_beat_sure;
  if (sure) {
    m->early_sure++;
  } else {
    m->early_possible++;
  }
  entry_level = !sure || (base & top) != 0;
  l2 = (base & ~top) != 0;
  m->early_mode = entry_level && l2 ? EARLY_EITHER : (l2 ? EARLY_L2 : EARLY_NONE);
  early_leave(m, e, base, again, sure);
}

/* A friendly start from an entry that only an alternative tree writes may find any counter of
   its set's ways, and any index there, so it may advance the count of any way held at 3. */
static void early_decide_alt(cpf_model_t *m, uint32_t cpc) {
  int set = (int)(cpc % (uint32_t)m->ct_sets);
  int way;
  int high = 0;
  for (way = 0; way < CPF_M_CT_WAYS; way++)
    if (m->ct[set * CPF_M_CT_WAYS + way].early_high > high)
      high = m->ct[set * CPF_M_CT_WAYS + way].early_high;
  if (high < CPF_M_EARLY_MAX) {
    m->early_mode = EARLY_NONE;
    return;
  }
  m->early_mode = EARLY_EITHER;
  m->early_possible++;
  for (way = 0; way < CPF_M_CT_WAYS; way++) {
    cpf_m_ct_t *e = &m->ct[set * CPF_M_CT_WAYS + way];
    int again;
    uint32_t base;
    if (!e->valid || e->early_high < CPF_M_EARLY_MAX) continue;
    base = early_base(m, e, &again);
    early_leave(m, e, base, again, 0);
  }
}

/* An L1 feedback event of a friendly request names its root entry by index. The block takes
   it one cycle after the model, and an entry that the model allocated within the settle window,
   or that it is unsure of, may hold the event or not. */
void cpf_m_early_event(cpf_model_t *m, int index, int unused) {
  cpf_m_ct_t *e;
  int low;
  int high;
  if (index < 0 || index >= m->ct_entries) return;
  e = &m->ct[index];
  m->early_events++;
  low = unused ? (e->early_low < CPF_M_EARLY_MAX ? e->early_low + 1 : CPF_M_EARLY_MAX)
               : (e->early_low > 0 ? e->early_low - 1 : 0);
  high = unused ? (e->early_high < CPF_M_EARLY_MAX ? e->early_high + 1 : CPF_M_EARLY_MAX)
                : (e->early_high > 0 ? e->early_high - 1 : 0);
  if (early_unsure(m, e) || m->cycle <= e->alloc_cycle + CPF_M_SETTLE) {
    if (low < e->early_low) e->early_low = low;
    if (high > e->early_high) e->early_high = high;
    return;
  }
  e->early_low = low;
  e->early_high = high;
}

/* the cycle after which an alternative tree's entry of a marked entry's key would be unmarked,
   or 0 when the model's entry is one that the block surely holds */
static uint64_t marked_alt_after(const cpf_model_t *m, const cpf_m_ct_t *e) {
  if (!e->alias || !e->uncertain) return ~0ull;
  return m->alias_unsure[e->cpc] || e->alias_unsure ? 1 : m->alias_sent[e->cpc];
}

static int alt_key_after(const cpf_model_t *m, uint32_t cpc, uint32_t pctag, int ctx, int priv,
                         uint64_t after) {
  int i;
  if (m->alt_edges == 0 || after == ~0ull) return -1;
  for (i = 0; i < CPF_M_ALT_EDGES; i++) {
    const cpf_m_alt_edge_t *a = &m->alt_edge[i];
    if (a->valid && a->is_load && a->cpc == cpc && a->pctag == pctag && a->ctx == ctx &&
        a->priv == priv && a->written + CPF_M_SETTLE >= after)
      return i;
  }
  return -1;
}

static void continue_entry(cpf_model_t *m, const uint32_t *data, const cpf_m_track_t *entry,
                           int count) {
  const cpf_m_hop_t *hop = &entry->hop;
  int decided = !hop->friendly;
  int marked_edge = -1;

  /* the block may hold an unmarked entry of the key from another tree at the recorded index */
  if (hop->index >= 0 && hop->index < m->ct_entries &&
      cpf_m_ct_key_ok(m, hop->index, hop->cpc, hop->pctag))
    marked_edge = alt_key_after(m, hop->cpc, hop->pctag, entry->ctx, entry->priv,
                                marked_alt_after(m, &m->ct[hop->index]));
  if (hop->index == CPF_M_ALT_INDEX || marked_edge >= 0) {
    int edge = marked_edge >= 0 ? marked_edge
                                : alt_key(m, hop->cpc, hop->pctag, entry->ctx, entry->priv, 1);
    int word;
    if (edge < 0 || entry->ctx != m->ctx || entry->priv != m->priv) return;
    if (marked_edge >= 0) cpf_m_event(m, CPF_EV_ALIAS, 1);
    if (!hop->friendly) {
      alt_chain_start(m, edge, data, hop->offset, hop->budget, CPF_REQ_CORR_HOP);
      return;
    }
    early_decide_alt(m, hop->cpc);
    for (word = 0; word < 8; word++) {
      if (!((hop->mask >> word) & 1)) continue;
      alt_chain_start(m, edge, data, word * 8, CPF_M_BUDGET, CPF_REQ_CORR_FRIENDLY);
      if (hop->width == 2)
        alt_chain_start(m, edge, data, word * 8 + 4, CPF_M_BUDGET, CPF_REQ_CORR_FRIENDLY);
    }
    return;
  }
  if (!cpf_m_ct_key_ok(m, hop->index, hop->cpc, hop->pctag) ||
      m->ct[hop->index].ctx != entry->ctx || m->ct[hop->index].priv != entry->priv) {
    cpf_m_event(m, CPF_EV_TABLE_MISS, 1);
    return;
  }

  ct_touch(m, hop->index, CPF_M_RECENT_FILL, count && !entry->ambiguous);
  {
    cpf_m_ct_t *e = &m->ct[hop->index];
    int recent = m->cycle - e->conf_changed < CPF_M_SETTLE;
    int high = e->conf_high;
    int turn = count ? probation_turn(m, e) : 0;
    int ambiguous;
    if (e->alias) {
      cpf_m_event(m, CPF_EV_ALIAS, 1);
      if (alias_recent(m, e) || e->alias_unsure) {
        if (!decided) early_decide(m, e, 0);
        m->start_guess = 1;
        tracker_starts(m, data, hop, 0, 1);
        m->start_guess = 0;
      }
      return;
    }

    /* Verdicts reach the table one a cycle some cycles after their cause, so a confidence
       that changed a moment ago can still be the old one in the block, as for a demand start. */
    if (e->conf_low == 0 && high > 0) e->probation_unsure = 1;
    if (e->conf == 0) {
      if (turn) {
        if (!decided) early_decide(m, e, 0);
        decided = 1;
        tracker_starts(m, data, hop, 1, recent);
      } else {
        cpf_m_event(m, CPF_EV_ZERO_CONFIDENCE, 1);
        if (e->probation_unsure) {
          if (!decided) early_decide(m, e, 0);
          decided = 1;
          m->start_guess = 1;
          tracker_starts(m, data, hop, 1, 1);
          m->start_guess = 0;
        }
      }
      if ((recent && e->conf_prev != 0) || high > 0 || conf_raised_possible(m, e)) {
        if (!decided) early_decide(m, e, 0);
        tracker_starts(m, data, hop, 0, 1);
      } else if (e->conf_guess) {
        if (!decided) early_decide(m, e, 0);
        m->start_guess = 1;
        tracker_starts(m, data, hop, 0, 1);
        m->start_guess = 0;
      }
      return;
    }
    ambiguous = (recent && e->conf_prev == 0) || e->conf_low == 0 || entry->ambiguous;
    if (!decided) early_decide(m, e, !ambiguous && count);
    tracker_starts(m, data, hop, 0, ambiguous);

    /* the block can be at zero already, and then this lookup can be its probation turn */
    if (e->conf_low == 0) {
      m->start_guess = 1;
      tracker_starts(m, data, hop, 1, 1);
      m->start_guess = 0;
    }
  }
}

void cpf_m_continue(cpf_model_t *m, const uint32_t *data, const cpf_m_track_t *entry, int count) {
  continue_entry(m, data, entry, count);
  m->early_mode = EARLY_NONE;
}

/* Late-counter hold of a demand lookup that would start a chain: 0 runs, 2 starts nothing,
   1 either. The block's counter may still differ from the model's bounds for some cycles after
   a verdict, and may be higher by the pending verdicts of demanded entries. The entry's turn
   count is kept as the set of values it can have. A lookup that is not surely a late candidate
   in the block (sure clear) may leave the count unchanged, and so may one that comes before
   the block writes a new entry. */
static int late_hold(cpf_model_t *m, cpf_m_ct_t *e, int sure) {
  uint32_t top = 1u << (CPF_M_LATE_TURN - 1);
  uint32_t every = (1u << CPF_M_LATE_TURN) - 1;
  uint32_t turns = e->late_turns;
  uint32_t next = ((turns << 1) & every) | ((turns & top) ? 1u : 0u);
  int recent = e->late_changed != 0 && m->cycle - e->late_changed <= CPF_M_LATE_SETTLE;
  int saturated = e->late_low >= CPF_M_LATE_MAX && !recent;
  if (e->late_high + e->late_pending < CPF_M_LATE_MAX &&
      !(recent && e->late_prev_high >= CPF_M_LATE_MAX))
    return 0;

  if (m->cycle <= e->alloc_until) sure = 0;
  e->late_turns = saturated && sure ? next : (turns | next);
  if (saturated && !(turns & top)) {
    if (sure) {
      cpf_m_event(m, CPF_EV_LATE_HELD, 1);
    } else {
      m->late_held_possible++;
    }
    return 2;
  }
  if (saturated && sure && turns == top) return 0;
  m->late_held_possible++;
  return 1;
}

/* A demand lookup that the block may make, or may resolve to a single entry, where the model
   starts nothing can still be held there. An entry that only the block may hold has a late
   counter and a late-turn count that the model does not know. */
static void late_hold_unsure(cpf_model_t *m, uint32_t cpc, const int *matched, int matches) {
  int unsure = 0;
  int i;

  if (matches == 1) {
    (void)late_hold(m, &m->ct[matched[0]], 0);
    return;
  }
  if (matches >= 2) {
    for (i = 0; i < matches; i++) unsure |= m->ct[matched[i]].uncertain;
    for (i = 0; i < matches && unsure; i++)
      if (late_hold(m, &m->ct[matched[i]], 0) != 0) return;
    return;
  }
  if (m->ct_lost[cpc % (uint32_t)m->ct_sets]) m->late_held_possible++;
}

/* fill snoop */

/* A demand lookup that matches two entries may find one alone in the block when the others
   are entries that it may not hold, and then it may start that entry's chain. The late turn
   is read before the lookup advances it, and the probation count after. */
static void alone_starts(cpf_model_t *m, const uint32_t *data, int offset, const int *matched,
                         int matches) {
  uint32_t top = 1u << (CPF_M_LATE_TURN - 1);
  int i;
  int j;
  for (i = 0; i < matches; i++) {
    const cpf_m_ct_t *e = &m->ct[matched[i]];
    int recent = e->late_changed != 0 && m->cycle - e->late_changed <= CPF_M_LATE_SETTLE;
    int alone = 1;
    for (j = 0; j < matches; j++)
      if (j != i && !ct_maybe_absent(&m->ct[matched[j]])) alone = 0;
    if (!alone || (e->alias && !e->alias_unsure && !alias_recent(m, e))) continue;
    if (e->late_low >= CPF_M_LATE_MAX && !recent && !(e->late_turns & top)) continue;
    /* an entry surely at zero confidence starts only on its probation turn */
    if (e->conf_high == 0 && e->probation != 0) continue;
    m->start_guess = 1;
    chain_start(m, matched[i], cpf_model_extract(data, offset & 63, e->width, e->sign),
                CPF_M_BUDGET, e->conf_high == 0, 1, CPF_REQ_CORR_DEMAND);
    m->start_guess = 0;
  }
}

/* a demand beat whose producer only alternative trees write, under a single PC tag */
static void alt_demand_start(cpf_model_t *m, const uint32_t *data, int offset, int cpc,
                             uint64_t after) {
  int found[2] = {-1, -1};
  int i;
  int k;

  /* The block may hold the entry of either PC tag alone, so each tag's chain is allowed,
     although a lookup that matches both starts nothing. */
  for (i = 0; i < CPF_M_ALT_EDGES && m->alt_edges > 0; i++) {
    const cpf_m_alt_edge_t *a = &m->alt_edge[i];
    if (!a->valid || !a->is_load || a->cpc != (uint32_t)cpc || a->ctx != m->ctx ||
        a->priv != m->priv || a->written + CPF_M_SETTLE < after)
      continue;
    if (found[0] < 0 || m->alt_edge[found[0]].pctag == a->pctag) {
      found[0] = i;
    } else if (found[1] < 0 || m->alt_edge[found[1]].pctag == a->pctag) {
      found[1] = i;
    }
  }
  for (k = 0; k < 2; k++) {
    if (found[k] < 0) continue;
    m->job_unsure = 1;
    alt_chain_start(m, found[k], data, offset & 63, CPF_M_BUDGET, CPF_REQ_CORR_DEMAND);
  }

  /* The block's entry of such a key has a late counter that the model does not follow, so the
     lookup may be held there. */
  if (found[0] >= 0) m->late_held_possible++;
}

static void fill_beat(cpf_model_t *m, const uint32_t *data, uint64_t pline, int demand,
                      int prefetched, int requester, int poison, int source, int offset, int cpc,
                      int asid, int priv) {
  int i;
  int track = -1;
  int matches = 0;
  int found = -1;
  int matched[CPF_M_CT_WAYS];
  int live_demand;
  int track_ambiguous = 0;
  int demand_unsure = 0;

  (void)prefetched;
  (void)requester;
  m->fill_count++;
  cpc &= 0x3FF;
  asid &= 0xFFFF;
  priv &= 3;
  if (poison) cpf_m_event(m, CPF_EV_POISON, 1);

  if (demand && source == FILL_FROM_MEMORY) sample_count(m, (uint32_t)cpc, SAMPLE_L2_MISS);
  if (demand && source == FILL_FROM_L2_PREFETCHED) sample_count(m, (uint32_t)cpc, SAMPLE_L2_PF_HIT);

  for (i = 0; i < CPF_M_MODEL_TRACKER && track < 0; i++) {
    cpf_m_track_t *t = &m->track[i];
    if (t->valid && t->dropped != 0 && m->cycle > t->dropped) t->valid = 0;
    if (!t->valid || t->pline != pline) continue;
    if (m->cycle - t->allocated > cpf_m_tracker_life(m, 1)) {
      t->valid = 0;
      continue;
    }
    if (m->cycle - t->allocated > cpf_m_tracker_life(m, 0)) track_ambiguous = 1;
    track = i;
  }
  if (track >= 0 && m->track[track].unsure) track_ambiguous |= 2;

  /* a friendly trigger that the model is unsure the block captured may be missing */
  if (track >= 0 && m->track[track].hop.friendly && m->track[track].ambiguous)
    track_ambiguous |= 2;

  /* the root lookup runs for every live demand beat, tracker hit or not */
  live_demand = demand && asid == m->asid && priv == m->priv;
  if (live_demand) {
    int set = cpc % m->ct_sets;
    int way;
    for (way = 0; way < CPF_M_CT_WAYS; way++) {
      const cpf_m_ct_t *e = &m->ct[set * CPF_M_CT_WAYS + way];
      if (e->valid && e->is_load && e->cpc == (uint32_t)cpc && e->ctx == m->ctx &&
          e->priv == m->priv) {
        found = set * CPF_M_CT_WAYS + way;
        matched[matches++] = found;
      }
    }
    if (!poison)
      for (i = 0; i < matches; i++) ct_touch(m, matched[i], CPF_M_RECENT_FILL, 1);
  }

  /* The block may hold no entry where the model has a possible one (a track-only hop or a
     trigger that rests on an unsure friendly flag), so the beat continues the entry and also
     takes the demand path, each as a chain that is not required. */
  if (track >= 0 && m->track[track].possible && m->track[track].dropped == 0) {
    cpf_m_track_t entry = m->track[track];
    m->track[track].valid = 0;
    track = -1;
    demand_unsure = 1;
    if (!poison && entry.ctx == m->ctx && entry.priv == m->priv) {
      entry.ambiguous = 1;
      cpf_m_continue(m, data, &entry, 0);
      for (i = 0; i < entry.alts; i++) {
        cpf_m_track_t other = entry;
        other.hop = entry.alt[i];
        cpf_m_continue(m, data, &other, 0);
      }
    }
  }

  /* the demand lookup is counted before the tracker lookup of the same beat */
  if (track >= 0 && matches == 1 && !poison) (void)probation_turn(m, &m->ct[found]);
  if (matches >= 2 && !poison) {
    for (i = 0; i < matches; i++) probation_count(m, &m->ct[matched[i]]);
  }

  if (track >= 0) {
    cpf_m_track_t entry = m->track[track];
    m->track[track].valid = 0;
    if (poison) {
      /* consumed, and counted at the beat */
    } else if (entry.dropped != 0 || entry.ctx != m->ctx || entry.priv != m->priv) {
      cpf_m_event(m, CPF_EV_FLUSHED, 1);
    } else if ((track_ambiguous & 1) && !entry.hop.friendly) {
      const cpf_m_hop_t *hop = &entry.hop;
      if (cpf_m_ct_key_ok(m, hop->index, hop->cpc, hop->pctag)) {
        ct_touch(m, hop->index, CPF_M_RECENT_FILL, 0);
        chain_start(m, hop->index, cpf_model_extract(data, hop->offset, hop->width, hop->sign),
                    hop->budget, 0, 1, CPF_REQ_CORR_HOP);
      } else if (hop->index == CPF_M_ALT_INDEX) {
        cpf_m_continue(m, data, &entry, 0);
      }
    } else {
      m->early_beat_sure = track_ambiguous == 0 && entry.alts == 0;
      cpf_m_continue(m, data, &entry, 1);
      m->early_beat_sure = 0;
      for (i = 0; i < entry.alts; i++) {
        cpf_m_track_t alt = entry;
        alt.hop = entry.alt[i];
        cpf_m_continue(m, data, &alt, 0);
      }
    }
    /* a poisoned beat makes no demand lookup, so it marks nothing */
    if (matches >= 2 && !poison) alias_mark_matched(m, (uint32_t)cpc, matched, matches);

    /* The block may hold no tracker entry for the line and make the demand lookup instead,
       and then its chain is allowed. */
    if (track_ambiguous && live_demand && !poison) {
      if (matches > 0 || set_uncertain(m, (uint32_t)cpc)) m->job_unsure = 1;
      if (matches == 1 && !m->ct[found].alias && m->ct[found].conf_high > 0) {
        cpf_m_ct_t *e = &m->ct[found];
        if (late_hold(m, e, 0) < 2)
          chain_start(m, found, cpf_model_extract(data, offset & 63, e->width, e->sign),
                      CPF_M_BUDGET, 0, 1, CPF_REQ_CORR_DEMAND);
      } else {
        if (matches >= 2) alone_starts(m, data, offset, matched, matches);
        late_hold_unsure(m, (uint32_t)cpc, matched, matches);
      }
      if (matches == 0) alt_demand_start(m, data, offset, cpc, 0);
      if (matches == 1 && marked_alt_after(m, &m->ct[found]) != ~0ull)
        alt_demand_start(m, data, offset, cpc, marked_alt_after(m, &m->ct[found]));
    }
    return;
  }

  if (!demand) return;
  if (!live_demand) {
    if (!poison) cpf_m_event(m, CPF_EV_CONTEXT, 1);
    return;
  }
  if (poison) return;
  if (matches == 0) {
    /* the block may hold an entry of this set that the model replaced */
    if (set_uncertain(m, (uint32_t)cpc)) m->job_unsure = 1;
    late_hold_unsure(m, (uint32_t)cpc, matched, 0);
    alt_demand_start(m, data, offset, cpc, 0);
    return;
  }
  if (matches >= 2) {
    cpf_m_event(m, CPF_EV_ALIAS, 1);
    for (i = 0; i < matches; i++)
      if (m->ct[matched[i]].uncertain) m->job_unsure = 1;
    alone_starts(m, data, offset, matched, matches);
    late_hold_unsure(m, (uint32_t)cpc, matched, matches);
    alias_mark_matched(m, (uint32_t)cpc, matched, matches);
    return;
  }

  {
    cpf_m_ct_t *e = &m->ct[found];
    uint64_t value = cpf_model_extract(data, offset & 63, e->width, e->sign);

    /* the block may hold an entry of the cPC from another tree in place of an unsure one */
    if (e->uncertain && !e->alias) alt_demand_start(m, data, offset, cpc, 1);
    int recent = m->cycle - e->conf_changed < CPF_M_SETTLE;
    int high = e->conf_high;
    int turn = probation_turn(m, e);
    int held;
    if (e->alias) {
      cpf_m_event(m, CPF_EV_ALIAS, 1);
      if (alias_recent(m, e) || e->alias_unsure) {
        m->start_guess = 1;
        chain_start(m, found, value, CPF_M_BUDGET, 0, 1, CPF_REQ_CORR_DEMAND);
        m->start_guess = 0;
      }

      /* The block may hold no such entry and one of the key from another tree, unmarked when
         that tree wrote it after the last sure mark. */
      if (marked_alt_after(m, e) != ~0ull) alt_demand_start(m, data, offset, cpc, marked_alt_after(m, e));
      return;
    }
    if (e->conf_low == 0 && high > 0) e->probation_unsure = 1;
    if (e->conf == 0) {
      if (turn) {
        held = late_hold(m, e, !e->probation_unsure && !demand_unsure);
        if (held < 2)
          chain_start(m, found, value, CPF_M_BUDGET, 1, recent || held || demand_unsure,
                      CPF_REQ_CORR_DEMAND);
      } else {
        cpf_m_event(m, CPF_EV_ZERO_CONFIDENCE, 1);
        held = 0;
        if (e->probation_unsure || (recent && e->conf_prev != 0) || high > 0 || e->conf_guess)
          held = late_hold(m, e, 0);
        if (e->probation_unsure && held < 2) {
          m->start_guess = 1;
          chain_start(m, found, value, CPF_M_BUDGET, 1, 1, CPF_REQ_CORR_DEMAND);
          m->start_guess = 0;
        }
      }
      if (held == 2) return;
      if ((recent && e->conf_prev != 0) || high > 0 || conf_raised_possible(m, e)) {
        chain_start(m, found, value, CPF_M_BUDGET, 0, 1, CPF_REQ_CORR_DEMAND);
      } else if (e->conf_guess) {
        m->start_guess = 1;
        chain_start(m, found, value, CPF_M_BUDGET, 0, 1, CPF_REQ_CORR_DEMAND);
        m->start_guess = 0;
      }
      return;
    }
    held = late_hold(m, e, e->conf_low > 0 && !demand_unsure);
    if (held < 2)
      chain_start(m, found, value, CPF_M_BUDGET, 0,
                  (recent && e->conf_prev == 0) || e->conf_low == 0 || held || demand_unsure,
                  CPF_REQ_CORR_DEMAND);
    if (held < 2 && e->conf_low == 0) {
      m->start_guess = 1;
      chain_start(m, found, value, CPF_M_BUDGET, 1, 1, CPF_REQ_CORR_DEMAND);
      m->start_guess = 0;
    }
  }
}

/* A beat that may start chains forms one extractor job, and only a job that finds two earlier
   jobs unfinished in the line buffers can be dropped (EV_TRIGGER_BUSY). */
void cpf_model_fill(cpf_model_t *m, const uint32_t *data, uint64_t pline, int demand,
                    int prefetched, int requester, int poison, int source, int offset, int cpc,
                    int asid, int priv) {
  uint64_t starts;
  cpf_m_context_settle(m);
  starts = m->model_event[CPF_EV_CHAIN_START];
  m->job_unsure = 0;
  m->early_beat = 1;
  m->early_beat_sure = 0;
  fill_beat(m, data, pline, demand, prefetched, requester, poison, source, offset, cpc, asid,
            priv);
  m->early_beat = 0;
  if (m->model_event[CPF_EV_CHAIN_START] == starts && !m->job_unsure) return;
  if (m->job_beats >= 2) m->job_drops_possible++;
  m->job_beats++;
}

/* feedback and pressure */

void cpf_model_feedback(cpf_model_t *m, int level, int kind, int requester, int load_id) {
  requester &= 7;
  if (requester >= CPF_REQ_COUNT) return;
  if (level == 0 && requester == CPF_REQ_CORR_FRIENDLY)
    cpf_m_early_event(m, load_id & CPF_M_LOAD_ID_MASK, kind != 0);
  if (kind != 0) return;
  if (requester == CPF_REQ_STRIDE)
    m->load_change[load_id & (CPF_M_LOADS - 1)] += CPF_M_LOAD_USE_CREDIT;
  /* a used event before a sure rise reaches the arbiter is not counted by the block */
  if (m->accuracy_used[requester] < CPF_M_USED_MAX && !cpf_m_rise_pending(m, requester))
    m->accuracy_used[requester]++;
  if (m->accuracy_used_high[requester] < CPF_M_USED_MAX) m->accuracy_used_high[requester]++;

  /* the block counts the used events after a rise that the model has not seen yet */
  if (m->accuracy_class[requester] == CLASS_LOW && m->shadow_rise[requester] &&
      m->rise_used[requester] < CPF_M_USED_MAX)
    m->rise_used[requester]++;
}

void cpf_model_pressure(cpf_model_t *m, int pressure) { m->pressure = pressure & 3; }

/* An entry allocated for a request accepted at edge a matches beats up to edge a + L, where
   L depends on the phase of the age timer. */
uint64_t cpf_m_tracker_life(const cpf_model_t *m, int longest) {
  uint64_t ticks = CPF_M_FIELD(m->regs.tracker, CPF_TRACKER_AGE) / CPF_M_TRACKER_TICK;
  return CPF_M_TRACKER_TICK * ticks + (longest ? CPF_M_TRACKER_TICK : 1);
}

int cpf_model_tracker_live(const cpf_model_t *model, uint64_t pline) {
  int i;
  for (i = 0; i < CPF_M_MODEL_TRACKER; i++) {
    const cpf_m_track_t *t = &model->track[i];
    if (t->valid && t->dropped == 0 && t->pline == pline &&
        model->cycle - t->allocated <= cpf_m_tracker_life(model, 1))
      return 1;
  }
  return 0;
}
