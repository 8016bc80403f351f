#include <stdio.h>
#include <string.h>

#include "cpf_model_state.h"
#include "cpf_regs.h"

typedef struct {
  int passed;
  int failed;
} tally_t;

static void check(tally_t *tally, int ok, const char *what, unsigned long long seen,
                  unsigned long long expected) {
  if (ok) {
    tally->passed++;
  } else {
    tally->failed++;
    printf("model_selftest: FAIL %s: seen 0x%llx, expected 0x%llx\n", what, seen, expected);
  }
}

static void expect(tally_t *tally, const char *what, unsigned long long seen,
                   unsigned long long expected) {
  check(tally, seen == expected, what, seen, expected);
}

#define EXPECT(tally, what, seen, expected) \
  expect((tally), (what), (unsigned long long)(seen), (unsigned long long)(expected))

static void test_hashes(tally_t *t) {
  /* 0x80001234: pc[10:1] 0x11A, pc[20:11] 0x002, pc[40:31] 0x001 */
  EXPECT(t, "cpc of 0x80001234", cpf_model_cpc(0x80001234ull), 0x119);
  /* pc[6:1] 0x1A, pc[12:7] 0x24, pc[36:31] 0x01 */
  EXPECT(t, "pctag of 0x80001234", cpf_model_pctag(0x80001234ull), 0x3F);
  /* four full fields cancel, leaving pc[47:41] */
  EXPECT(t, "cpc of all ones", cpf_model_cpc(0xFFFFFFFFFFFFFFFEull), 0x07F);
  /* seven full fields leave 0x3F, then 0x1F from pc[47:43] */
  EXPECT(t, "pctag of all ones", cpf_model_pctag(0xFFFFFFFFFFFFFFFEull), 0x20);
  EXPECT(t, "cpc ignores bit 0 and bits above 47", cpf_model_cpc(0xFFFF000000000001ull), 0);
  /* 0x789A ^ 0x3456 ^ (0x12 << 6) ^ 5 */
  EXPECT(t, "filter hash", cpf_model_filter_hash(0x123456789Aull, 5), 0x4849);
  EXPECT(t, "filter hash ignores VL above 41", cpf_model_filter_hash(0xFC0000000000ull, 0), 0);
}

static void test_address_rules(tally_t *t) {
  EXPECT(t, "canonical top of lower half", cpf_model_canonical(0x00007FFFFFFFFFFFull), 1);
  EXPECT(t, "non-canonical bit 47", cpf_model_canonical(0x0000800000000000ull), 0);
  EXPECT(t, "canonical bottom of upper half", cpf_model_canonical(0xFFFF800000000000ull), 1);
  EXPECT(t, "non-canonical upper", cpf_model_canonical(0xFFFF7FFFFFFFFFFFull), 0);
  EXPECT(t, "non-canonical bit 63 only", cpf_model_canonical(0x8000000000000000ull), 0);
  EXPECT(t, "first page", cpf_model_first_page(0xFFF), 1);
  EXPECT(t, "second page", cpf_model_first_page(0x1000), 0);
  EXPECT(t, "upper half not first page", cpf_model_first_page(0xFFFFFFFFFFFFF000ull), 0);
}

static void test_alu(tally_t *t) {
  EXPECT(t, "add", cpf_model_alu(CPF_OP_ADD, 0, 5, 7), 12);
  EXPECT(t, "add wraps", cpf_model_alu(CPF_OP_ADD, 0, ~0ull, 2), 1);
  EXPECT(t, "addw sign", cpf_model_alu(CPF_OP_ADD, 1, 0x7FFFFFFF, 1), 0xFFFFFFFF80000000ull);
  EXPECT(t, "addw drops high", cpf_model_alu(CPF_OP_ADD, 1, 0x1234500000001ull, 1), 2);
  EXPECT(t, "sub", cpf_model_alu(CPF_OP_SUB, 0, 3, 5), 0xFFFFFFFFFFFFFFFEull);
  EXPECT(t, "subw", cpf_model_alu(CPF_OP_SUB, 1, 0x100000000ull, 1), ~0ull);
  EXPECT(t, "subw positive", cpf_model_alu(CPF_OP_SUB, 1, 0x100000005ull, 3), 2);
  EXPECT(t, "sll", cpf_model_alu(CPF_OP_SLL, 0, 1, 63), 0x8000000000000000ull);
  EXPECT(t, "sll six-bit amount", cpf_model_alu(CPF_OP_SLL, 0, 1, 67), 8);
  EXPECT(t, "sllw sign", cpf_model_alu(CPF_OP_SLL, 1, 1, 31), 0xFFFFFFFF80000000ull);
  EXPECT(t, "sllw five-bit amount", cpf_model_alu(CPF_OP_SLL, 1, 1, 33), 2);
  EXPECT(t, "srl", cpf_model_alu(CPF_OP_SRL, 0, 0x8000000000000000ull, 63), 1);
  EXPECT(t, "srlw low word", cpf_model_alu(CPF_OP_SRL, 1, 0xFFFFFFFF80000000ull, 31), 1);
  EXPECT(t, "srlw by zero sign-extends", cpf_model_alu(CPF_OP_SRL, 1, 0x80000000ull, 0),
         0xFFFFFFFF80000000ull);
  EXPECT(t, "srlw ignores high word", cpf_model_alu(CPF_OP_SRL, 1, 0xF00000010ull, 4), 1);
  EXPECT(t, "sra", cpf_model_alu(CPF_OP_SRA, 0, 0x8000000000000000ull, 4), 0xF800000000000000ull);
  EXPECT(t, "sra positive", cpf_model_alu(CPF_OP_SRA, 0, 0x4000000000000000ull, 4),
         0x0400000000000000ull);
  EXPECT(t, "sraw", cpf_model_alu(CPF_OP_SRA, 1, 0xF0000000ull, 4), 0xFFFFFFFFFF000000ull);
  EXPECT(t, "sraw five-bit amount", cpf_model_alu(CPF_OP_SRA, 1, 0x70000000ull, 36), 0x07000000);
  EXPECT(t, "and", cpf_model_alu(CPF_OP_AND, 0, 0xF0F0, 0xFF00), 0xF000);
  EXPECT(t, "or", cpf_model_alu(CPF_OP_OR, 0, 0xF0F0, 0xFF00), 0xFFF0);
  EXPECT(t, "xor", cpf_model_alu(CPF_OP_XOR, 0, 0xF0F0, 0xFF00), 0x0FF0);
  EXPECT(t, "load address add", cpf_model_alu(CPF_OP_LOAD, 0, 0x80002000ull, 0xFFFFFFFFFFFFFFF8ull),
         0x80001FF8ull);
}

static void test_decode(tally_t *t) {
  cpf_model_decode_t d;

  cpf_model_decode(0xFFF30293u, &d); /* addi x5, x6, -1 */
  EXPECT(t, "addi class", d.op, CPF_OP_ADD);
  EXPECT(t, "addi immediate form", d.imm_form, 1);
  EXPECT(t, "addi immediate", d.imm, 0xFFF);
  cpf_model_decode(0x0085B503u, &d); /* ld x10, 8(x11) */
  EXPECT(t, "ld class", d.op, CPF_OP_LOAD);
  EXPECT(t, "ld width", d.width, 3);
  EXPECT(t, "ld offset", d.imm, 8);
  cpf_model_decode(0x0005C503u, &d); /* lbu x10, 0(x11) */
  EXPECT(t, "lbu width", d.width, 0);
  EXPECT(t, "lbu unsigned", d.sign, 0);
  cpf_model_decode(0x0005E503u, &d); /* lwu x10, 0(x11) */
  EXPECT(t, "lwu width", d.width, 2);
  EXPECT(t, "lwu unsigned", d.sign, 0);
  cpf_model_decode(0x4030D093u, &d); /* srai x1, x1, 3 */
  EXPECT(t, "srai class", d.op, CPF_OP_SRA);
  EXPECT(t, "srai amount", d.imm, 3);
  cpf_model_decode(0x4020D0BBu, &d); /* sraw x1, x1, x2 */
  EXPECT(t, "sraw class", d.op, CPF_OP_SRA);
  EXPECT(t, "sraw word form", d.word_form, 1);
  cpf_model_decode(0x0020809Bu, &d); /* addiw x1, x1, 2 */
  EXPECT(t, "addiw word form", d.word_form && d.imm_form && d.op == CPF_OP_ADD, 1);
  cpf_model_decode(0x022080B3u, &d); /* mul x1, x1, x2 */
  EXPECT(t, "mul is another writer", d.op, CPF_OP_OTHER);
  cpf_model_decode(0x0020A0B3u, &d); /* slt x1, x1, x2 */
  EXPECT(t, "slt is another writer", d.op, CPF_OP_OTHER);
  cpf_model_decode(0x0085B507u, &d); /* fld f10, 8(x11) */
  EXPECT(t, "fld class", d.op, CPF_OP_FP_LOAD);
  EXPECT(t, "fld writes no integer register", d.writes_rd, 0);
  cpf_model_decode(0x00A5B423u, &d); /* sd x10, 8(x11) */
  EXPECT(t, "sd has no destination", d.op, CPF_OP_NONE);
  cpf_model_decode(0x0000006Fu, &d); /* jal x0, 0 */
  EXPECT(t, "jal x0 has no destination", d.op, CPF_OP_NONE);
  cpf_model_decode(0x000000EFu, &d); /* jal x1, 0 */
  EXPECT(t, "jal x1 is another writer", d.op, CPF_OP_OTHER);
}

static void test_extract(tally_t *t) {
  uint32_t line[16];
  int i;
  for (i = 0; i < 16; i++)
    line[i] = (uint32_t)(4 * i) | (uint32_t)(4 * i + 1) << 8 | (uint32_t)(4 * i + 2) << 16 |
              (uint32_t)(4 * i + 3) << 24;
  EXPECT(t, "doubleword at 8", cpf_model_extract(line, 8, 3, 1), 0x0F0E0D0C0B0A0908ull);
  EXPECT(t, "word at 4", cpf_model_extract(line, 4, 2, 1), 0x07060504);
  line[1] = 0x00800000; /* byte 6 is 0x80 */
  EXPECT(t, "signed byte", cpf_model_extract(line, 6, 0, 1), 0xFFFFFFFFFFFFFF80ull);
  EXPECT(t, "unsigned byte", cpf_model_extract(line, 6, 0, 0), 0x80);
  EXPECT(t, "signed half", cpf_model_extract(line, 5, 1, 1), 0xFFFFFFFFFFFF8000ull);
}

static void test_budget_and_arbiter(tally_t *t) {
  EXPECT(t, "fork of 13", cpf_model_fork_budget(13), 6);
  EXPECT(t, "fork of 2", cpf_model_fork_budget(2), 1);
  EXPECT(t, "no fork of 1", cpf_model_fork_budget(1), 0);
  EXPECT(t, "pressure 0 low samples", cpf_model_action(0, CLASS_LOW), ACTION_SAMPLE);
  EXPECT(t, "pressure 1 mid issues", cpf_model_action(1, CLASS_MID), ACTION_ISSUE);
  EXPECT(t, "pressure 1 low samples at L2", cpf_model_action(1, CLASS_LOW), ACTION_SAMPLE_DEMOTE);
  EXPECT(t, "pressure 2 mid demotes", cpf_model_action(2, CLASS_MID), ACTION_DEMOTE);
  EXPECT(t, "pressure 2 low drops", cpf_model_action(2, CLASS_LOW), ACTION_DROP);
  EXPECT(t, "pressure 3 high demotes", cpf_model_action(3, CLASS_HIGH), ACTION_DEMOTE);
  EXPECT(t, "pressure 3 mid drops", cpf_model_action(3, CLASS_MID), ACTION_DROP);
}

static uint64_t cycle_of(cpf_model_t *m) { return m->cycle; }

static void step(cpf_model_t *m) {
  cpf_model_cycle(m, cycle_of(m) + 1);
  cpf_model_port_state(m, 0, 0, 0);
}

static void test_registers(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  step(m);
  EXPECT(t, "ID", cpf_model_register(m, CPF_REG_ID), CPF_ID_VALUE);
  EXPECT(t, "CTRL reset", cpf_model_register(m, CPF_REG_CTRL), 0x1F);
  EXPECT(t, "ARBITER reset", cpf_model_register(m, CPF_REG_ARBITER), 0x00409A57);
  EXPECT(t, "WIN0 LIMIT_HI reset", cpf_model_register(m, CPF_REG_WIN_LIMIT_HI(0)), 0x80000FFF);
  EXPECT(t, "write to ID errors", cpf_model_apb(m, 1, CPF_REG_ID, 0, 0, 1), 0);
  EXPECT(t, "write to ID without error mismatches", cpf_model_apb(m, 1, CPF_REG_ID, 0, 0, 0), 1);
  EXPECT(t, "unaligned offset errors", cpf_model_apb(m, 0, 0x006, 0, 0, 1), 0);
  EXPECT(t, "unmapped offset errors", cpf_model_apb(m, 0, 0x030, 0, 0, 1), 0);
  EXPECT(t, "counter clear reads zero", cpf_model_apb(m, 0, CPF_REG_COUNTER_CLEAR, 0, 0, 0), 0);
  cpf_model_apb(m, 1, CPF_REG_THETA, 0xFFFFFFFFu, 0, 0);
  EXPECT(t, "THETA keeps its fields", cpf_model_register(m, CPF_REG_THETA), 0x00FF3F3F);

  /* windows: base and limit pages both included */
  EXPECT(t, "window 0 covers everything", cpf_model_window_ok(m, 0xFFFFFFFFFFFull), 1);
  cpf_model_apb(m, 1, CPF_REG_WIN_LIMIT_HI(0), 0x00000FFF, 0, 0);
  cpf_model_apb(m, 1, CPF_REG_WIN_BASE_LO(1), 0x100, 0, 0);
  cpf_model_apb(m, 1, CPF_REG_WIN_LIMIT_LO(1), 0x1FF, 0, 0);
  cpf_model_apb(m, 1, CPF_REG_WIN_LIMIT_HI(1), 0x80000000u, 0, 0);
  EXPECT(t, "window base included", cpf_model_window_ok(m, 0x100), 1);
  EXPECT(t, "window limit included", cpf_model_window_ok(m, 0x1FF), 1);
  EXPECT(t, "window below base", cpf_model_window_ok(m, 0xFF), 0);
  EXPECT(t, "window above limit", cpf_model_window_ok(m, 0x200), 0);
  cpf_model_apb(m, 1, CPF_REG_WIN_BASE_HI(2), 0x1, 0, 0);
  cpf_model_apb(m, 1, CPF_REG_WIN_LIMIT_HI(2), 0x80000001u, 0, 0);
  cpf_model_apb(m, 1, CPF_REG_WIN_LIMIT_LO(2), 0x0, 0, 0);
  EXPECT(t, "window high page bits", cpf_model_window_ok(m, 0x100000000ull), 1);
  EXPECT(t, "window high page bits below", cpf_model_window_ok(m, 0xFFFFFFFFull), 0);
  cpf_model_destroy(m);
}

/* a self-feeding list walk: ld a0, 8(a0) at one PC is both producer and target */
#define WALK_PC 0x80001234ull
#define WALK_LD 0x00853503u /* ld x10, 8(x10) */
#define WALK_CPC 0x119

static void fill_line(uint32_t *line, int offset, uint64_t value) {
  memset(line, 0, 64);
  line[offset / 4] = (uint32_t)value;
  line[offset / 4 + 1] = (uint32_t)(value >> 32);
}

static cpf_model_t *walk_model(void) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  int i;
  uint64_t node = 0x80010000ull;

  step(m);
  cpf_model_apb(m, 1, CPF_REG_EPOCH, (4u << CPF_EPOCH_USE_COUNT_SHIFT) | 4u, 0, 0);
  for (i = 0; i < 4; i++) cpf_model_demand(m, WALK_CPC, node + 64 * (uint64_t)i, 1);
  step(m);

  /* selection scans the sixteen sample entries, one a cycle */
  for (i = 0; i < 18; i++) step(m);

  /* the first load opens the tree, the next fifteen are its chain of children */
  for (i = 0; i < 16; i++) {
    cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, node + 0x100, node + 8, 3, 0);
    node += 0x100;
    step(m);
  }
  for (i = 0; i < 2 * CPF_M_SETTLE; i++) step(m);
  return m;
}

static int find_pred(const cpf_model_t *m, uint64_t addr) {
  int i;
  for (i = 0; i < CPF_M_PRED_POOL; i++)
    if (m->pred[i].state == PRED_LIVE && m->pred[i].vline == ((addr >> 6) & 0x3FFFFFFFFFFull))
      return i;
  return -1;
}

static void test_chain(tally_t *t) {
  cpf_model_t *m = walk_model();
  uint32_t line[16];
  int entry;
  int p;
  uint64_t pline;

  entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  check(t, entry >= 0, "tree recorded the producer entry", (unsigned long long)entry, 0);
  if (entry < 0) {
    cpf_model_destroy(m);
    return;
  }
  EXPECT(t, "new entry confidence", m->ct[entry].conf, 2);
  EXPECT(t, "self edge counter", m->ct[entry].slot[0].count, 3);
  EXPECT(t, "one successor", m->ct[entry].slot[1].valid, 0);
  EXPECT(t, "trees recorded", m->model_event[CPF_EV_TREE_RECORDED], 1);

  /* demand beat of p->next starts the chain */
  fill_line(line, 8, 0x80002000ull);
  cpf_model_fill(m, line, 0x123456, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  p = find_pred(m, 0x80002008ull);
  check(t, p >= 0, "demand beat predicts the next node", (unsigned long long)p, 0);
  if (p < 0) {
    cpf_model_destroy(m);
    return;
  }
  EXPECT(t, "hop carries the rest of the budget", m->pred[p].hop.budget, 12);
  EXPECT(t, "hop offset", m->pred[p].hop.offset, 8);
  EXPECT(t, "prediction level", m->pred[p].level, LEVEL_L1);

  /* translation, then the issued request and its tracker entry */
  step(m);
  cpf_model_probe(m, 0x80002, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90002);
  pline = (0x90002ull << 6) | ((0x80002008ull >> 6) & 63);
  step(m);
  EXPECT(t, "request predicted", cpf_model_request(m, pline, LEVEL_L1, ENGINE_CORR, 0, 0),
         CPF_CHECK_PREDICTED);
  EXPECT(t, "tracker entry for a hop", cpf_model_tracker_live(m, pline), 1);
  EXPECT(t, "confidence up on issue", m->ct[entry].conf, 3);
  EXPECT(t, "second request not predicted",
         cpf_model_request(m, pline, LEVEL_L1, ENGINE_CORR, 0, 0), CPF_CHECK_NO_PREDICTION);
  EXPECT(t, "engine is part of the match",
         cpf_model_request(m, pline, LEVEL_L1, ENGINE_STRIDE, 0, 0), CPF_CHECK_NO_PREDICTION);

  /* the prefetch fill continues the chain with the recorded budget and is consumed */
  step(m);
  fill_line(line, 8, 0x80003000ull);
  cpf_model_fill(m, line, pline, 0, 1, ENGINE_CORR, 0, FILL_FROM_MEMORY, 0, 0, 0, 0);
  EXPECT(t, "tracker entry consumed", cpf_model_tracker_live(m, pline), 0);
  p = find_pred(m, 0x80003008ull);
  check(t, p >= 0, "hop predicts the following node", (unsigned long long)p, 0);
  if (p >= 0) EXPECT(t, "hop budget decreases", m->pred[p].hop.budget, 11);

  /* a poisoned beat starts nothing */
  fill_line(line, 8, 0x80004000ull);
  cpf_model_fill(m, line, 0x777, 1, 0, 0, 1, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "poisoned beat predicts nothing", find_pred(m, 0x80004008ull), -1);
  EXPECT(t, "poison counted", m->model_event[CPF_EV_POISON], 1);

  /* another ASID's beat starts nothing */
  fill_line(line, 8, 0x80005000ull);
  cpf_model_fill(m, line, 0x778, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 1, 3);
  EXPECT(t, "foreign beat predicts nothing", find_pred(m, 0x80005008ull), -1);

  /* a noncanonical result is dropped and costs confidence */
  fill_line(line, 8, 0x0000800000000000ull);
  cpf_model_fill(m, line, 0x779, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "noncanonical counted", m->model_event[CPF_EV_NONCANONICAL], 1);
  EXPECT(t, "confidence down on noncanonical", m->ct[entry].conf, 2);

  /* a null pointer lands in the first page and leaves confidence alone */
  fill_line(line, 8, 0);
  cpf_model_fill(m, line, 0x77A, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "first page counted", m->model_event[CPF_EV_FIRST_PAGE], 1);
  EXPECT(t, "confidence kept on first page", m->ct[entry].conf, 2);
  cpf_model_destroy(m);
}

static void test_discard_and_probation(tally_t *t) {
  cpf_model_t *m = walk_model();
  uint32_t line[16];
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  uint64_t pline = (0x90006ull << 6) | ((0x80006008ull >> 6) & 63);
  int i;

  /* a flush sampled at t cancels the request from t + 4, not before */
  fill_line(line, 8, 0x80006000ull);
  cpf_model_fill(m, line, 0x900, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  step(m);
  cpf_model_probe(m, 0x80006, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90006);
  step(m);
  cpf_model_commit(m, REC_FLUSH, 0, 0, 0, 0, 0, 0, 0, 3, 0);
  step(m);
  step(m);
  step(m);
  EXPECT(t, "request three cycles after a flush is issued work",
         cpf_model_request(m, pline, LEVEL_L1, ENGINE_CORR, 0, 0), CPF_CHECK_PREDICTED);

  fill_line(line, 8, 0x80007000ull);
  cpf_model_fill(m, line, 0x901, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  step(m);
  cpf_model_probe(m, 0x80007, 0, 3);
  cpf_model_commit(m, REC_FLUSH, 0, 0, 0, 0, 0, 0, 0, 3, 0);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90007);
  for (i = 0; i < 4; i++) step(m);
  EXPECT(t, "request four cycles after a flush must carry cancel",
         cpf_model_request(m, (0x90007ull << 6) | ((0x80007008ull >> 6) & 63), LEVEL_L1,
                           ENGINE_CORR, 0, 0),
         CPF_CHECK_DISCARDED);
  EXPECT(t, "cancel after a flush is accepted",
         cpf_model_request(m, (0x90007ull << 6), LEVEL_L1, ENGINE_CORR, 0, 1), CPF_CHECK_PREDICTED);

  /* zero confidence: period + 1 triggers give one probation chain */
  for (i = 0; i < 2 * CPF_M_SETTLE; i++) step(m);
  m->ct[entry].conf = 0;
  m->ct[entry].conf_prev = 0;
  for (i = 0; i < 15; i++) {
    fill_line(line, 8, 0x80100000ull + 0x1000ull * (uint64_t)i);
    cpf_model_fill(m, line, 0x902, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  }
  EXPECT(t, "zero-confidence triggers counted", m->model_event[CPF_EV_ZERO_CONFIDENCE], 15);
  fill_line(line, 8, 0x80200000ull);
  cpf_model_fill(m, line, 0x903, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  i = find_pred(m, 0x80200008ull);
  check(t, i >= 0 && m->pred[i].probation, "sixteenth trigger runs a probation chain",
        (unsigned long long)i, 0);
  step(m);
  cpf_model_probe(m, 0x80200, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90200);
  EXPECT(t, "passing probation restores confidence", m->ct[entry].conf, 1);
  EXPECT(t, "probation drop counted", m->model_event[CPF_EV_PROBATION], 1);
  EXPECT(t, "probation result is never issued",
         cpf_model_request(m, (0x90200ull << 6) | ((0x80200008ull >> 6) & 63), LEVEL_L1,
                           ENGINE_CORR, 0, 0),
         CPF_CHECK_PROBATION);
  cpf_model_destroy(m);
}

static void test_tracker_age_and_split(tally_t *t) {
  cpf_model_t *m = walk_model();
  uint32_t line[16];
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  uint64_t pline = (0x90008ull << 6) | ((0x80008008ull >> 6) & 63);
  cpf_m_succ_t other;
  int i;
  int a;
  int b;

  cpf_model_apb(m, 1, CPF_REG_TRACKER, 100, 0, 0);
  fill_line(line, 8, 0x80008000ull);
  cpf_model_fill(m, line, 0x904, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  step(m);
  cpf_model_probe(m, 0x80008, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90008);
  EXPECT(t, "request for the age test", cpf_model_request(m, pline, LEVEL_L1, ENGINE_CORR, 0, 0),
         CPF_CHECK_PREDICTED);
  for (i = 0; i < 100 + CPF_M_TRACKER_SLACK + 1; i++) step(m);
  EXPECT(t, "tracker entry ages out", cpf_model_tracker_live(m, pline), 0);
  fill_line(line, 8, 0x80009000ull);
  cpf_model_fill(m, line, pline, 0, 1, ENGINE_CORR, 0, FILL_FROM_MEMORY, 0, 0, 0, 0);
  EXPECT(t, "aged entry continues nothing", find_pred(m, 0x80009008ull), -1);

  /* demoted hop: no tracker entry */
  fill_line(line, 8, 0x8000A000ull);
  cpf_model_fill(m, line, 0x905, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  m->pressure = 3;
  step(m);
  cpf_model_probe(m, 0x8000A, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x9000A);
  pline = (0x9000Aull << 6) | ((0x8000A008ull >> 6) & 63);
  EXPECT(t, "demoted request predicted at L2",
         cpf_model_request(m, pline, LEVEL_L2, ENGINE_CORR, 0, 0), CPF_CHECK_PREDICTED);
  EXPECT(t, "demoted hop has no tracker entry", cpf_model_tracker_live(m, pline), 0);
  m->pressure = 0;
  for (i = 0; i < 2 * CPF_M_SETTLE; i++) step(m);

  /* two live slots: the higher counter keeps 7 of 13, the fork gets 6 */
  other = m->ct[entry].slot[0].succ;
  other.imm = 64;
  other.cpc = 0x200;
  m->ct[entry].slot[1].valid = 1;
  m->ct[entry].slot[1].succ = other;
  m->ct[entry].slot[1].count = 1;
  fill_line(line, 8, 0x8000B000ull);
  cpf_model_fill(m, line, 0x906, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  a = find_pred(m, 0x8000B008ull);
  b = find_pred(m, 0x8000B040ull);
  check(t, a >= 0 && b >= 0, "both successors predicted", (unsigned long long)a,
        (unsigned long long)b);
  if (a >= 0) EXPECT(t, "primary path budget after its load", m->pred[a].hop.budget, 6);
  if (b >= 0) EXPECT(t, "fork has no producer entry, so no hop", m->pred[b].hop_valid, 0);
  cpf_model_destroy(m);
}

static void test_stride(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t base = 0x80400000ull;
  int i;
  step(m);
  /* stride 128: allocate, learn, then two matching deltas take conf to 2 */
  for (i = 0; i < 4; i++) {
    cpf_model_demand(m, 0x55, base + 128 * (uint64_t)i, 1);
    step(m);
  }
  EXPECT(t, "stride trained", m->stride[0].stride, 128);
  EXPECT(t, "stride confidence", m->stride[0].conf, 2);
  /* distance 12, degree 2: lines at +1536 and +1664 from the last access */
  EXPECT(t, "stride candidate k=0", cpf_model_predictions(m, (base + 384 + 1536) >> 6, ENGINE_STRIDE), 1);
  EXPECT(t, "stride candidate k=1", cpf_model_predictions(m, (base + 384 + 1664) >> 6, ENGINE_STRIDE), 1);
  cpf_model_destroy(m);
}

int main(void) {
  tally_t tally = {0, 0};
  test_hashes(&tally);
  test_address_rules(&tally);
  test_alu(&tally);
  test_decode(&tally);
  test_extract(&tally);
  test_budget_and_arbiter(&tally);
  test_registers(&tally);
  test_chain(&tally);
  test_discard_and_probation(&tally);
  test_tracker_age_and_split(&tally);
  test_stride(&tally);
  printf("model_selftest: %d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
