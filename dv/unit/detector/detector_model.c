#include <stdio.h>
#include <string.h>

enum { OP_NONE = 0, OP_OTHER = 1, OP_LOAD = 2, OP_FP_LOAD = 3, OP_ADD = 4, OP_XOR = 11 };
enum { OPERAND_IMM = 0, OPERAND_CHAIN = 1, OPERAND_PREDICTED = 2 };
enum { REC_INSN = 0 };
enum { LEVEL_L1 = 0 };

#ifdef __cplusplus
extern "C" {
#endif

#define TREE_WINDOW 128
#define FIFO_DEPTH 64
#define MAX_NODES 32
#define MAX_EDGES 64

typedef struct {
  int op, imm_form, word_form, width, sign;
  int rd, rs1, rs2, imm, cpc, pctag, target, friendly, level;
} record_t;

typedef struct {
  int key_cpc, key_pctag, key_ctx, key_priv;
  int is_load, p_width, p_sign, p_friendly, p_level;
  int s_cpc, s_pctag, s_op, s_word, s_operand, s_chain_second, s_imm, s_sp, s_width, s_sign,
      s_target;
  int sp_valid, sp_cpc, sp_pctag, sp_reg, sp_ctx;
} edge_t;

typedef struct {
  record_t rec;
  int parent;
  int operand, chain_second, imm;
  int target;
} node_t;

static int commit_width;
static int node_entries;
static int enable = 1;
static int errors;

// tree state, busy from the open until the outcome is reported
static int busy;
static int window_open;
static int window_count;
static int abort_pending;
static int killed;
static int opened_this_cycle;
static int tree_ctx, tree_priv;
static record_t root;
static record_t recs[TREE_WINDOW];
static int nrec;
static int drops;
static edge_t got[MAX_EDGES];
static int ngot;
static int expect_use, expect_use_index;

// totals
static long trees_opened, trees_recorded, trees_aborted, trees_full, trees_dropped;
static long busy_expected, busy_seen, drops_seen, edges_seen, edge_events;

static int sp_hash(int cpc, int pctag, int reg, int ctx) {
  return (cpc ^ (cpc >> 3) ^ (cpc >> 6) ^ pctag ^ reg ^ ctx) & 7;
}

static void fail(const char *what) {
  errors++;
  if (errors <= 20) {
    printf("model: mismatch: %s\n", what);
  }
}

void model_init(int width, int nodes) {
  commit_width = width;
  node_entries = nodes;
  enable = 1;
  errors = 0;
  busy = window_open = killed = opened_this_cycle = 0;
  expect_use = 0;
  trees_opened = trees_recorded = trees_aborted = trees_full = trees_dropped = 0;
  busy_expected = busy_seen = drops_seen = edges_seen = edge_events = 0;
}

void model_set_enable(int value) { enable = value; }

int model_busy(void) { return busy; }

// build the tree from the accepted records in program order
static int build_tree(int accepted, edge_t *exp, int *nexp, int *full) {
  node_t nodes[MAX_NODES];
  int map[32];
  int count = 1;
  int marked[MAX_NODES];
  int ancestors[MAX_NODES][MAX_NODES];

  memset(marked, 0, sizeof(marked));
  memset(ancestors, 0, sizeof(ancestors));
  for (int r = 0; r < 32; r++) map[r] = -1;
  nodes[0].rec = root;
  nodes[0].parent = -1;
  nodes[0].target = 0;
  if (root.rd != 0) map[root.rd] = 0;
  *full = (count == node_entries);

  for (int i = 0; i < accepted && !*full; i++) {
    const record_t *r = &recs[i];
    int is_load = (r->op == OP_LOAD) || (r->op == OP_FP_LOAD);
    int is_alu = (r->op >= OP_ADD) && (r->op <= OP_XOR);
    int a = map[r->rs1];
    int b = (is_alu && !r->imm_form) ? map[r->rs2] : -1;
    int made = 0;
    node_t n;

    if (r->rs1 == 0) a = -1;
    if (r->rs2 == 0) b = -1;
    memset(&n, 0, sizeof(n));
    n.rec = *r;
    if ((is_load || is_alu) && (a >= 0 || b >= 0)) {
      if (a >= 0 && b >= 0) {
        if (a == b) {
          made = 1;
          n.parent = a;
          n.operand = OPERAND_CHAIN;
        }
      } else if (is_load || r->imm_form) {
        if (a >= 0) {
          made = 1;
          n.parent = a;
          n.operand = OPERAND_IMM;
          n.imm = r->imm;
        }
      } else if (a >= 0) {
        made = 1;
        n.parent = a;
        n.operand = (r->rs2 == 0) ? OPERAND_IMM : OPERAND_PREDICTED;
        n.imm = (r->rs2 == 0) ? 0 : r->rs2;
      } else {
        made = 1;
        n.parent = b;
        n.chain_second = 1;
        n.operand = (r->rs1 == 0) ? OPERAND_IMM : OPERAND_PREDICTED;
        n.imm = (r->rs1 == 0) ? 0 : r->rs1;
      }
    }
    if (made) {
      n.target = is_load && r->target;
      nodes[count] = n;
      for (int k = 0; k < MAX_NODES; k++) ancestors[count][k] = ancestors[n.parent][k];
      ancestors[count][n.parent] = 1;
      if (r->rd != 0) map[r->rd] = count;
      count++;
      if (count == node_entries) *full = 1;
    } else if (r->rd != 0) {
      map[r->rd] = -1;
    }
  }

  for (int t = 1; t < count; t++) {
    if (nodes[t].target) {
      marked[t] = 1;
      for (int k = 0; k < count; k++) {
        if (ancestors[t][k]) marked[k] = 1;
      }
    }
  }

  *nexp = 0;
  for (int c = 1; c < count; c++) {
    const node_t *child = &nodes[c];
    const node_t *parent;
    edge_t *e;

    if (!marked[c]) continue;
    parent = &nodes[child->parent];
    e = &exp[(*nexp)++];
    memset(e, 0, sizeof(*e));
    e->key_cpc = parent->rec.cpc;
    e->key_pctag = parent->rec.pctag;
    e->key_ctx = tree_ctx;
    e->key_priv = tree_priv;
    e->is_load = (parent->rec.op == OP_LOAD);
    e->p_width = parent->rec.width;
    e->p_sign = parent->rec.sign;
    e->p_friendly = parent->rec.friendly;
    e->p_level = parent->rec.level;
    e->s_cpc = child->rec.cpc;
    e->s_pctag = child->rec.pctag;
    e->s_op = child->rec.op;
    e->s_word = child->rec.word_form;
    e->s_operand = child->operand;
    e->s_chain_second = child->chain_second;
    e->s_imm = (child->operand == OPERAND_IMM) ? child->imm : 0;
    e->s_width = child->rec.width;
    e->s_sign = child->rec.sign;
    e->s_target = child->target;
    e->sp_valid = (child->operand == OPERAND_PREDICTED);
    if (e->sp_valid) {
      e->sp_cpc = child->rec.cpc;
      e->sp_pctag = child->rec.pctag;
      e->sp_reg = child->imm;
      e->sp_ctx = tree_ctx;
      e->s_sp = sp_hash(e->sp_cpc, e->sp_pctag, e->sp_reg, e->sp_ctx);
    }
  }
  return count;
}

static void finish_tree(int aborted) {
  edge_t exp[MAX_EDGES];
  int nexp = 0;
  int full = 0;
  int expect_abort;
  char text[200];

  busy = 0;
  window_open = 0;
  if (killed) {
    if (!aborted) fail("tree recorded after its context tag was invalidated");
    trees_aborted++;
    return;
  }

  if (drops > nrec) fail("more records dropped than the window held");
  if (drops > 0 && nrec - drops < FIFO_DEPTH) {
    snprintf(text, sizeof(text), "drop with only %d records accepted", nrec - drops);
    fail(text);
  }
  build_tree(nrec - drops, exp, &nexp, &full);
  expect_abort = abort_pending && drops == 0 && !full;
  if (aborted != expect_abort) {
    snprintf(text, sizeof(text), "tree outcome %s, expected %s (drops %d, full %d)",
             aborted ? "abort" : "recorded", expect_abort ? "abort" : "recorded", drops, full);
    fail(text);
  }
  if (aborted) {
    trees_aborted++;
    if (ngot != 0) fail("edges written for an aborted tree");
    return;
  }
  trees_recorded++;
  if (full) trees_full++;
  if (drops) trees_dropped++;
  if (ngot != nexp) {
    snprintf(text, sizeof(text), "tree wrote %d edges, expected %d", ngot, nexp);
    fail(text);
    return;
  }
  for (int i = 0; i < nexp; i++) {
    if (memcmp(&got[i], &exp[i], sizeof(edge_t)) != 0) {
      const edge_t *g = &got[i];
      const edge_t *x = &exp[i];
      snprintf(text, sizeof(text),
               "edge %d: got %03x->%03x op %d operand %d second %d imm %d sp %d/%d tgt %d, "
               "expected %03x->%03x op %d operand %d second %d imm %d sp %d/%d tgt %d",
               i, g->key_cpc, g->s_cpc, g->s_op, g->s_operand, g->s_chain_second, g->s_imm,
               g->sp_valid, g->s_sp, g->s_target, x->key_cpc, x->s_cpc, x->s_op, x->s_operand,
               x->s_chain_second, x->s_imm, x->sp_valid, x->s_sp, x->s_target);
      fail(text);
    }
  }
}

void model_outputs(int use_valid, int use_index, int edge_valid, int key_cpc, int key_pctag,
                   int key_ctx, int key_priv, int is_load, int p_width, int p_sign,
                   int p_friendly, int p_level, int s_cpc, int s_pctag, int s_op, int s_word,
                   int s_operand, int s_chain_second, int s_imm, int s_sp, int s_width,
                   int s_sign, int s_target, int sp_valid, int sp_cpc, int sp_pctag, int sp_reg,
                   int sp_ctx, int ev_drop, int ev_abort, int ev_busy, int ev_recorded,
                   int ev_edge, int ev_other) {
  if (expect_use) {
    if (!use_valid || use_index != expect_use_index) fail("candidate use missing or wrong index");
  } else if (use_valid) {
    fail("candidate use without an open");
  }
  expect_use = 0;

  if (edge_valid) {
    edges_seen++;
    if (!busy) {
      fail("edge written with no tree");
    } else if (!killed && ngot < MAX_EDGES) {
      edge_t *e = &got[ngot++];
      memset(e, 0, sizeof(*e));
      e->key_cpc = key_cpc;
      e->key_pctag = key_pctag;
      e->key_ctx = key_ctx;
      e->key_priv = key_priv;
      e->is_load = is_load;
      e->p_width = p_width;
      e->p_sign = p_sign;
      e->p_friendly = p_friendly;
      e->p_level = p_level;
      e->s_cpc = s_cpc;
      e->s_pctag = s_pctag;
      e->s_op = s_op;
      e->s_word = s_word;
      e->s_operand = s_operand;
      e->s_chain_second = s_chain_second;
      e->s_imm = s_imm;
      e->s_sp = s_sp;
      e->s_width = s_width;
      e->s_sign = s_sign;
      e->s_target = s_target;
      e->sp_valid = sp_valid;
      if (sp_valid) {
        e->sp_cpc = sp_cpc;
        e->sp_pctag = sp_pctag;
        e->sp_reg = sp_reg;
        e->sp_ctx = sp_ctx;
      }
    }
  } else if (sp_valid) {
    fail("source predictor allocation without an edge");
  }

  if (ev_other) fail("event of a code the detector does not own");
  busy_seen += ev_busy;
  edge_events += ev_edge;
  if (ev_drop) {
    drops_seen += ev_drop;
    if (!busy) fail("record dropped with no tree");
    drops += ev_drop;
  }
  if (ev_abort + ev_recorded > 1) fail("two tree outcomes in one cycle");
  if (ev_abort || ev_recorded) {
    if (!busy) {
      fail("tree outcome with no tree");
    } else {
      finish_tree(ev_abort);
    }
  }
}

void model_lane(int valid, int kind, int op, int imm_form, int word_form, int width, int sign,
                int rd_write, int rs1_used, int rs2_used, int rd, int rs1, int rs2, int imm,
                int cpc, int pctag, int ctx, int priv, int cand_hit, int cand_idx, int producer,
                int friendly, int target, int level) {
  int trigger;
  record_t r;

  if (!valid) return;
  trigger = (kind == REC_INSN) && producer && (op == OP_LOAD);
  memset(&r, 0, sizeof(r));
  r.op = op;
  r.imm_form = imm_form;
  r.word_form = word_form;
  r.width = width;
  r.sign = sign;
  r.rd = rd_write ? rd : 0;
  r.rs1 = rs1_used ? rs1 : 0;
  r.rs2 = rs2_used ? rs2 : 0;
  r.imm = imm;
  r.cpc = cpc;
  r.pctag = pctag;
  r.target = target;
  r.friendly = cand_hit && friendly;
  r.level = cand_hit ? level : LEVEL_L1;

  if (!busy) {
    if (trigger && enable) {
      busy = 1;
      window_open = 1;
      window_count = 0;
      abort_pending = 0;
      killed = 0;
      nrec = 0;
      drops = 0;
      ngot = 0;
      tree_ctx = ctx;
      tree_priv = priv;
      root = r;
      root.friendly = friendly;
      root.level = level;
      expect_use = 1;
      expect_use_index = cand_idx;
      opened_this_cycle = 1;
      trees_opened++;
    }
    return;
  }

  if (trigger) busy_expected++;
  if (!window_open) return;
  if (kind != REC_INSN || ctx != tree_ctx || priv != tree_priv) {
    abort_pending = 1;
    window_open = 0;
    return;
  }
  window_count++;
  if (op != OP_NONE || rd_write) recs[nrec++] = r;
  if (window_count == TREE_WINDOW - 1) window_open = 0;
}

void model_cycle_end(int invalidate, int invalidate_ctx) {
  if (busy && !opened_this_cycle && invalidate && invalidate_ctx == tree_ctx) {
    killed = 1;
    window_open = 0;
  }
  opened_this_cycle = 0;
}

long model_stat(int which) {
  switch (which) {
    case 0: return trees_opened;
    case 1: return trees_recorded;
    case 2: return trees_aborted;
    case 3: return drops_seen;
    case 4: return trees_full;
    case 5: return edges_seen;
    case 6: return trees_dropped;
    default: return 0;
  }
}

int model_finish(void) {
  char text[160];

  if (busy) fail("tree still open at the end of the test");
  if (expect_use) fail("candidate use still expected at the end of the test");
  if (busy_expected != busy_seen) {
    snprintf(text, sizeof(text), "busy triggers counted %ld, expected %ld", busy_seen,
             busy_expected);
    fail(text);
  }
  if (edge_events != edges_seen) {
    snprintf(text, sizeof(text), "edge events %ld, edges written %ld", edge_events, edges_seen);
    fail(text);
  }
  return errors;
}

#ifdef __cplusplus
}
#endif
