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

/* register writers in the spaces of the supported operations */
static const struct {
  unsigned word;
  const char *name;
} other_writers[] = {
    {0x022080B3u, "mul is another writer"},
    {0x0020A0B3u, "slt is another writer"},
    {0x022080BBu, "mulw is another writer"},
    {0x0220D0BBu, "divuw is another writer"},
    {0x0220E0BBu, "remw is another writer"},
    {0x082080BBu, "add.uw is another writer"},
    {0x6020D0BBu, "rorw is another writer"},
    {0x0220D0B3u, "divu is another writer"},
    {0x4020F0B3u, "andn is another writer"},
    {0x6030D093u, "rori is another writer"},
};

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
  cpf_model_decode(0x002080BBu, &d); /* addw x1, x1, x2 */
  EXPECT(t, "addw word form", d.word_form && d.op == CPF_OP_ADD, 1);
  cpf_model_decode(0x402080BBu, &d); /* subw x1, x1, x2 */
  EXPECT(t, "subw word form", d.word_form && d.op == CPF_OP_SUB, 1);
  for (size_t i = 0; i < sizeof(other_writers) / sizeof(other_writers[0]); i++) {
    cpf_model_decode(other_writers[i].word, &d);
    EXPECT(t, other_writers[i].name, d.op, CPF_OP_OTHER);
  }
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
  EXPECT(t, "pressure 0 low goes to the shadow filter", cpf_model_action(0, CLASS_LOW), ACTION_SHADOW);
  EXPECT(t, "pressure 1 mid issues", cpf_model_action(1, CLASS_MID), ACTION_ISSUE);
  EXPECT(t, "pressure 1 low goes to the shadow filter", cpf_model_action(1, CLASS_LOW), ACTION_SHADOW);
  EXPECT(t, "pressure 2 mid demotes", cpf_model_action(2, CLASS_MID), ACTION_DEMOTE);
  EXPECT(t, "pressure 2 low goes to the shadow filter", cpf_model_action(2, CLASS_LOW), ACTION_SHADOW);
  EXPECT(t, "pressure 3 low goes to the shadow filter", cpf_model_action(3, CLASS_LOW), ACTION_SHADOW);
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
  EXPECT(t, "THETA reset", cpf_model_register(m, CPF_REG_THETA), 0x00200404);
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
#define WALK_ADDI 0x00850513u /* addi x10, x10, 8 */
#define WALK_CPC 0x119

static void fill_line(uint32_t *line, int offset, uint64_t value) {
  memset(line, 0, 64);
  line[offset / 4] = (uint32_t)value;
  line[offset / 4 + 1] = (uint32_t)(value >> 32);
}

/* an epoch whose count is reached while the selection runs ends in cycle e+51 */
static void test_epoch_after_selection(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t first;
  int i;

  step(m);
  cpf_model_apb(m, 1, CPF_REG_EPOCH, (4u << CPF_EPOCH_USE_COUNT_SHIFT) | 2u, 0, 0);
  cpf_model_demand(m, WALK_CPC, 0x80010000ull, 1);
  cpf_model_demand(m, WALK_CPC, 0x80010040ull, 1);
  step(m);
  first = m->epoch_end;
  for (i = 0; i < 30; i++) {
    cpf_model_demand(m, WALK_CPC, 0x80020000ull + 64 * (uint64_t)i, 1);
    step(m);
  }
  EXPECT(t, "no epoch end while the selection runs", m->epoch_end, first);
  while (m->cycle < first + CPF_M_CAND_SETTLE) step(m);
  EXPECT(t, "next epoch ends in cycle e+51", m->epoch_end, first + CPF_M_CAND_SETTLE);
  cpf_model_destroy(m);
}

static cpf_model_t *walk_model(void) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  int i;
  uint64_t node = 0x80010000ull;

  step(m);
  cpf_model_apb(m, 1, CPF_REG_EPOCH, (4u << CPF_EPOCH_USE_COUNT_SHIFT) | 4u, 0, 0);
  for (i = 0; i < 4; i++) cpf_model_demand(m, WALK_CPC, node + 64 * (uint64_t)i, 1);
  step(m);

  /* selection scans the sixteen sample entries, one a cycle, and records are matched
     against the new candidates from the 51st edge after the epoch's end */
  for (i = 0; i < CPF_M_CAND_SETTLE; i++) step(m);

  /* the first load opens the tree, the next fifteen are its chain of children */
  for (i = 0; i < 16; i++) {
    cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, node + 0x100, node + 8, 3, 0);
    node += 0x100;
    step(m);
  }
  for (i = 0; i < 2 * CPF_M_SETTLE; i++) step(m);
  return m;
}

/* load ID of a correlation request rooted at the walk entry, and of a request of any requester
   that the walk model predicts */
static int walk_root(const cpf_model_t *m) {
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  return entry < 0 ? 0 : entry;
}

static int load_id_of(const cpf_model_t *m, int requester) {
  return requester == CPF_REQ_CORR_DEMAND || requester >= (int)CPF_REQ_CORR_FRIENDLY ? walk_root(m) : 0;
}

#define NOP_PC 0x80009000ull
#define NOP_INSN 0x00000013u

static void nops(cpf_model_t *m, int count) {
  int i;
  for (i = 0; i < count; i++) {
    cpf_model_commit(m, REC_INSN, NOP_PC + 4 * (uint64_t)(i % 16), NOP_INSN, 0, 0, 0, 0, 0, 3, 0);
    if (i % 8 == 7) step(m);
  }
  step(m);
}

static void expect_bounds(tally_t *t, const cpf_model_t *m, const char *what, int code,
                          uint64_t low, uint64_t high) {
  uint64_t seen_low = 0;
  uint64_t seen_high = 0;
  check(t, cpf_model_event_bounds(m, code, &seen_low, &seen_high) != 0, what, 0, 1);
  EXPECT(t, what, seen_low, low);
  EXPECT(t, what, seen_high, high);
}

/* busy triggers are sure inside a tree that both hold and after a sure trigger of the same
   cycle, and only possible inside the idle bound after a close */
static void test_trigger_bounds(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t node = 0x80010000ull;
  int i;

  step(m);
  cpf_model_apb(m, 1, CPF_REG_EPOCH, (4u << CPF_EPOCH_USE_COUNT_SHIFT) | 4u, 0, 0);
  for (i = 0; i < 4; i++) cpf_model_demand(m, WALK_CPC, node + 64 * (uint64_t)i, 1);
  step(m);
  for (i = 0; i < 18 + CPF_M_EPOCH_SETTLE; i++) step(m);

  /* a root and two triggers in one cycle, one more in the next */
  for (i = 0; i < 4; i++) {
    cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, node + 0x100, node + 8, 3, 0);
    node += 0x100;
    if (i == 2) step(m);
  }
  step(m);
  expect_bounds(t, m, "busy inside a sure tree", CPF_EV_TRIGGER_BUSY, 3, 3);

  /* the window closes and a trigger at once may find the detector busy */
  nops(m, CPF_M_TREE_WINDOW - 4);
  expect_bounds(t, m, "one sure tree recorded", CPF_EV_TREE_RECORDED, 1, 1);
  cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, node + 0x100, node + 8, 3, 0);
  node += 0x100;
  step(m);
  expect_bounds(t, m, "trigger inside the idle bound", CPF_EV_TRIGGER_BUSY, 3, 4);

  /* past that tree's window and the idle bound, a flush ends a new tree in its root's cycle,
     and a later trigger of that cycle is busy and opens nothing */
  nops(m, CPF_M_TREE_WINDOW + 8);
  for (i = 0; i < 4 * CPF_M_SETTLE; i++) step(m);
  cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, node + 0x100, node + 8, 3, 0);
  cpf_model_commit(m, REC_FLUSH, 0x100, 0x73, 0, 0, 0, 0, 0, 3, 0);
  cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, node + 0x200, node + 0x108, 3, 0);
  step(m);
  EXPECT(t, "flush aborts the tree", m->model_event[CPF_EV_TREE_ABORT], 1);
  EXPECT(t, "no tree after a sure trigger of the cycle", m->tree.open, 0);
  expect_bounds(t, m, "busy after a sure trigger of the cycle", CPF_EV_TRIGGER_BUSY, 4, 5);
  cpf_model_destroy(m);
}

/* A root is closed by its window's last nop, with nothing ahead of it in the fifo, and a second
   trigger follows the close after delta cycles. Returns 1 when the model allows that trigger to
   be busy, 0 when it must open a tree. */
static int busy_after_close(int delta) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t node = 0x80010000ull;
  uint64_t low = 0;
  uint64_t high = 0;
  uint64_t close;
  int i;

  step(m);
  cpf_model_apb(m, 1, CPF_REG_EPOCH, (4u << CPF_EPOCH_USE_COUNT_SHIFT) | 4u, 0, 0);
  for (i = 0; i < 4; i++) cpf_model_demand(m, WALK_CPC, node + 64 * (uint64_t)i, 1);
  step(m);
  for (i = 0; i < 18 + CPF_M_EPOCH_SETTLE; i++) step(m);

  cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, node + 0x100, node + 8, 3, 0);
  step(m);
  close = cycle_of(m) + (CPF_M_TREE_WINDOW - 2) / 8;
  nops(m, CPF_M_TREE_WINDOW - 1);
  while (cycle_of(m) < close + (uint64_t)delta) step(m);
  cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, node + 0x200, node + 0x108, 3, 0);
  step(m);
  (void)cpf_model_event_bounds(m, CPF_EV_TRIGGER_BUSY, &low, &high);
  cpf_model_destroy(m);
  return high > low;
}

/* trained list walk, past the epoch settle, with use_count uses per candidate */
static cpf_model_t *spent_model(uint32_t use_count) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t node = 0x80010000ull;
  int i;

  step(m);
  cpf_model_apb(m, 1, CPF_REG_EPOCH, (use_count << CPF_EPOCH_USE_COUNT_SHIFT) | 4u, 0, 0);
  for (i = 0; i < 4; i++) cpf_model_demand(m, WALK_CPC, node + 64 * (uint64_t)i, 1);
  step(m);
  for (i = 0; i < 18 + CPF_M_EPOCH_SETTLE; i++) step(m);
  return m;
}

static void walk_load(cpf_model_t *m, uint64_t *node) {
  cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, *node + 0x100, *node + 8, 3, 0);
  *node += 0x100;
}

/* The root's decrement lands two cycles after it, so loads of its own cycle and of the next
   two still trigger after the last use is spent. They are surely busy after a sure root and
   possibly busy after a root that the model only allows. */
static void test_spent_use(tally_t *t) {
  cpf_model_t *m = spent_model(1);
  uint64_t node = 0x80020000ull;
  uint64_t low = 0;
  uint64_t high = 0;
  int i;

  /* sure root with a later lane, then one load a cycle */
  walk_load(m, &node);
  walk_load(m, &node);
  step(m);
  for (i = 0; i < 3; i++) {
    walk_load(m, &node);
    step(m);
  }
  expect_bounds(t, m, "busy for two cycles after a sure root spends the last use",
                CPF_EV_TRIGGER_BUSY, 3, 3);
  for (i = 0; i < CPF_M_CAND; i++)
    if (m->cand[i].valid && m->cand[i].cpc == WALK_CPC)
      EXPECT(t, "sure root spends the last use", m->cand[i].use, 0);
  nops(m, CPF_M_TREE_WINDOW);
  expect_bounds(t, m, "one tree from the spent candidate", CPF_EV_TREE_RECORDED, 1, 1);
  cpf_model_destroy(m);

  /* a trigger inside the idle bound leaves one use or none, so the next root is possible */
  m = spent_model(2);
  walk_load(m, &node);
  step(m);
  nops(m, CPF_M_TREE_WINDOW - 1);
  walk_load(m, &node);
  step(m);
  nops(m, CPF_M_TREE_WINDOW + 8);
  for (i = 0; i < 4 * CPF_M_SETTLE; i++) step(m);
  (void)cpf_model_event_bounds(m, CPF_EV_TRIGGER_BUSY, &low, &high);
  walk_load(m, &node);
  step(m);
  for (i = 0; i < 3; i++) {
    walk_load(m, &node);
    step(m);
  }
  expect_bounds(t, m, "possibly busy for two cycles after a possible root", CPF_EV_TRIGGER_BUSY,
                low, high + 2);
  cpf_model_destroy(m);
}

/* the idle bound is NODE_ENTRIES + 8 cycles after the closing record with an empty fifo */
static void test_idle_bound(tally_t *t) {
  EXPECT(t, "trigger one cycle after the close may be busy", busy_after_close(1), 1);
  EXPECT(t, "trigger at the idle bound may be busy", busy_after_close(16 + 8), 1);
  EXPECT(t, "trigger past the idle bound opens a tree", busy_after_close(16 + 9), 0);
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
  EXPECT(t, "demand start requester", m->pred[p].requester, CPF_REQ_CORR_DEMAND);
  EXPECT(t, "demand start reports lateness", m->pred[p].late_report, 1);
  EXPECT(t, "hop offset", m->pred[p].hop.offset, 8);
  EXPECT(t, "prediction level", m->pred[p].level, LEVEL_L1);

  /* translation, then the issued request and its tracker entry */
  step(m);
  cpf_model_probe(m, 0x80002, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90002);
  pline = (0x90002ull << 6) | ((0x80002008ull >> 6) & 63);
  step(m);
  EXPECT(t, "request predicted", cpf_model_request(m, pline, LEVEL_L1, ENGINE_CORR, walk_root(m), 0, 0),
         CPF_CHECK_PREDICTED);
  EXPECT(t, "tracker entry for a hop", cpf_model_tracker_live(m, pline), 1);
  EXPECT(t, "confidence up on issue", m->ct[entry].conf, 3);
  EXPECT(t, "second request not predicted",
         cpf_model_request(m, pline, LEVEL_L1, ENGINE_CORR, walk_root(m), 0, 0), CPF_CHECK_NO_PREDICTION);
  EXPECT(t, "engine is part of the match",
         cpf_model_request(m, pline, LEVEL_L1, ENGINE_STRIDE, 0, 0, 0), CPF_CHECK_NO_PREDICTION);

  /* the prefetch fill continues the chain with the recorded budget and is consumed */
  step(m);
  fill_line(line, 8, 0x80003000ull);
  cpf_model_fill(m, line, pline, 0, 1, ENGINE_CORR, 0, FILL_FROM_MEMORY, 0, 0, 0, 0);
  EXPECT(t, "tracker entry consumed", cpf_model_tracker_live(m, pline), 0);
  p = find_pred(m, 0x80003008ull);
  check(t, p >= 0, "hop predicts the following node", (unsigned long long)p, 0);
  if (p >= 0) EXPECT(t, "hop budget decreases", m->pred[p].hop.budget, 11);
  if (p >= 0) EXPECT(t, "hop requester", m->pred[p].requester, CPF_REQ_CORR_HOP);
  if (p >= 0) EXPECT(t, "hop reports no lateness", m->pred[p].late_report, 0);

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
         cpf_model_request(m, pline, LEVEL_L1, ENGINE_CORR, walk_root(m), 0, 0), CPF_CHECK_PREDICTED);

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
                           ENGINE_CORR, walk_root(m), 0, 0),
         CPF_CHECK_DISCARDED);
  EXPECT(t, "cancel after a flush is accepted",
         cpf_model_request(m, (0x90007ull << 6), LEVEL_L1, ENGINE_CORR, walk_root(m), 0, 1),
         CPF_CHECK_PREDICTED);

  /* zero confidence: period + 1 triggers give one probation chain */
  for (i = 0; i < 2 * CPF_M_SETTLE; i++) step(m);
  m->ct[entry].conf = 0;
  m->ct[entry].conf_prev = 0;
  m->ct[entry].conf_low = 0;
  m->ct[entry].conf_high = 0;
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
                           ENGINE_CORR, walk_root(m), 0, 0),
         CPF_CHECK_PROBATION);

  /* the block's turn can come a lookup later, so the next lookup may start a chain */
  m->ct[entry].conf = 0;
  m->ct[entry].conf_low = 0;
  m->ct[entry].conf_high = 0;
  m->ct[entry].probation = 15;
  fill_line(line, 8, 0x80210000ull);
  cpf_model_fill(m, line, 0x904, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  i = find_pred(m, 0x80210008ull);
  check(t, i >= 0 && m->pred[i].probation, "turn runs only its probation chain", (unsigned long long)i, 0);
  fill_line(line, 8, 0x80220000ull);
  cpf_model_fill(m, line, 0x905, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  i = find_pred(m, 0x80220008ull);
  check(t, i >= 0 && !m->pred[i].probation && m->pred[i].ambiguous,
        "lookup after a turn predicts a chain that is not required", (unsigned long long)i, 0);

  /* a fault shared by two allowed candidates of one page is only a possible decrement */
  fill_line(line, 8, 0x80220040ull);
  cpf_model_fill(m, line, 0x906, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  i = find_pred(m, 0x80220048ull);
  check(t, i >= 0 && m->pred[i].ambiguous, "second allowed candidate of the page",
        (unsigned long long)i, 0);
  m->ct[entry].conf = 1;
  m->ct[entry].conf_low = 1;
  m->ct[entry].conf_high = 1;
  step(m);
  cpf_model_probe(m, 0x80220, 0, 3);
  step(m);
  cpf_model_response(m, TLB_FAULT, 0x90220);
  EXPECT(t, "shared fault keeps the confidence", m->ct[entry].conf, 1);
  EXPECT(t, "shared fault lowers the lower bound", m->ct[entry].conf_low, 0);
  EXPECT(t, "shared fault keeps the upper bound", m->ct[entry].conf_high, 1);

  /* the hit of an allowed chain may be a probation chain's restore in the block */
  fill_line(line, 8, 0x80230000ull);
  cpf_model_fill(m, line, 0x907, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  i = find_pred(m, 0x80230008ull);
  if (i >= 0) m->pred[i].ambiguous = 1;
  m->ct[entry].conf = 0;
  m->ct[entry].conf_low = 0;
  m->ct[entry].conf_high = 0;
  step(m);
  cpf_model_probe(m, 0x80230, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90230);
  EXPECT(t, "allowed chain's hit leaves the confidence", m->ct[entry].conf, 0);
  EXPECT(t, "allowed chain's hit makes a restore possible", m->ct[entry].conf_high, 1);
  EXPECT(t, "allowed chain's hit counts no probation drop", m->model_event[CPF_EV_PROBATION], 1);
  cpf_model_destroy(m);
}

/* one friendly-producer chain from word 1 of a prefetched line, for an entry of the walk's PC tag */
static void friendly_start_key(cpf_model_t *m, int entry, uint32_t cpc, uint64_t value) {
  uint32_t line[16];
  cpf_m_track_t track;
  memset(&track, 0, sizeof(track));
  track.valid = 1;
  track.ctx = 0;
  track.priv = 3;
  track.hop.index = entry;
  track.hop.cpc = cpc;
  track.hop.pctag = cpf_model_pctag(WALK_PC);
  track.hop.width = 3;
  track.hop.friendly = 1;
  track.hop.mask = 1u << 1;
  fill_line(line, 8, value);
  cpf_m_continue(m, line, &track, 1);
}

static void friendly_start(cpf_model_t *m, int entry, uint64_t value) {
  friendly_start_key(m, entry, WALK_CPC, value);
}

static void confidence_set(cpf_model_t *m, int entry, int value) {
  m->ct[entry].conf = value;
  m->ct[entry].conf_low = value;
  m->ct[entry].conf_high = value;
}

static void fault_of(cpf_model_t *m, uint64_t vpn) {
  step(m);
  cpf_model_probe(m, vpn, 0, 3);
  step(m);
  cpf_model_response(m, TLB_FAULT, 0);
  step(m);
}

static void test_fault_verdicts(tally_t *t) {
  cpf_model_t *m = walk_model();
  uint32_t line[16];
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  int p;
  check(t, entry >= 0, "fault walk recorded its entry", (unsigned long long)entry, 0);
  if (entry < 0) {
    cpf_model_destroy(m);
    return;
  }
  m->ct[entry].conf_up = 0;
  m->ct[entry].conf_down = 0;

  /* friendly chain: the fault is counted and sends no verdict */
  confidence_set(m, entry, 2);
  friendly_start(m, entry, 0x80400000ull);
  p = find_pred(m, 0x80400008ull);
  check(t, p >= 0, "friendly start predicts the node", (unsigned long long)p, 0);
  if (p >= 0) EXPECT(t, "friendly start requester", m->pred[p].requester, CPF_REQ_CORR_FRIENDLY);
  fault_of(m, 0x80400);
  EXPECT(t, "friendly fault counted", m->tlb_response_fault, 1);
  EXPECT(t, "friendly fault keeps the confidence", m->ct[entry].conf, 2);
  EXPECT(t, "friendly fault keeps the lower bound", m->ct[entry].conf_low, 2);
  EXPECT(t, "friendly fault keeps the upper bound", m->ct[entry].conf_high, 2);
  if (p >= 0) EXPECT(t, "friendly fault drop reason", m->pred[p].tlb_status, TLB_FAULT);

  /* a friendly chain at confidence 1 still starts after its fault */
  confidence_set(m, entry, 1);
  friendly_start(m, entry, 0x80410000ull);
  fault_of(m, 0x80410);
  EXPECT(t, "friendly fault at one keeps one", m->ct[entry].conf, 1);
  friendly_start(m, entry, 0x80420000ull);
  p = find_pred(m, 0x80420008ull);
  check(t, p >= 0 && !m->pred[p].probation, "friendly chain after its fault is not probation",
        (unsigned long long)p, 0);

  /* the friendly chain's window drop still decrements */
  cpf_model_apb(m, 1, CPF_REG_WIN_LIMIT_HI(0), 0x00000FFF, 0, 0);
  cpf_model_apb(m, 1, CPF_REG_WIN_BASE_LO(1), 0x100, 0, 0);
  cpf_model_apb(m, 1, CPF_REG_WIN_LIMIT_LO(1), 0x1FF, 0, 0);
  cpf_model_apb(m, 1, CPF_REG_WIN_LIMIT_HI(1), 0x80000000u, 0, 0);
  for (p = 0; p < CPF_M_SETTLE; p++) step(m);
  confidence_set(m, entry, 2);
  friendly_start(m, entry, 0x80430000ull);
  step(m);
  cpf_model_probe(m, 0x80430, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90430);
  EXPECT(t, "friendly window drop decrements", m->ct[entry].conf, 1);
  cpf_model_apb(m, 1, CPF_REG_WIN_LIMIT_HI(0), 0x80000FFFu, 0, 0);
  for (p = 0; p < CPF_M_SETTLE; p++) step(m);

  /* a demand-beat chain's fault still decrements */
  confidence_set(m, entry, 2);
  fill_line(line, 8, 0x80440000ull);
  cpf_model_fill(m, line, 0x944, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  p = find_pred(m, 0x80440008ull);
  check(t, p >= 0, "demand start predicts the node", (unsigned long long)p, 0);
  fault_of(m, 0x80440);
  EXPECT(t, "demand fault decrements", m->ct[entry].conf, 1);

  /* and so does a hop's fault */
  confidence_set(m, entry, 2);
  {
    cpf_m_track_t track;
    memset(&track, 0, sizeof(track));
    track.valid = 1;
    track.priv = 3;
    track.hop.index = entry;
    track.hop.cpc = WALK_CPC;
    track.hop.pctag = cpf_model_pctag(WALK_PC);
    track.hop.offset = 8;
    track.hop.width = 3;
    track.hop.budget = 10;
    fill_line(line, 8, 0x80450000ull);
    cpf_m_continue(m, line, &track, 1);
  }
  p = find_pred(m, 0x80450008ull);
  if (p >= 0) EXPECT(t, "hop start requester", m->pred[p].requester, CPF_REQ_CORR_HOP);
  fault_of(m, 0x80450);
  EXPECT(t, "hop fault decrements", m->ct[entry].conf, 1);
  EXPECT(t, "every fault counted", m->tlb_response_fault, 4);
  cpf_model_destroy(m);
}

/* a successor that an unsure tree replaced stays possible after the settling time */
static void test_unsure_replacement(tally_t *t) {
  cpf_model_t *m = walk_model();
  uint32_t line[16];
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  int p;
  check(t, entry >= 0, "replacement walk recorded its entry", (unsigned long long)entry, 0);
  if (entry < 0) {
    cpf_model_destroy(m);
    return;
  }
  m->ct[entry].slot[0].prev_valid = 1;
  m->ct[entry].slot[0].prev = m->ct[entry].slot[0].succ;
  m->ct[entry].slot[0].prev.imm = 0x48;
  m->ct[entry].slot[0].replaced = 1;
  m->ct[entry].slot[0].prev_unsure = 0;
  fill_line(line, 8, 0x80500000ull);
  cpf_model_fill(m, line, 0x950, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "settled replacement runs the new successor only", find_pred(m, 0x80500048ull), -1);
  check(t, find_pred(m, 0x80500008ull) >= 0, "settled replacement predicts the new successor",
        (unsigned long long)find_pred(m, 0x80500008ull), 0);

  m->ct[entry].slot[0].prev_unsure = 1;
  fill_line(line, 8, 0x80510000ull);
  cpf_model_fill(m, line, 0x951, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  p = find_pred(m, 0x80510048ull);
  check(t, p >= 0 && m->pred[p].ambiguous, "unsure replacement keeps the old successor possible",
        (unsigned long long)p, 0);
  check(t, find_pred(m, 0x80510008ull) >= 0, "unsure replacement predicts the new successor",
        (unsigned long long)find_pred(m, 0x80510008ull), 0);
  cpf_model_destroy(m);
}

/* the translation ring reuses entries at the head of their own bucket */
static void test_translation_ring(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  int i;
  int x;
  int steps = 0;
  step(m);
  for (i = 0; i < 2 * CPF_M_XLATE_RING + 3; i++) {
    cpf_model_probe(m, 0x80600, 0, 3);
    step(m);
    cpf_model_response(m, TLB_HIT, 0x90600);
  }
  for (i = 0; i < CPF_M_XLATE_HASH; i++) {
    for (x = m->xlate_by_ppn[i]; x >= 0 && steps <= CPF_M_XLATE_RING; x = m->xlate[x].next)
      steps++;
  }
  check(t, steps <= CPF_M_XLATE_RING, "translation lists end", (unsigned long long)steps,
        CPF_M_XLATE_RING);
  EXPECT(t, "request after the ring wrapped",
         cpf_model_request(m, (0x90600ull << 6) | 5, LEVEL_L1, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 1) ==
             CPF_CHECK_PREDICTED,
         0);
  cpf_model_destroy(m);
}

/* at the reset age an entry matches beats 1 to 1,025 cycles after its request for sure, and
   up to 1,040 cycles after it depending on the timer phase */
static void test_tracker_expiry(tally_t *t) {
  static const int delay[3] = {1025, 1026, 1040};
  cpf_model_t *m = walk_model();
  uint32_t line[16];
  int k;
  int i;

  /* the walk's tree is recorded for sure here, so only the age can make a chain optional */
  for (i = 0; i < m->ct_entries; i++) m->ct[i].uncertain = 0;
  for (k = 0; k < 4; k++) {
    uint64_t root = 0x80400000ull + 0x10000ull * (uint64_t)k;
    uint64_t vpn = (root + 8) >> 12;
    uint64_t pline = ((0x90400ull + (uint64_t)k) << 6) | (((root + 8) >> 6) & 63);
    uint64_t next = 0x80800000ull + 0x10000ull * (uint64_t)k;
    fill_line(line, 8, root);
    cpf_model_fill(m, line, 0xA00 + (uint64_t)k, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
    step(m);
    cpf_model_probe(m, vpn, 0, 3);
    step(m);
    cpf_model_response(m, TLB_HIT, 0x90400ull + (uint64_t)k);
    EXPECT(t, "request for the expiry test",
           cpf_model_request(m, pline, LEVEL_L1, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 0),
           CPF_CHECK_PREDICTED);
    for (i = 0; i < (k < 3 ? delay[k] : 1041); i++) step(m);
    fill_line(line, 8, next);
    cpf_model_fill(m, line, pline, 0, 1, CPF_REQ_CORR_DEMAND, 0, FILL_FROM_MEMORY, 0, 0, 0, 0);
    i = find_pred(m, next + 8);
    if (k == 0)
      check(t, i >= 0 && !m->pred[i].ambiguous, "hop 1,025 cycles after the request is required",
            (unsigned long long)i, 0);
    else if (k < 3)
      check(t, i >= 0 && m->pred[i].ambiguous, "hop after 1,025 cycles is only allowed",
            (unsigned long long)i, 0);
    else
      EXPECT(t, "no hop 1,041 cycles after the request", i, -1);
  }
  cpf_model_destroy(m);
}

/* a beat sampled in the cycle after a context switch consumes an old-context tracker entry and
   counts EV_FLUSHED, and a later beat finds the entry freed */
static void test_tracker_context(tally_t *t) {
  cpf_model_t *m = walk_model();
  uint32_t line[16];
  uint64_t pline[2];
  uint64_t flushed;
  uint64_t context;
  int k;

  for (k = 0; k < 2; k++) {
    uint64_t root = 0x80500000ull + 0x10000ull * (uint64_t)k;
    pline[k] = ((0x90500ull + (uint64_t)k) << 6) | (((root + 8) >> 6) & 63);
    fill_line(line, 8, root);
    cpf_model_fill(m, line, 0xB00 + (uint64_t)k, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
    step(m);
    cpf_model_probe(m, (root + 8) >> 12, 0, 3);
    step(m);
    cpf_model_response(m, TLB_HIT, 0x90500ull + (uint64_t)k);
    EXPECT(t, "request for the context test",
           cpf_model_request(m, pline[k], LEVEL_L1, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 0),
           CPF_CHECK_PREDICTED);
    step(m);
  }
  cpf_model_commit(m, REC_CONTEXT_SWITCH, WALK_PC + 4, 0, 0, 0, 0, 0, 0, 3, 5);
  flushed = m->model_event[CPF_EV_FLUSHED];
  context = m->model_event[CPF_EV_CONTEXT];
  step(m);
  fill_line(line, 8, 0x80580000ull);
  cpf_model_fill(m, line, pline[0], 0, 1, CPF_REQ_CORR_DEMAND, 0, FILL_FROM_MEMORY, 0, 0, 0, 0);
  EXPECT(t, "old-context tracker hit counts EV_FLUSHED", m->model_event[CPF_EV_FLUSHED],
         flushed + 1);
  EXPECT(t, "old-context tracker hit is no EV_CONTEXT", m->model_event[CPF_EV_CONTEXT], context);
  EXPECT(t, "old-context tracker hit starts nothing", find_pred(m, 0x80580008ull), -1);
  step(m);
  fill_line(line, 8, 0x80590000ull);
  cpf_model_fill(m, line, pline[1], 0, 1, CPF_REQ_CORR_DEMAND, 0, FILL_FROM_MEMORY, 0, 0, 0, 0);
  EXPECT(t, "old-context entry freed after the settle cycle", m->model_event[CPF_EV_FLUSHED],
         flushed + 1);
  EXPECT(t, "freed entry starts nothing", find_pred(m, 0x80590008ull), -1);
  cpf_model_destroy(m);
}

/* A request of the old context accepted at the edge after a switch allocates nothing in the
   block, so a request of its line in the new context takes an entry of its own and its
   continuation runs. */
static void test_tracker_stale_allocation(tally_t *t) {
  cpf_model_t *m = walk_model();
  uint32_t line[16];
  uint64_t root = 0x80600000ull;
  uint64_t next = 0x80680000ull;
  uint64_t pline = (0x90600ull << 6) | (((root + 8) >> 6) & 63);
  uint64_t node = 0x80020000ull;
  int i;

  for (i = 0; i < m->ct_entries; i++) m->ct[i].uncertain = 0;
  fill_line(line, 8, root);
  cpf_model_fill(m, line, 0xC00, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  step(m);
  cpf_model_probe(m, (root + 8) >> 12, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90600);
  cpf_model_commit(m, REC_CONTEXT_SWITCH, WALK_PC + 4, 0, 0, 0, 0, 0, 0, 3, 5);
  step(m);
  EXPECT(t, "old-context request at the edge after the switch",
         cpf_model_request(m, pline, LEVEL_L1, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 0),
         CPF_CHECK_PREDICTED);
  for (i = 0; i < CPF_M_SETTLE; i++) step(m);

  /* the walk trained again under the new ASID */
  for (i = 0; i < 16; i++) {
    cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, node + 0x100, node + 8, 3, 5);
    node += 0x100;
    step(m);
  }
  for (i = 0; i < 2 * CPF_M_SETTLE; i++) step(m);
  for (i = 0; i < m->ct_entries; i++) m->ct[i].uncertain = 0;
  check(t, cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), m->ctx, 3) >= 0,
        "walk entry of the new context", (unsigned long long)m->ctx, 0);

  fill_line(line, 8, root);
  cpf_model_fill(m, line, 0xC01, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 5, 3);
  step(m);
  cpf_model_probe(m, (root + 8) >> 12, 5, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90600);
  EXPECT(t, "new-context request of the same line",
         cpf_model_request(m, pline, LEVEL_L1, CPF_REQ_CORR_DEMAND,
                           cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), m->ctx, 3), 5,
                           0),
         CPF_CHECK_PREDICTED);
  step(m);
  fill_line(line, 8, next);
  cpf_model_fill(m, line, pline, 0, 1, CPF_REQ_CORR_DEMAND, 0, FILL_FROM_MEMORY, 0, 0, 0, 0);
  check(t, find_pred(m, next + 8) >= 0, "continuation of the new-context request",
        (unsigned long long)find_pred(m, next + 8), 0);
  cpf_model_destroy(m);
}

/* an edge with the successor's cPC and PC tag but another operation takes the other slot */
static void test_successor_operation(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  uint64_t node = 0x80600000ull;
  int i;

  cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, node, node - 0x100 + 8, 3, 0);
  step(m);
  cpf_model_commit(m, REC_INSN, WALK_PC, WALK_ADDI, 10, 10, 0, node + 8, 0, 3, 0);
  step(m);
  node += 8;
  for (i = 0; i < 14; i++) {
    cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, node + 0x100, node + 8, 3, 0);
    node += 0x100;
    step(m);
  }
  for (i = 0; i < 2 * CPF_M_SETTLE; i++) step(m);
  EXPECT(t, "second tree recorded", m->model_event[CPF_EV_TREE_RECORDED], 2);
  EXPECT(t, "load successor keeps slot 0", m->ct[entry].slot[0].succ.op, CPF_OP_LOAD);
  EXPECT(t, "add successor takes slot 1", m->ct[entry].slot[1].valid, 1);
  EXPECT(t, "slot 1 holds the add", m->ct[entry].slot[1].succ.op, CPF_OP_ADD);
  EXPECT(t, "add successor count", m->ct[entry].slot[1].count, 1);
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
  EXPECT(t, "request for the age test", cpf_model_request(m, pline, LEVEL_L1, ENGINE_CORR, walk_root(m), 0, 0),
         CPF_CHECK_PREDICTED);
  for (i = 0; i < 96 + CPF_M_TRACKER_TICK + 1; i++) step(m);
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
         cpf_model_request(m, pline, LEVEL_L2, ENGINE_CORR, walk_root(m), 0, 0), CPF_CHECK_PREDICTED);
  EXPECT(t, "demoted hop has no tracker entry", cpf_model_tracker_live(m, pline), 0);
  m->pressure = 0;
  for (i = 0; i < 2 * CPF_M_SETTLE; i++) step(m);

  /* two live slots: the higher counter keeps 7 of 13, the fork gets 6 */
  other = m->ct[entry].slot[0].succ;
  other.imm = 64;
  other.cpc = 0x200;
  m->ct[entry].slot[0].unsure = 0;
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
  if (a >= 0) EXPECT(t, "own path reports lateness", m->pred[a].late_report, 1);
  if (b >= 0) EXPECT(t, "fork reports no lateness", m->pred[b].late_report, 0);

  /* a slot that only an unsure tree added may be missing, so the other takes the budget */
  m->ct[entry].slot[1].unsure = 1;
  fill_line(line, 8, 0x8000C000ull);
  cpf_model_fill(m, line, 0x907, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  a = -1;
  b = -1;
  for (i = 0; i < CPF_M_PRED_POOL; i++) {
    const cpf_m_pred_t *p = &m->pred[i];
    if (p->state != PRED_LIVE || p->vline != (0x8000C008ull >> 6)) continue;
    if (p->hop.budget == 12 && p->ambiguous) a = i;
    if (p->hop.budget == 6) b = i;
  }
  check(t, a >= 0, "successor alone keeps the whole budget, allowed", (unsigned long long)a, 0);
  check(t, b >= 0, "split of the two slots still predicted", (unsigned long long)b, 0);
  b = find_pred(m, 0x8000C040ull);
  check(t, b >= 0 && m->pred[b].ambiguous, "fork of the unsure slot allowed", (unsigned long long)b, 0);
  cpf_model_destroy(m);
}

/* Duplicate hop candidates of one line that continue from the same entry with other budgets.
   The tracker keeps every budget beside the continuation that the issue takes, and a
   continuation that only an unsure duplicate gives is possible. */
static void test_duplicate_hop_budgets(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t line = 0x80410000ull >> 6;
  uint64_t pline = (0x90778ull << 6) | (line & 63);
  cpf_m_origin_t origin;
  cpf_m_hop_t hop;
  int slot = -1;
  int i;
  step(m);
  memset(&origin, 0, sizeof(origin));
  memset(&hop, 0, sizeof(hop));
  origin.created = m->cycle;
  origin.priv = 3;
  origin.level = LEVEL_L1;
  origin.engine = ENGINE_CORR;
  origin.requester = CPF_REQ_CORR_HOP;
  origin.root = -1;
  origin.root_set = 0;
  origin.page = line >> 6;
  hop.index = 5;
  hop.cpc = 0x120;
  hop.offset = 8;
  hop.width = 3;
  origin.ambiguous = 1;
  hop.budget = 5;
  cpf_m_predict(m, &origin, line << 6, 1, &hop);
  hop.budget = 2;
  cpf_m_predict(m, &origin, line << 6, 1, &hop);
  hop.budget = 1;
  cpf_m_predict(m, &origin, line << 6, 1, &hop);
  origin.ambiguous = 0;
  cpf_m_predict(m, &origin, line << 6, 0, NULL);
  step(m);
  cpf_model_probe(m, line >> 6, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90778ull);
  EXPECT(t, "request of the duplicate hop candidates",
         cpf_model_request(m, pline, LEVEL_L1, CPF_REQ_CORR_HOP, 0, 0, 0), CPF_CHECK_PREDICTED);
  for (i = 0; i < CPF_M_MODEL_TRACKER; i++)
    if (m->track[i].valid && m->track[i].pline == pline) slot = i;
  check(t, slot >= 0, "tracker entry of the duplicates", (unsigned long long)slot, 0);
  if (slot >= 0) {
    EXPECT(t, "newest duplicate's continuation attached", m->track[slot].hop.budget, 1);
    int largest = 0;
    int second = 0;
    for (i = 0; i < m->track[slot].alts; i++) {
      if (m->track[slot].alt[i].budget == 5) largest = 1;
      if (m->track[slot].alt[i].budget == 2) second = 1;
    }
    EXPECT(t, "largest budget kept beside it", largest, 1);
    EXPECT(t, "other budget kept beside it", second, 1);
    EXPECT(t, "continuation of unsure duplicates possible", m->track[slot].possible, 1);
  }
  cpf_model_destroy(m);
}

static void test_requester_ids(tally_t *t) {
  EXPECT(t, "engine of the demand requester", cpf_model_requester_engine(CPF_REQ_CORR_DEMAND),
         ENGINE_CORR);
  EXPECT(t, "engine of the spatial requester", cpf_model_requester_engine(CPF_REQ_SPATIAL),
         ENGINE_SPATIAL);
  EXPECT(t, "engine of the friendly requester", cpf_model_requester_engine(CPF_REQ_CORR_FRIENDLY),
         ENGINE_CORR);
  EXPECT(t, "engine of the hop requester", cpf_model_requester_engine(CPF_REQ_CORR_HOP),
         ENGINE_CORR);
  /* 0x89A ^ 0x567 ^ 0x234 ^ 0x01 */
  EXPECT(t, "line hash", cpf_model_line_hash(0x123456789Aull), 0xFC8);
  EXPECT(t, "line hash top field", cpf_model_line_hash(0x3F000000000ull), 0x3F);
}

/* one request of the walk at L1 for the node at addr, translated to page ppn */
static int walk_request(cpf_model_t *m, uint64_t addr, uint64_t ppn, int requester, int level) {
  uint32_t line[16];
  uint64_t pline = (ppn << 6) | ((addr >> 6) & 63);
  fill_line(line, 8, addr - 8);
  cpf_model_fill(m, line, 0x100000 + (addr >> 12), 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  step(m);
  cpf_model_probe(m, addr >> 12, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, ppn);
  return cpf_model_request(m, pline, level, requester, load_id_of(m, requester), 0, 0);
}

static void test_accuracy_and_shadow(tally_t *t) {
  cpf_model_t *m = walk_model();
  uint32_t line[16];
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  int i;
  int r;

  /* 256 issues of the demand requester and two used events from its lines */
  cpf_model_feedback(m, 0, 0, CPF_REQ_CORR_DEMAND, 0);
  cpf_model_feedback(m, 1, 0, CPF_REQ_CORR_DEMAND, 0);
  cpf_model_feedback(m, 0, 0, CPF_REQ_STRIDE, 0);
  EXPECT(t, "used counted per requester", m->accuracy_used[CPF_REQ_CORR_DEMAND], 2);
  for (i = 0; i < CPF_M_ACCURACY_WINDOW; i++)
    cpf_model_request(m, 0x5000 + (uint64_t)i, LEVEL_L1, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 0);
  for (i = 0; i < 4; i++) step(m);
  EXPECT(t, "LOW after a poor window", m->accuracy_class[CPF_REQ_CORR_DEMAND], CLASS_LOW);
  EXPECT(t, "other requesters keep their class", m->accuracy_class[CPF_REQ_CORR_HOP], CLASS_HIGH);

  /* at LOW nothing issues, at any pressure */
  r = walk_request(m, 0x80020008ull, 0x90020, CPF_REQ_CORR_DEMAND, LEVEL_L1);
  EXPECT(t, "LOW requester issues nothing at L1", r, CPF_CHECK_SHADOW);
  r = walk_request(m, 0x80021008ull, 0x90021, CPF_REQ_CORR_DEMAND, LEVEL_L2);
  EXPECT(t, "LOW requester issues nothing at L2", r, CPF_CHECK_SHADOW);

  /* sixteen candidates and ten demand uses (10 x 16 >= 154) make a rise to MID possible */
  for (i = 0; i < 16; i++) {
    fill_line(line, 8, 0x80100000ull + 0x1000 * (uint64_t)i);
    cpf_model_fill(m, line, 0x200000 + (uint64_t)i, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
    m->ct[entry].conf = 3;
  }
  step(m);
  EXPECT(t, "no rise without uses", m->shadow_rise[CPF_REQ_CORR_DEMAND], 0);

  /* a miss before the line could have been filled and a hit are no uses */
  cpf_model_demand(m, 0x3FF, 0x80100008ull, DEMAND_MISS);
  for (i = 0; i < CPF_M_SHADOW_FILL; i++) step(m);
  cpf_model_demand(m, 0x3FF, 0x80101008ull, DEMAND_HIT);
  cpf_model_demand(m, 0x3FF, 0x80102008ull, DEMAND_PREFETCH_HIT);
  step(m);
  EXPECT(t, "no use before the fill time or from a hit", m->shadow_uses[CPF_REQ_CORR_DEMAND], 0);

  /* once the insert must have happened, a hit takes the entry without a use */
  for (i = 0; i < CPF_M_MATCH_WINDOW; i++) step(m);
  cpf_model_demand(m, 0x3FF, 0x80102008ull, DEMAND_HIT);
  step(m);
  cpf_model_demand(m, 0x3FF, 0x80102008ull, DEMAND_MISS);
  step(m);
  EXPECT(t, "a hit after the insert takes the entry", m->shadow_uses[CPF_REQ_CORR_DEMAND], 0);

  /* both lanes of one cycle are one match, a use when one of them misses */
  cpf_model_demand(m, 0x3FF, 0x80103008ull, DEMAND_HIT);
  cpf_model_demand(m, 0x3FF, 0x80103008ull, DEMAND_MISS);
  step(m);
  EXPECT(t, "a hit and a miss of one cycle are a use", m->shadow_uses[CPF_REQ_CORR_DEMAND], 1);

  for (i = 4; i < 12; i++) {
    if (i == 11) continue;
    cpf_model_demand(m, 0x3FF, 0x80100008ull + 0x1000 * (uint64_t)i, DEMAND_MISS);
  }
  step(m);
  EXPECT(t, "no rise with eight uses", m->shadow_rise[CPF_REQ_CORR_DEMAND], 0);
  cpf_model_demand(m, 0x3FF, 0x80100008ull, DEMAND_MISS);
  step(m);
  EXPECT(t, "no rise with nine uses", m->shadow_rise[CPF_REQ_CORR_DEMAND], 0);
  cpf_model_demand(m, 0x3FF, 0x80101008ull, DEMAND_MISS);
  step(m);
  EXPECT(t, "shadow uses", m->shadow_uses[CPF_REQ_CORR_DEMAND], 10);

  /* the 16th insert needs 218 candidates at the least */
  EXPECT(t, "no rise before the 16th insert", m->shadow_rise[CPF_REQ_CORR_DEMAND], 0);
  for (i = 16; m->shadow_candidates[CPF_REQ_CORR_DEMAND] < CPF_M_SHADOW_FIRST_RISE; i++) {
    if (m->shadow_candidates[CPF_REQ_CORR_DEMAND] + 1 == CPF_M_SHADOW_FIRST_RISE) {
      step(m);
      EXPECT(t, "no rise at 217 candidates", m->shadow_rise[CPF_REQ_CORR_DEMAND], 0);
    }
    fill_line(line, 8, 0x80100000ull + 0x1000 * (uint64_t)i);
    cpf_model_fill(m, line, 0x200000 + (uint64_t)i, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
    m->ct[entry].conf = 3;
  }
  step(m);
  EXPECT(t, "rise possible", m->shadow_rise[CPF_REQ_CORR_DEMAND], 1);
  r = walk_request(m, 0x80022008ull, 0x90022, CPF_REQ_CORR_DEMAND, LEVEL_L1);
  EXPECT(t, "risen requester issues at MID", r, CPF_CHECK_PREDICTED);
  EXPECT(t, "class after the rise", m->accuracy_class[CPF_REQ_CORR_DEMAND], CLASS_MID);
  EXPECT(t, "window restarts on the rise", m->accuracy_issued[CPF_REQ_CORR_DEMAND], 1);
  m->pressure = 2;
  r = walk_request(m, 0x80023008ull, 0x90023, CPF_REQ_CORR_DEMAND, LEVEL_L2);
  EXPECT(t, "MID demotes at pressure 2", r, CPF_CHECK_PREDICTED);
  EXPECT(t, "a second issue does not restart the window", m->accuracy_issued[CPF_REQ_CORR_DEMAND], 2);
  m->pressure = 0;
  cpf_model_destroy(m);
}

/* 256 issues of a requester with no used events in their window */
static void issue_window(cpf_model_t *m, int requester, int issues) {
  int i;
  for (i = 0; i < issues; i++)
    cpf_model_request(m, 0x7000 + (uint64_t)i, LEVEL_L1, requester, load_id_of(m, requester), 0, 0);
}

/* a possible rise, then used events that the window after the rise may count */
static void rise_with_uses(cpf_model_t *m, int requester, int uses) {
  int i;
  for (i = 0; i < 4; i++) step(m);

  /* the counts stand for candidates that did not reach the arbiter one by one */
  m->shadow_exact[requester] = 0;
  m->shadow_candidates[requester] = CPF_M_SHADOW_FIRST_RISE;
  m->shadow_uses[requester] = 10;
  step(m);
  for (i = 0; i < uses; i++) cpf_model_feedback(m, i & 1, 0, requester, 0);
}

/* the window after a rise may count the used events between the rise and the first issue */
static void test_rise_window(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  int req = CPF_REQ_CORR_DEMAND;
  int r;

  issue_window(m, req, CPF_M_ACCURACY_WINDOW);
  step(m);
  EXPECT(t, "LOW before the rise", m->accuracy_class[req], CLASS_LOW);
  rise_with_uses(m, req, 100);
  m->ct[entry].conf = 3;
  r = walk_request(m, 0x80024008ull, 0x90024, req, LEVEL_L1);
  EXPECT(t, "first issue after a possible rise", r, CPF_CHECK_PREDICTED);
  EXPECT(t, "uses before the first issue need not count", m->accuracy_used[req], 0);
  EXPECT(t, "uses since the rise was possible may count", m->accuracy_used_high[req], 100);

  /* 0 and 100 uses give LOW and MID, so the rise stays possible */
  issue_window(m, req, CPF_M_ACCURACY_WINDOW - 1);
  EXPECT(t, "unsure window end keeps the lower class", m->accuracy_class[req], CLASS_LOW);
  EXPECT(t, "HIGH not possible below accuracy_high", m->accuracy_alt_high[req], 0);
  for (r = 0; r < 4; r++) step(m);
  EXPECT(t, "MID possible at once", m->shadow_rise[req], 1);
  m->ct[entry].conf = 3;
  r = walk_request(m, 0x80025008ull, 0x90025, req, LEVEL_L1);
  EXPECT(t, "issue at MID after an unsure window end", r, CPF_CHECK_PREDICTED);
  EXPECT(t, "the issue shows MID", m->accuracy_class[req], CLASS_MID);

  /* 0 and 200 uses give LOW and HIGH */
  issue_window(m, req, CPF_M_ACCURACY_WINDOW - 1);
  EXPECT(t, "sure window end", m->shadow_rise[req] == 0 && m->accuracy_class[req] == CLASS_LOW, 1);
  rise_with_uses(m, req, 200);
  m->ct[entry].conf = 3;
  r = walk_request(m, 0x80026008ull, 0x90026, req, LEVEL_L1);
  EXPECT(t, "second rise", r, CPF_CHECK_PREDICTED);
  issue_window(m, req, CPF_M_ACCURACY_WINDOW - 1);
  EXPECT(t, "HIGH possible after the second rise", m->accuracy_alt_high[req], 1);
  m->pressure = 2;
  for (r = 0; r < 4; r++) step(m);
  m->ct[entry].conf = 3;
  r = walk_request(m, 0x80027008ull, 0x90027, req, LEVEL_L1);
  EXPECT(t, "HIGH issues at L1 at pressure 2", r, CPF_CHECK_PREDICTED);
  m->pressure = 0;
  cpf_model_destroy(m);
}

/* live candidates of a requester that falls to LOW are shadow candidates */
static void test_shadow_at_low_entry(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  cpf_m_origin_t origin;
  int i;

  step(m);
  memset(&origin, 0, sizeof(origin));
  origin.created = cycle_of(m);
  origin.priv = 3;
  origin.engine = ENGINE_STRIDE;
  origin.requester = CPF_REQ_STRIDE;
  origin.root = -1;
  origin.page = 0x80300ull;
  cpf_m_predict(m, &origin, 0x80300040ull, 0, NULL);
  EXPECT(t, "no shadow candidate above LOW", m->shadow_candidates[CPF_REQ_STRIDE], 0);
  for (i = 0; i < CPF_M_ACCURACY_WINDOW; i++)
    cpf_model_request(m, 0x5000 + (uint64_t)i, LEVEL_L1, CPF_REQ_STRIDE, 0, 0, 0);
  EXPECT(t, "LOW after a window without uses", m->accuracy_class[CPF_REQ_STRIDE], CLASS_LOW);
  EXPECT(t, "live candidate becomes a shadow candidate", m->shadow_candidates[CPF_REQ_STRIDE], 1);
  for (i = 0; i < CPF_M_SHADOW_FILL; i++) step(m);
  cpf_model_demand(m, 0x3FF, 0x80300040ull, DEMAND_MISS);
  step(m);
  EXPECT(t, "its line gives a use", m->shadow_uses[CPF_REQ_STRIDE], 1);
  cpf_model_destroy(m);
}

/* a shadow entry expires after 513 demand misses from its insert */
static void test_shadow_life(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  cpf_m_origin_t origin;
  uint64_t life = CPF_M_SHADOW_LIFE + 2 * CPF_M_MATCH_WINDOW;
  uint64_t i;

  step(m);
  m->accuracy_class[CPF_REQ_CORR_HOP] = CLASS_LOW;
  memset(&origin, 0, sizeof(origin));
  origin.created = cycle_of(m);
  origin.priv = 3;
  origin.engine = ENGINE_CORR;
  origin.requester = CPF_REQ_CORR_HOP;
  origin.root = -1;
  cpf_m_predict(m, &origin, 0x80200000ull, 0, NULL);
  cpf_m_predict(m, &origin, 0x80201000ull, 0, NULL);
  EXPECT(t, "shadow candidates recorded", m->shadow_candidates[CPF_REQ_CORR_HOP], 2);
  for (i = 0; i < CPF_M_SHADOW_FILL; i++) step(m);

  /* misses of other lines age the entries, one short of the life */
  for (i = 0; i + 1 < life; i++) {
    cpf_model_demand(m, 0x3FF, 0x90000000ull + 64 * i, DEMAND_MISS);
    if (i % 2) step(m);
  }
  cpf_model_demand(m, 0x3FF, 0x80200000ull, DEMAND_MISS);
  step(m);
  EXPECT(t, "use within the life", m->shadow_uses[CPF_REQ_CORR_HOP], 1);
  cpf_model_demand(m, 0x3FF, 0x80201000ull, DEMAND_MISS);
  step(m);
  EXPECT(t, "no use after the life", m->shadow_uses[CPF_REQ_CORR_HOP], 1);
  cpf_model_destroy(m);
}

static void steps(cpf_model_t *m, int count);

/* the sample state of the specification, stepped here apart from the model */
static int spec_shadow_next(int state) {
  return ((state << 1) & 0x7F) | (((state >> 6) ^ (state >> 5)) & 1);
}

/* LOW candidates of one requester a match window apart, the inserts used in order until the
   given count, up to the 16th insert of the window */
static cpf_model_t *shadow_exact_run(int uses, int together) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  cpf_m_origin_t origin;
  uint64_t line;
  int state = 0x7F;
  int inserts = 0;
  int k;

  step(m);
  issue_window(m, CPF_REQ_CORR_HOP, CPF_M_ACCURACY_WINDOW);
  step(m);
  memset(&origin, 0, sizeof(origin));
  origin.priv = 3;
  origin.engine = ENGINE_CORR;
  origin.requester = CPF_REQ_CORR_HOP;
  origin.root = -1;
  for (k = 0; k < CPF_M_SHADOW_FIRST_RISE; k++) {
    line = 0x80500000ull + 0x1000 * (uint64_t)k;
    origin.created = cycle_of(m);
    origin.predictions = 0;
    cpf_m_predict(m, &origin, line, 0, NULL);
    if (together && k == 1) cpf_m_predict(m, &origin, line + 0x40, 0, NULL);
    steps(m, CPF_M_MATCH_WINDOW + CPF_M_SHADOW_FILLED + 20);
    if ((state >> 3) == 0xF && inserts++ < uses) cpf_model_demand(m, 0x3FF, line + 8, DEMAND_MISS);
    state = spec_shadow_next(state);
    steps(m, 20);
  }
  return m;
}

static void test_shadow_exact(tally_t *t) {
  cpf_model_t *m = shadow_exact_run(10, 0);
  uint64_t low;
  uint64_t high;

  EXPECT(t, "rise at the 16th insert with ten uses", m->accuracy_class[CPF_REQ_CORR_HOP],
         CLASS_MID);
  (void)cpf_model_event_bounds(m, CPF_EV_SHADOW, &low, &high);
  check(t, low == 16 && high == 16, "shadow inserts known exactly", low, high);
  (void)cpf_model_event_bounds(m, CPF_EV_SHADOW_USE, &low, &high);
  check(t, low == 10 && high == 10, "shadow uses known exactly", low, high);
  cpf_model_destroy(m);

  /* nine uses end the window without a rise, and no rise stays possible */
  m = shadow_exact_run(9, 0);
  EXPECT(t, "no rise with nine uses", m->accuracy_class[CPF_REQ_CORR_HOP], CLASS_LOW);
  EXPECT(t, "no possible rise after a sure window end", m->shadow_rise[CPF_REQ_CORR_HOP], 0);
  EXPECT(t, "next window starts empty", m->shadow_window_inserts[CPF_REQ_CORR_HOP], 0);
  cpf_model_destroy(m);

  /* two candidates of one cycle leave the sample state unknown */
  m = shadow_exact_run(10, 1);
  EXPECT(t, "no sure rise after two candidates of one cycle", m->accuracy_class[CPF_REQ_CORR_HOP],
         CLASS_LOW);
  EXPECT(t, "rise possible after two candidates of one cycle", m->shadow_rise[CPF_REQ_CORR_HOP], 1);
  cpf_model_destroy(m);
}

/* the sample state from the idle value, a kept turn and the shadow pointer */
static void test_shadow_sampling(tally_t *t) {
  static const int first_window[CPF_M_SHADOW_INSERTS] = {1,   2,   3,   4,   32,  57,  58,  91,
                                                          128, 129, 130, 131, 159, 184, 185, 218};
  int state[CPF_M_REQUESTERS];
  int inputs[CPF_M_SHADOW_INPUTS];
  int pointer;
  int spec;
  int inserts;
  int eligible;
  int k;
  int i;

  /* lone candidates of one requester enter at these counts */
  for (i = 0; i < CPF_M_REQUESTERS; i++) state[i] = CPF_M_SHADOW_STATE_IDLE;
  for (i = 0; i < CPF_M_SHADOW_INPUTS; i++) inputs[i] = -1;
  inputs[4] = CPF_REQ_STRIDE;
  pointer = 0;
  spec = 0x7F;
  inserts = 0;
  eligible = 0;
  for (k = 1; inserts < CPF_M_SHADOW_INSERTS; k++) {
    int entered = cpf_m_shadow_pick(state, &pointer, inputs);
    if (entered >= 0) {
      check(t, k == first_window[inserts], "candidate of a shadow insert from the idle state",
            (unsigned long long)k, (unsigned long long)first_window[inserts]);
      inserts++;
    }
    spec = spec_shadow_next(spec);
    if (state[CPF_REQ_STRIDE] != spec) {
      EXPECT(t, "sample state follows the shift", state[CPF_REQ_STRIDE], spec);
      break;
    }
  }
  EXPECT(t, "16th insert at the first possible rise", k - 1, CPF_M_SHADOW_FIRST_RISE);
  EXPECT(t, "pointer past the last input that entered", pointer, 5);

  /* 127 steps return to the idle state, 8 of them eligible */
  spec = 0x7F;
  for (k = 0; k < 127; k++) {
    eligible += cpf_m_shadow_eligible(spec);
    spec = cpf_m_shadow_step(spec);
    if (k < 126 && spec == 0x7F) break;
  }
  EXPECT(t, "sample state period", k, 127);
  EXPECT(t, "eligible values in a period", eligible, 8);

  /* two eligible candidates meet: the lower input at the pointer enters, the other keeps */
  for (i = 0; i < CPF_M_REQUESTERS; i++) state[i] = CPF_M_SHADOW_STATE_IDLE;
  inputs[5] = CPF_REQ_STREAM;
  pointer = 0;
  EXPECT(t, "first of two eligible inputs enters", cpf_m_shadow_pick(state, &pointer, inputs), 4);
  EXPECT(t, "pointer moves past the input that entered", pointer, 5);
  EXPECT(t, "entered requester steps", state[CPF_REQ_STRIDE], 0x7E);
  EXPECT(t, "losing requester keeps its state", state[CPF_REQ_STREAM], 0x7F);
  EXPECT(t, "kept turn enters next", cpf_m_shadow_pick(state, &pointer, inputs), 5);
  EXPECT(t, "pointer past input 5", pointer, 6);
  EXPECT(t, "stream steps once it entered", state[CPF_REQ_STREAM], 0x7E);
  EXPECT(t, "stride kept its turn", state[CPF_REQ_STRIDE], 0x7E);

  /* the pointer wraps from 6 to input 4, and stays when nothing enters */
  EXPECT(t, "pointer wraps to the first input", cpf_m_shadow_pick(state, &pointer, inputs), 4);
  EXPECT(t, "pointer past input 4 after the wrap", pointer, 5);
  state[CPF_REQ_STRIDE] = 0x70;
  state[CPF_REQ_STREAM] = 0x70;
  EXPECT(t, "no eligible candidate enters", cpf_m_shadow_pick(state, &pointer, inputs), -1);
  EXPECT(t, "pointer unchanged without an insert", pointer, 5);
  EXPECT(t, "ineligible requesters step", state[CPF_REQ_STRIDE] == 0x60 && state[CPF_REQ_STREAM] == 0x60,
         1);

  /* two chain contexts of one requester step it twice, also when one of them enters */
  for (i = 0; i < CPF_M_SHADOW_INPUTS; i++) inputs[i] = -1;
  inputs[1] = CPF_REQ_CORR_HOP;
  inputs[2] = CPF_REQ_CORR_HOP;
  state[CPF_REQ_CORR_HOP] = 0x70;
  (void)cpf_m_shadow_pick(state, &pointer, inputs);
  EXPECT(t, "two candidates step twice", state[CPF_REQ_CORR_HOP], 0x40);
  state[CPF_REQ_CORR_HOP] = 0x78;
  pointer = 0;
  EXPECT(t, "one of two contexts enters", cpf_m_shadow_pick(state, &pointer, inputs), 1);
  EXPECT(t, "both contexts step after one enters", state[CPF_REQ_CORR_HOP], 0x60);
}

static void test_demand_filter_and_late(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  uint32_t line[16];
  int r;
  int i;
  int p;

  /* a demand access of the line before the candidate drops it at the probe */
  cpf_model_demand(m, 0x3FF, 0x80030010ull, 0);
  for (i = 0; i < 4; i++) step(m);
  r = walk_request(m, 0x80030008ull, 0x90030, CPF_REQ_CORR_DEMAND, LEVEL_L1);
  EXPECT(t, "line in the demand-line filter at the probe", r, CPF_CHECK_DEMAND_FILTER);

  /* 32 later accesses push it out */
  cpf_model_demand(m, 0x3FF, 0x80031010ull, 0);
  for (i = 0; i < CPF_M_DEMAND_FILTER; i++) cpf_model_demand(m, 0x3FF, 0x80500000ull + 64 * (uint64_t)i, 0);
  for (i = 0; i < 4; i++) step(m);
  r = walk_request(m, 0x80031008ull, 0x90031, CPF_REQ_CORR_DEMAND, LEVEL_L1);
  EXPECT(t, "line pushed out of the demand-line filter", r, CPF_CHECK_PREDICTED);
  EXPECT(t, "issue of a reporting candidate keeps the late counter at 0", m->ct[entry].late_high, 0);

  /* a late drop after the candidate is explained and raises the counter's bound */
  fill_line(line, 8, 0x80032000ull);
  cpf_model_fill(m, line, 0x300000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  cpf_model_demand(m, 0x3FF, 0x80032008ull, 1);
  for (i = 0; i < 2 * CPF_M_MATCH_WINDOW; i++) step(m);
  EXPECT(t, "unissued late candidate explained", m->why[WHY_LATE], 1);
  /* the first late drop counts at its probe, before the issue, and the second when it leaves */
  EXPECT(t, "late counter may have risen", m->ct[entry].late_high, 1);
  EXPECT(t, "late counter need not have risen", m->ct[entry].late_low, 0);

  /* a saturated counter holds 15 demand starts in 16 */
  m->ct[entry].late_low = CPF_M_LATE_MAX;
  m->ct[entry].late_high = CPF_M_LATE_MAX;
  for (i = 0; i < 15; i++) {
    fill_line(line, 8, 0x80040000ull + 0x1000 * (uint64_t)i);
    cpf_model_fill(m, line, 0x400000 + (uint64_t)i, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  }
  EXPECT(t, "held starts counted", m->model_event[CPF_EV_LATE_HELD], 15);
  EXPECT(t, "held start predicts nothing", find_pred(m, 0x80040008ull), -1);
  fill_line(line, 8, 0x80050000ull);
  cpf_model_fill(m, line, 0x500000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  p = find_pred(m, 0x80050008ull);
  check(t, p >= 0, "the 16th start runs", (unsigned long long)p, 0);
  EXPECT(t, "turn counter wraps", m->ct[entry].late_turns, 1);

  /* a hop never reads the late counter */
  if (p >= 0) {
    uint64_t pline = (0x90050ull << 6) | ((0x80050008ull >> 6) & 63);
    step(m);
    cpf_model_probe(m, 0x80050, 0, 3);
    step(m);
    cpf_model_response(m, TLB_HIT, 0x90050);
    EXPECT(t, "turn request", cpf_model_request(m, pline, LEVEL_L1, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 0),
           CPF_CHECK_PREDICTED);
    EXPECT(t, "issue takes the counter down", m->ct[entry].late_low, CPF_M_LATE_MAX - 1);
    m->ct[entry].late_low = CPF_M_LATE_MAX;
    m->ct[entry].late_high = CPF_M_LATE_MAX;
    step(m);
    fill_line(line, 8, 0x80060000ull);
    cpf_model_fill(m, line, pline, 0, 1, CPF_REQ_CORR_DEMAND, 0, FILL_FROM_MEMORY, 0, 0, 0, 0);
    check(t, find_pred(m, 0x80060008ull) >= 0, "hop runs on a saturated entry", 0, 0);
    EXPECT(t, "hop leaves the turn counter", m->ct[entry].late_turns, 1);
  }
  cpf_model_destroy(m);
}

/* the walk's node at addr is predicted, probed and translated to ppn, the response last */
static void walk_translate(cpf_model_t *m, uint64_t addr, uint64_t ppn) {
  uint32_t line[16];
  fill_line(line, 8, addr - 8);
  cpf_model_fill(m, line, 0x100000 + (addr >> 12), 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  step(m);
  cpf_model_probe(m, addr >> 12, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, ppn);
}

static uint64_t walk_pline(uint64_t addr, uint64_t ppn) { return (ppn << 6) | ((addr >> 6) & 63); }

/* the walk's candidates carry a continuation, which keeps an entry from being demanded */
static void drop_continuation(cpf_model_t *m, uint64_t addr) {
  int p = find_pred(m, addr);
  if (p >= 0) m->pred[p].hop_valid = 0;
}

/* a demand access sampled at edge t cancels a queued correlation request accepted from t + 3 */
static void test_demanded_entries(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  uint32_t line[16];
  uint64_t node;
  uint64_t possible;
  uint64_t late;
  int p;
  int i;

  for (i = 0; i < m->ct_entries; i++) m->ct[i].uncertain = 0;

  /* demanded in the cycle before its response, which it is compared beside */
  node = 0x80800008ull;
  fill_line(line, 8, node - 8);
  cpf_model_fill(m, line, 0x800000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  drop_continuation(m, node);
  p = find_pred(m, node);
  step(m);
  cpf_model_probe(m, node >> 12, 0, 3);
  cpf_model_demand(m, 0x3FF, node, DEMAND_MISS);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90800);
  step(m);
  EXPECT(t, "access not compared before two cycles", p >= 0 && m->pred[p].demanded, 0);
  step(m);
  EXPECT(t, "access compared with the queued candidate", p >= 0 && m->pred[p].demanded, 1);
  EXPECT(t, "demanded candidate's verdict is pending", m->ct[entry].late_pending, 1);
  EXPECT(t, "pending verdict is not applied yet", m->ct[entry].late_high, 0);
  EXPECT(t, "demanded request without cancel refused",
         cpf_model_request(m, walk_pline(node, 0x90800), LEVEL_L1, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 0),
         CPF_CHECK_DEMANDED);
  EXPECT(t, "its cancelled request is accepted",
         cpf_model_request(m, walk_pline(node, 0x90800), LEVEL_L1, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 1),
         CPF_CHECK_PREDICTED);
  EXPECT(t, "cancelled demanded request settles the verdict", m->ct[entry].late_pending, 0);
  EXPECT(t, "sure late verdict raises the upper bound", m->ct[entry].late_high, 1);
  EXPECT(t, "sure late verdict raises the lower bound", m->ct[entry].late_low, 1);
  EXPECT(t, "cancelled request leaves the confidence", m->ct[entry].conf, 2);

  /* an acceptance at t + 2 still saw cancel low */
  node = 0x80810008ull;
  walk_translate(m, node, 0x90810);
  drop_continuation(m, node);
  cpf_model_demand(m, 0x3FF, node, DEMAND_MISS);
  step(m);
  step(m);
  EXPECT(t, "request two cycles after the access issues",
         cpf_model_request(m, walk_pline(node, 0x90810), LEVEL_L1, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 0),
         CPF_CHECK_PREDICTED);
  EXPECT(t, "issue settles the pending verdict", m->ct[entry].late_pending, 0);

  /* a hit of the page after the compare cycle may be the entry's own, inserted after it */
  node = 0x80820008ull;
  walk_translate(m, node, 0x90820);
  drop_continuation(m, node);
  cpf_model_demand(m, 0x3FF, node, DEMAND_MISS);
  step(m);
  cpf_model_probe(m, node >> 12, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90820);
  step(m);
  EXPECT(t, "access before the last hit of the page may miss the entry",
         cpf_model_request(m, walk_pline(node, 0x90820), LEVEL_L1, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 0),
         CPF_CHECK_PREDICTED);

  /* the compare is by filter hash, so a twin line demands the entry too */
  node = 0x80830008ull;
  walk_translate(m, node, 0x90830);
  drop_continuation(m, node);
  cpf_model_demand(m, 0x3FF, node ^ 0x400040ull, DEMAND_HIT);
  for (i = 0; i < 3; i++) step(m);
  EXPECT(t, "hash twin's access refuses the request",
         cpf_model_request(m, walk_pline(node, 0x90830), LEVEL_L1, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 0),
         CPF_CHECK_DEMANDED);

  /* an entry that holds a continuation is not compared */
  node = 0x80880008ull;
  walk_translate(m, node, 0x90880);
  cpf_model_demand(m, 0x3FF, node, DEMAND_MISS);
  for (i = 0; i < 3; i++) step(m);
  EXPECT(t, "demanded line with a continuation issues",
         cpf_model_request(m, walk_pline(node, 0x90880), LEVEL_L1, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 0),
         CPF_CHECK_PREDICTED);

  /* nor one that a twin hop candidate of its line may have handed a continuation */
  node = 0x80890008ull;
  walk_translate(m, node, 0x90890);
  drop_continuation(m, node);
  fill_line(line, 8, node - 8);
  cpf_model_fill(m, line, 0x890001, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  for (i = 0; i < CPF_M_PRED_POOL; i++)
    if (m->pred[i].state == PRED_LIVE && m->pred[i].vline == (node >> 6) && m->pred[i].hop_valid)
      m->pred[i].requester = CPF_REQ_CORR_HOP;
  cpf_model_demand(m, 0x3FF, node, DEMAND_MISS);
  for (i = 0; i < 3; i++) step(m);
  EXPECT(t, "demanded line with a hop twin issues",
         cpf_model_request(m, walk_pline(node, 0x90890), LEVEL_L1, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 0),
         CPF_CHECK_PREDICTED);

  /* nor one whose table lookup may have hit in the block */
  node = 0x808A0008ull;
  walk_translate(m, node, 0x908A0);
  drop_continuation(m, node);
  p = find_pred(m, node);
  if (p >= 0) m->pred[p].hop_unsure = 1;
  cpf_model_demand(m, 0x3FF, node, DEMAND_MISS);
  for (i = 0; i < 3; i++) step(m);
  EXPECT(t, "demanded line with a possible continuation issues",
         cpf_model_request(m, walk_pline(node, 0x908A0), LEVEL_L1, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 0),
         CPF_CHECK_PREDICTED);

  /* a demoted hop has lost its continuation, so its request at L2 is compared */
  m->pressure = 3;
  for (i = 0; i < 4; i++) step(m);
  node = 0x808B0008ull;
  walk_translate(m, node, 0x908B0);
  cpf_model_demand(m, 0x3FF, node, DEMAND_MISS);
  for (i = 0; i < 3; i++) step(m);
  EXPECT(t, "demanded demoted request refused",
         cpf_model_request(m, walk_pline(node, 0x908B0), LEVEL_L2, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 0),
         CPF_CHECK_DEMANDED);
  m->pressure = 0;
  for (i = 0; i < 4; i++) step(m);

  /* an access before the candidate was made is the probe's matter, not a demanded entry */
  node = 0x80840008ull;
  cpf_model_demand(m, 0x3FF, node, DEMAND_MISS);
  step(m);
  walk_translate(m, node, 0x90840);
  for (i = 0; i < 3; i++) step(m);
  p = find_pred(m, node);
  EXPECT(t, "access before the candidate does not demand it", p >= 0 && !m->pred[p].demanded, 1);

  /* cancel needs a flush or an access of a correlation request's hash */
  EXPECT(t, "cancel of a baseline request without an event refused",
         cpf_model_request(m, walk_pline(node, 0x90840), LEVEL_L1, CPF_REQ_STRIDE, 0, 0, 1),
         CPF_CHECK_CANCEL);
  EXPECT(t, "cancel of an undemanded correlation request refused",
         cpf_model_request(m, walk_pline(0x80840048ull, 0x90840), LEVEL_L1, CPF_REQ_CORR_HOP, walk_root(m),
                           0, 1),
         CPF_CHECK_CANCEL);
  cpf_model_demand(m, 0x3FF, 0x80840048ull, DEMAND_HIT);
  for (i = 0; i < 3; i++) step(m);
  EXPECT(t, "cancel of an unpredicted line after an access of it",
         cpf_model_request(m, walk_pline(0x80840048ull, 0x90840), LEVEL_L1, CPF_REQ_CORR_HOP, walk_root(m),
                           0, 1),
         CPF_CHECK_PREDICTED);

  /* a pending verdict makes a hold possible one below saturation, and is only possible later */
  for (i = 0; i < 2 * CPF_M_MATCH_WINDOW; i++) step(m);
  late = m->why[WHY_LATE];
  m->ct[entry].late_low = 2;
  m->ct[entry].late_high = 2;
  m->ct[entry].late_changed = 0;
  fill_line(line, 8, 0x80850000ull);
  cpf_model_fill(m, line, 0x850000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  drop_continuation(m, 0x80850008ull);
  p = find_pred(m, 0x80850008ull);
  EXPECT(t, "start below saturation is required", p >= 0 && !m->pred[p].ambiguous, 1);
  cpf_model_demand(m, 0x3FF, 0x80850008ull, DEMAND_MISS);
  for (i = 0; i < 3; i++) step(m);
  possible = m->late_held_possible;
  fill_line(line, 8, 0x80860000ull);
  cpf_model_fill(m, line, 0x860000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  p = find_pred(m, 0x80860008ull);
  EXPECT(t, "start beside a pending verdict is only allowed", p >= 0 && m->pred[p].ambiguous, 1);
  EXPECT(t, "hold beside a pending verdict is possible", m->late_held_possible, possible + 1);
  for (i = 0; i < 2 * CPF_M_MATCH_WINDOW; i++) step(m);
  EXPECT(t, "unissued demanded candidate explained as late", m->why[WHY_LATE], late + 1);
  EXPECT(t, "its pending verdict is settled", m->ct[entry].late_pending, 0);
  EXPECT(t, "its drop may have raised the counter", m->ct[entry].late_high, 3);
  EXPECT(t, "its drop need not have raised the counter", m->ct[entry].late_low, 2);

  /* after a flush the cancel may be the flush's, with no late verdict */
  m->ct[entry].late_low = 0;
  m->ct[entry].late_high = 0;
  node = 0x80870008ull;
  walk_translate(m, node, 0x90870);
  drop_continuation(m, node);
  cpf_model_demand(m, 0x3FF, node, DEMAND_MISS);
  cpf_model_commit(m, REC_FLUSH, 0, 0, 0, 0, 0, 0, 0, 3, 0);
  for (i = 0; i < 3; i++) step(m);
  EXPECT(t, "cancel after a demand and a flush accepted",
         cpf_model_request(m, walk_pline(node, 0x90870), LEVEL_L1, CPF_REQ_CORR_DEMAND, walk_root(m), 0, 1),
         CPF_CHECK_PREDICTED);
  EXPECT(t, "late verdict possible after a flush", m->ct[entry].late_high, 1);
  EXPECT(t, "late verdict not sure after a flush", m->ct[entry].late_low, 0);
  cpf_model_destroy(m);
}

/* a demand lookup that matches two zero-confidence entries counts in both probation counts */
static void test_probation_two_matches(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  int twin = entry ^ 1;
  uint32_t line[16];
  uint64_t alias;
  int i;

  m->ct[entry].sure_written = m->cycle;
  m->ct[twin] = m->ct[entry];
  m->ct[twin].pctag ^= 1;
  for (i = 0; i < 2; i++) {
    cpf_m_ct_t *e = &m->ct[i ? twin : entry];
    e->conf = 0;
    e->conf_low = 0;
    e->conf_high = 0;
    e->probation = 0;
  }
  alias = m->model_event[CPF_EV_ALIAS];
  fill_line(line, 8, 0x80780000ull);
  cpf_model_fill(m, line, 0x780000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "two matches count EV_ALIAS", m->model_event[CPF_EV_ALIAS], alias + 1);
  EXPECT(t, "first match counts a lookup", m->ct[entry].probation, 1);
  EXPECT(t, "second match counts a lookup", m->ct[twin].probation, 1);

  /* at the period the count restarts and nothing starts */
  m->ct[entry].probation = 15;
  fill_line(line, 8, 0x80790000ull);
  cpf_model_fill(m, line, 0x790000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "turn of a double match restarts the count", m->ct[entry].probation, 0);
  EXPECT(t, "other entry counts on", m->ct[twin].probation, 2);
  EXPECT(t, "double match starts nothing", find_pred(m, 0x80790008ull), -1);
  cpf_model_destroy(m);
}

/* three sure late drops saturate the counter, and the next demand starts are held */
static void test_late_saturation(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  uint32_t line[16];
  uint64_t held;
  int i;
  int k;

  /* the walk's tree is recorded for sure here, so its chains are required */
  for (i = 0; i < m->ct_entries; i++) m->ct[i].uncertain = 0;
  for (k = 0; k < 3; k++) {
    uint64_t node = 0x80700000ull + 0x10000ull * (uint64_t)k;
    cpf_model_demand(m, 0x3FF, node + 8, DEMAND_MISS);
    for (i = 0; i < 4; i++) step(m);
    EXPECT(t, "late drop request refused",
           walk_request(m, node + 8, 0x90700 + 0x10 * (uint64_t)k, CPF_REQ_CORR_DEMAND, LEVEL_L1),
           CPF_CHECK_DEMAND_FILTER);
    step(m);
  }
  EXPECT(t, "sure late drops raise the lower bound", m->ct[entry].late_low, CPF_M_LATE_MAX);

  /* right after the last verdict the block may not have it yet */
  fill_line(line, 8, 0x80740000ull);
  cpf_model_fill(m, line, 0x740000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  i = find_pred(m, 0x80740008ull);
  check(t, i >= 0 && m->pred[i].ambiguous, "start right after the verdict is only allowed",
        (unsigned long long)i, 0);
  EXPECT(t, "turn count unsure after it", m->ct[entry].late_turns, 3);

  /* once settled, a lookup is held unless the turn count can be 15 */
  for (i = 0; i < CPF_M_LATE_SETTLE; i++) step(m);
  held = m->model_event[CPF_EV_LATE_HELD];
  fill_line(line, 8, 0x80750000ull);
  cpf_model_fill(m, line, 0x750000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "settled saturated counter holds the start", find_pred(m, 0x80750008ull), -1);
  EXPECT(t, "sure hold counted", m->model_event[CPF_EV_LATE_HELD], held + 1);
  EXPECT(t, "turn count advances", m->ct[entry].late_turns, 6);

  /* a second candidate in the page can own the probe, so the drop is not sure */
  m->ct[entry].late_low = 0;
  m->ct[entry].late_high = 0;
  cpf_model_demand(m, 0x3FF, 0x80760008ull, DEMAND_MISS);
  for (i = 0; i < 4; i++) step(m);
  fill_line(line, 8, 0x80760F00ull);
  cpf_model_fill(m, line, 0x760001, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "late drop of a shared page request refused",
         walk_request(m, 0x80760008ull, 0x90760, CPF_REQ_CORR_DEMAND, LEVEL_L1),
         CPF_CHECK_DEMAND_FILTER);
  EXPECT(t, "shared page late drop is possible", m->ct[entry].late_high, 1);
  EXPECT(t, "shared page late drop is not sure", m->ct[entry].late_low, 0);

  /* an access after the candidate and before the probe's first cycle makes the drop sure, and
     one sampled at the edge that starts that cycle does not */
  for (k = 0; k < 2; k++) {
    uint64_t node = 0x80770000ull + 0x10000ull * (uint64_t)k;
    m->ct[entry].late_low = 0;
    m->ct[entry].late_high = 0;
    fill_line(line, 8, node);
    cpf_model_fill(m, line, 0x770000 + (uint64_t)k, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
    step(m);
    if (k == 0) cpf_model_demand(m, 0x3FF, node + 8, DEMAND_MISS);
    step(m);
    if (k == 1) cpf_model_demand(m, 0x3FF, node + 8, DEMAND_MISS);
    cpf_model_probe(m, (node + 8) >> 12, 0, 3);
    EXPECT(t, "late drop possible after the candidate", m->ct[entry].late_high, 1);
    EXPECT(t, k == 0 ? "access before the probe cycle is held" : "access of the probe cycle is not",
           m->ct[entry].late_low, k == 0 ? 1 : 0);
    step(m);
  }
  cpf_model_destroy(m);
}

static void test_verdict_order(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  uint32_t line[16];
  int i;

  /* a decrement and an increment of one cycle at 0 can end at 0 or 1 */
  m->ct[entry].conf = 0;
  m->ct[entry].conf_low = 0;
  m->ct[entry].conf_high = 0;
  cpf_m_confidence(m, entry, -1);
  cpf_m_confidence(m, entry, 1);
  EXPECT(t, "model value after the pair", m->ct[entry].conf, 1);
  EXPECT(t, "lower bound after the pair", m->ct[entry].conf_low, 0);
  EXPECT(t, "upper bound after the pair", m->ct[entry].conf_high, 1);

  /* later, a zero-confidence lookup still runs the chain the block may start */
  for (i = 0; i < 2 * CPF_M_SETTLE; i++) step(m);
  cpf_m_confidence(m, entry, -1);
  for (i = 0; i < 2 * CPF_M_SETTLE; i++) step(m);
  EXPECT(t, "upper bound after a lone decrement", m->ct[entry].conf_high, 0);
  m->ct[entry].conf_high = 1;
  fill_line(line, 8, 0x80070000ull);
  cpf_model_fill(m, line, 0x907, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  i = find_pred(m, 0x80070008ull);
  check(t, i >= 0 && m->pred[i].ambiguous, "possible chain predicted and not required",
        (unsigned long long)i, 0);

  /* three decrements make it sure again */
  for (i = 0; i < 3; i++) cpf_m_confidence(m, entry, -1);
  EXPECT(t, "bounds meet at 0", m->ct[entry].conf_high, 0);
  cpf_model_destroy(m);
}

/* flipping VA bits 6 and 22 keeps the filter hash of a line */
static void test_track_only(tally_t *t) {
  cpf_model_t *m = walk_model();
  uint32_t line[16];
  uint64_t node_a = 0x80012008ull;
  uint64_t node_b = node_a ^ 0x400040ull;
  uint64_t pline_b = (0x90412ull << 6) | ((node_b >> 6) & 63);
  int demand = 0;
  int hop = 0;
  int i;

  EXPECT(t, "twin lines share the filter hash", cpf_model_filter_hash(node_b >> 6, 0),
         cpf_model_filter_hash(node_a >> 6, 0));

  /* node a is translated and waits, then node b arrives with its hash */
  fill_line(line, 8, node_a - 8);
  cpf_model_fill(m, line, 0x600000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  step(m);
  cpf_model_probe(m, node_a >> 12, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90012);
  fill_line(line, 8, node_b - 8);
  cpf_model_fill(m, line, 0x600001, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  step(m);
  cpf_model_probe(m, node_b >> 12, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90412);
  EXPECT(t, "hash twin of a translated entry may be track-only", cpf_model_tracker_live(m, pline_b),
         1);

  /* b's own line continues the hop, or the demand path when the block kept it as a request */
  fill_line(line, 8, 0x80700000ull);
  cpf_model_fill(m, line, pline_b, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "possible track-only entry consumed", cpf_model_tracker_live(m, pline_b), 0);
  for (i = 0; i < CPF_M_PRED_POOL; i++) {
    const cpf_m_pred_t *p = &m->pred[i];
    if (p->state != PRED_LIVE || p->vline != (0x80700008ull >> 6) || !p->ambiguous) continue;
    if (p->requester == CPF_REQ_CORR_HOP) hop = 1;
    if (p->requester == CPF_REQ_CORR_DEMAND) demand = 1;
  }
  EXPECT(t, "track-only fill continues the hop", hop, 1);
  EXPECT(t, "track-only fill may start a demand chain", demand, 1);
  step(m);
  cpf_model_probe(m, 0x80700, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90700);
  EXPECT(t, "hop request of the track-only entry",
         cpf_model_request(m, (0x90700ull << 6) | ((0x80700008ull >> 6) & 63), LEVEL_L1,
                           CPF_REQ_CORR_HOP, walk_root(m), 0, 0),
         CPF_CHECK_PREDICTED);

  /* a line that shares no hash is presented, so it gets no entry before its issue */
  fill_line(line, 8, 0x80720000ull);
  cpf_model_fill(m, line, 0x600002, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  step(m);
  cpf_model_probe(m, 0x80720, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90720);
  EXPECT(t, "no tracker entry without a hash match",
         cpf_model_tracker_live(m, (0x90720ull << 6) | ((0x80720008ull >> 6) & 63)), 0);

  /* a hash twin of an issued line hits the recent-line filter in its probe cycle */
  fill_line(line, 8, (0x80720008ull ^ 0x400040ull) - 8);
  cpf_model_fill(m, line, 0x600003, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "request of the filtered line",
         cpf_model_request(m, (0x90720ull << 6) | ((0x80720008ull >> 6) & 63), LEVEL_L1,
                           CPF_REQ_CORR_DEMAND, walk_root(m), 0, 0),
         CPF_CHECK_PREDICTED);
  step(m);
  cpf_model_probe(m, (0x80720008ull ^ 0x400040ull) >> 12, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90B20);
  EXPECT(t, "hash twin of an issued line may be track-only",
         cpf_model_tracker_live(m, (0x90B20ull << 6) | (((0x80720008ull ^ 0x400040ull) >> 6) & 63)),
         1);
  cpf_model_destroy(m);
}

static int track_possible(const cpf_model_t *m, uint64_t pline) {
  int i;
  for (i = 0; i < CPF_M_MODEL_TRACKER; i++)
    if (m->track[i].valid && m->track[i].pline == pline) return m->track[i].possible;
  return -1;
}

/* a hash twin made after the other line was translated, or after it issued, surely meets it */
static void test_track_only_sure(tally_t *t) {
  cpf_model_t *m = walk_model();
  uint32_t line[16];
  uint64_t node_a = 0x80012008ull;
  uint64_t node_b = node_a ^ 0x400040ull;
  uint64_t pline_b = (0x90412ull << 6) | ((node_b >> 6) & 63);
  uint64_t node_c = 0x80720008ull;
  uint64_t node_d = node_c ^ 0x400040ull;
  uint64_t pline_d = (0x90B20ull << 6) | ((node_d >> 6) & 63);
  uint64_t before[4];
  uint64_t after[4];
  int hop = 0;
  int demand = 0;
  int i;

  /* the walk's entries stand for ones that a tree the model is sure of wrote */
  for (i = 0; i < m->ct_entries; i++) m->ct[i].uncertain = 0;
  fill_line(line, 8, node_a - 8);
  cpf_model_fill(m, line, 0x600000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  step(m);
  cpf_model_probe(m, node_a >> 12, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90012);
  step(m);
  cpf_model_corr_tally(m, before);
  fill_line(line, 8, node_b - 8);
  cpf_model_fill(m, line, 0x600001, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  step(m);
  cpf_model_probe(m, node_b >> 12, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90412);
  cpf_model_corr_tally(m, after);
  EXPECT(t, "twin made after a translation is surely track-only", track_possible(m, pline_b), 0);
  EXPECT(t, "its drop is exact", after[2] - before[2], 1);

  /* its own line continues the hop only */
  fill_line(line, 8, 0x80700000ull);
  cpf_model_fill(m, line, pline_b, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  for (i = 0; i < CPF_M_PRED_POOL; i++) {
    const cpf_m_pred_t *p = &m->pred[i];
    if (p->state != PRED_LIVE || p->vline != (0x80700008ull >> 6)) continue;
    if (p->requester == CPF_REQ_CORR_HOP && !p->ambiguous) hop = 1;
    if (p->requester == CPF_REQ_CORR_DEMAND) demand = 1;
  }
  EXPECT(t, "sure track-only fill continues the hop", hop, 1);
  EXPECT(t, "sure track-only fill starts no demand chain", demand, 0);

  /* a twin made after its line issued meets it in the recent-line filter */
  fill_line(line, 8, node_c - 8);
  cpf_model_fill(m, line, 0x600002, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  step(m);
  cpf_model_probe(m, node_c >> 12, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90720);
  EXPECT(t, "request of the first line",
         cpf_model_request(m, (0x90720ull << 6) | ((node_c >> 6) & 63), LEVEL_L1,
                           CPF_REQ_CORR_DEMAND, walk_root(m), 0, 0),
         CPF_CHECK_PREDICTED);
  step(m);
  fill_line(line, 8, node_d - 8);
  cpf_model_fill(m, line, 0x600003, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  step(m);
  cpf_model_probe(m, node_d >> 12, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90B20);
  EXPECT(t, "twin made after an issue is surely track-only", track_possible(m, pline_d), 0);
  cpf_model_destroy(m);
}

/* The walk's entries stand for ones that a tree the model is sure of wrote, and a stride
   entry of the node's line is queued and translated to page 0x90012. */
static void translated_stride_line(cpf_model_t *m, uint64_t node) {
  cpf_m_origin_t origin;
  int i;

  for (i = 0; i < m->ct_entries; i++) m->ct[i].uncertain = 0;
  memset(&origin, 0, sizeof(origin));
  origin.created = cycle_of(m);
  origin.priv = 3;
  origin.engine = ENGINE_STRIDE;
  origin.requester = CPF_REQ_STRIDE;
  origin.root = -1;
  origin.page = node >> 12;
  cpf_m_predict(m, &origin, node & ~63ull, 0, NULL);
  step(m);
  cpf_model_probe(m, node >> 12, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90012);
}

/* a hop of a line whose stride entry is already translated matches it by hash */
static void test_track_only_same_line(tally_t *t) {
  cpf_model_t *m = walk_model();
  uint32_t line[16];
  uint64_t node = 0x80012008ull;
  uint64_t pline = (0x90012ull << 6) | ((node >> 6) & 63);
  int hop = -1;
  int i;

  translated_stride_line(m, node);
  EXPECT(t, "translated stride entry gets no tracker entry", track_possible(m, pline), -1);

  /* the hop needs a response of its own after the stride entry's */
  fill_line(line, 8, node - 8);
  cpf_model_fill(m, line, 0x600000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  for (i = 0; i < CPF_M_PRED_POOL; i++)
    if (m->pred[i].state == PRED_LIVE && m->pred[i].vline == (node >> 6) && m->pred[i].hop_valid)
      hop = i;
  check(t, hop >= 0, "hop candidate of the stride line", (unsigned long long)hop, 0);
  step(m);
  cpf_model_probe(m, node >> 12, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90012);
  EXPECT(t, "hop beside a translated entry of its line may be track-only",
         track_possible(m, pline), 1);

  /* the beat consumes the possible entry, and the stride request then carries no continuation */
  fill_line(line, 8, 0x80700000ull);
  cpf_model_fill(m, line, pline, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "beat consumes the possible entry", track_possible(m, pline), -1);
  EXPECT(t, "request of the stride entry",
         cpf_model_request(m, pline, LEVEL_L1, CPF_REQ_STRIDE, 0, 0, 0), CPF_CHECK_PREDICTED);
  EXPECT(t, "its allocation after the beat is possible only", track_possible(m, pline), 1);
  cpf_model_destroy(m);
}

/* Hops of a line that carry other continuations may all be track-only beside its entry, and
   the beat may continue any of them. */
static void track_only_hops(tally_t *t, int hops) {
  static const char *const kept[] = {"the first hop's continuation is kept",
                                     "the second hop's continuation is kept",
                                     "the third hop's continuation is kept",
                                     "the fourth hop's continuation is kept"};
  cpf_model_t *m = walk_model();
  cpf_m_origin_t origin;
  cpf_m_hop_t other;
  uint32_t line[16];
  uint64_t node = 0x80012008ull;
  uint64_t pline = (0x90012ull << 6) | ((node >> 6) & 63);
  int hop = -1;
  int i;
  int h;

  translated_stride_line(m, node);

  /* other paths reach the line with the element two, four and six words further on */
  fill_line(line, 8, node - 8);
  cpf_model_fill(m, line, 0x600000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  for (i = 0; i < CPF_M_PRED_POOL; i++)
    if (m->pred[i].state == PRED_LIVE && m->pred[i].vline == (node >> 6) && m->pred[i].hop_valid)
      hop = i;
  check(t, hop >= 0, "first hop candidate of the line", (unsigned long long)hop, 0);
  if (hop < 0) {
    cpf_model_destroy(m);
    return;
  }
  memset(&origin, 0, sizeof(origin));
  origin.created = cycle_of(m);
  origin.priv = 3;
  origin.engine = ENGINE_CORR;
  origin.requester = m->pred[hop].requester;
  origin.late_report = m->pred[hop].late_report;
  origin.root = m->pred[hop].root;
  origin.root_set = -1;
  for (h = 1; h < hops; h++) {
    other = m->pred[hop].hop;
    other.offset += 16 * h;
    cpf_m_predict(m, &origin, node, 1, &other);
    step(m);
    cpf_model_probe(m, node >> 12, 0, 3);
    step(m);
    cpf_model_response(m, TLB_HIT, 0x90012);
  }

  /* one of them issues, and the beat may continue any */
  EXPECT(t, "request of a hop of the line",
         cpf_model_request(m, pline, LEVEL_L1, origin.requester, walk_root(m), 0, 0),
         CPF_CHECK_PREDICTED);
  memset(line, 0, sizeof(line));
  for (h = 0; h < hops; h++) {
    uint64_t target = 0x80700000ull + 0x40000ull * (uint64_t)h;
    line[2 + 4 * h] = (uint32_t)(target - 8);
    line[3 + 4 * h] = (uint32_t)((target - 8) >> 32);
  }
  cpf_model_fill(m, line, pline, 0, 1, origin.requester, 0, FILL_FROM_MEMORY, 0, 0, 0, 3);
  for (h = 0; h < hops; h++) {
    uint64_t target = 0x80700000ull + 0x40000ull * (uint64_t)h;
    check(t, cpf_model_predictions(m, target >> 6, CPF_REQ_CORR_HOP) > 0, kept[h], 0, 1);
  }
  cpf_model_destroy(m);
}

static void test_track_only_two_hops(tally_t *t) { track_only_hops(t, 2); }

/* a friendly chain with the lone run of an entry's other successor reaches one line four ways */
static void test_track_only_four_hops(tally_t *t) { track_only_hops(t, 4); }

/* A demand beat whose producer only an alternative tree wrote may find the block's entry at a
   saturated late counter, which the model does not follow, so its hold is possible. */
static void test_alt_demand_late_hold(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  cpf_m_alt_edge_t *a = &m->alt_edge[0];
  uint32_t line[16];
  uint64_t possible;
  uint64_t held;

  check(t, entry >= 0, "walk entry", (unsigned long long)entry, 0);
  if (entry < 0) {
    cpf_model_destroy(m);
    return;
  }
  memset(a, 0, sizeof(*a));
  a->valid = 1;
  a->cpc = m->ct[entry].cpc;
  a->pctag = m->ct[entry].pctag;
  a->ctx = m->ct[entry].ctx;
  a->priv = m->ct[entry].priv;
  a->is_load = 1;
  a->width = m->ct[entry].width;
  a->sign = m->ct[entry].sign;
  a->level = m->ct[entry].level;
  a->succ = m->ct[entry].slot[0].succ;
  a->written = cycle_of(m);
  m->alt_edges = 1;
  m->ct[entry].valid = 0;
  step(m);

  possible = m->late_held_possible;
  held = m->model_event[CPF_EV_LATE_HELD];
  fill_line(line, 8, 0x80600000ull);
  cpf_model_fill(m, line, 0x600000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  check(t, cpf_model_predictions(m, 0x80600008ull >> 6, CPF_REQ_CORR_DEMAND) > 0,
        "chain of the alternative entry allowed", 0, 1);
  EXPECT(t, "hold of the alternative entry possible", m->late_held_possible, possible + 1);
  EXPECT(t, "hold of the alternative entry not sure", m->model_event[CPF_EV_LATE_HELD], held);
  cpf_model_destroy(m);
}

static void walk_tree(cpf_model_t *m, uint64_t node) {
  int i;
  for (i = 0; i < 16; i++) {
    cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, node + 0x100, node + 8, 3, 0);
    node += 0x100;
    step(m);
  }
}

static int find_pred_level(const cpf_model_t *m, uint64_t addr, int level) {
  int i;
  for (i = 0; i < CPF_M_PRED_POOL; i++)
    if (m->pred[i].state == PRED_LIVE && m->pred[i].vline == ((addr >> 6) & 0x3FFFFFFFFFFull) &&
        m->pred[i].level == level)
      return i;
  return -1;
}

static void test_unsure_attributes(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  uint32_t line[16];
  cpf_m_hop_t trigger;
  int a;
  int b;
  int i;

  /* a tree recorded while the detector may be busy moves the entry to L2 */
  for (i = 0; i < CPF_M_CAND; i++)
    if (m->cand[i].valid && m->cand[i].cpc == WALK_CPC) m->cand[i].level = LEVEL_L2;
  m->busy_until = m->cycle + 1000;
  walk_tree(m, 0x80020000ull);
  EXPECT(t, "level of the unsure tree", m->ct[entry].level, LEVEL_L2);
  EXPECT(t, "old level kept as possible", m->ct[entry].level_alt_valid && m->ct[entry].level_alt == LEVEL_L1, 1);

  /* a demand start runs at both levels, and only the L1 chain carries a hop */
  fill_line(line, 8, 0x80730000ull);
  cpf_model_fill(m, line, 0x700000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  a = find_pred_level(m, 0x80730008ull, LEVEL_L1);
  b = find_pred_level(m, 0x80730008ull, LEVEL_L2);
  check(t, a >= 0 && b >= 0, "chains of both levels predicted", (unsigned long long)a,
        (unsigned long long)b);
  if (a >= 0) EXPECT(t, "L1 chain carries a hop and is not required", m->pred[a].hop_valid && m->pred[a].ambiguous, 1);
  if (b >= 0) EXPECT(t, "L2 chain carries no hop and is not required", !m->pred[b].hop_valid && m->pred[b].ambiguous, 1);

  /* a tree that both record settles the level */
  cpf_model_commit(m, REC_TRAP, 0, 0, 0, 0, 0, 0, 0, 3, 0);
  m->busy_until = 0;
  m->late_close = 0;
  for (i = 0; i < CPF_M_CAND; i++)
    if (m->cand[i].valid && m->cand[i].cpc == WALK_CPC) m->cand[i].use_low = m->cand[i].use;
  for (i = 0; i < 2 * CPF_M_SETTLE; i++) step(m);
  walk_tree(m, 0x80040000ull);
  check(t, m->ct[entry].level_settled <= m->cycle + CPF_M_SETTLE, "sure tree settles the level",
        (unsigned long long)m->ct[entry].level_settled, (unsigned long long)m->cycle);
  for (i = 0; i < 2 * CPF_M_SETTLE; i++) step(m);
  fill_line(line, 8, 0x80740000ull);
  cpf_model_fill(m, line, 0x700001, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "settled entry runs at its own level only", find_pred_level(m, 0x80740008ull, LEVEL_L1), -1);

  /* a friendly flag that an unsure tree set may find no trigger in the block */
  memset(&m->histogram.entry[0], 0, sizeof(m->histogram.entry[0]));
  m->histogram.entry[0].valid = 1;
  m->histogram.entry[0].cpc = WALK_CPC;
  m->histogram.entry[0].count[1] = 4;
  m->ct[entry].friendly = 1;
  m->ct[entry].level_alt_valid = 0;
  EXPECT(t, "friendly capture", cpf_m_friendly_capture(m, WALK_CPC, 0, 3, &trigger), 1);
  m->ct[entry].level_alt_valid = 1;
  m->ct[entry].friendly_alt = 0;
  m->ct[entry].level_settled = ~0ull;
  EXPECT(t, "capture from an unsure friendly flag", cpf_m_friendly_capture(m, WALK_CPC, 0, 3, &trigger), 2);
  m->ct[entry].friendly = 0;
  m->ct[entry].friendly_alt = 1;
  EXPECT(t, "capture from a friendly flag the block may keep",
         cpf_m_friendly_capture(m, WALK_CPC, 0, 3, &trigger), 2);
  cpf_model_destroy(m);
}

/* three friendly loads of one commit cycle count two words, the next cycle counts again */
static void test_histogram_lanes(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint32_t total = 0;
  int i;
  int k;
  step(m);
  m->cand[0].valid = 1;
  m->cand[0].cpc = WALK_CPC;
  m->cand[0].friendly = 1;
  for (i = 0; i < 3; i++)
    cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, 0, 0x80010000ull + 8 * (uint64_t)i, 3, 0);
  EXPECT(t, "counted in the cycle after the commit", m->histogram.entry[0].valid, 0);
  step(m);
  for (k = 0; k < 8; k++) total += m->histogram.entry[0].count[k];
  EXPECT(t, "two lanes of a commit cycle counted", total, 2);
  EXPECT(t, "third lane not counted", m->histogram.entry[0].count[2], 0);
  cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, 0, 0x80010010ull, 3, 0);
  step(m);
  EXPECT(t, "next cycle counted", m->histogram.entry[0].count[2], 1);
  cpf_model_destroy(m);
}

/* The entry taken in one cycle still holds its old key for the loads of the next, so a load of
   that key is lost there and allocates nothing. */
static void test_histogram_taken_key(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t other_pc = WALK_PC + 0x40;
  uint32_t other_cpc = cpf_model_cpc(other_pc);
  int held = 0;
  int i;
  step(m);
  m->cand[0].valid = 1;
  m->cand[0].cpc = WALK_CPC;
  m->cand[0].friendly = 1;
  m->cand[1].valid = 1;
  m->cand[1].cpc = other_cpc;
  m->cand[1].friendly = 1;
  for (i = 0; i < CPF_M_HISTOGRAM; i++) {
    cpf_m_histogram_t *e = &m->histogram.entry[i];
    memset(e, 0, sizeof(*e));
    e->valid = 1;
    e->cpc = i == 3 ? WALK_CPC : 0x300u + (uint32_t)i;
    e->count[0] = i == 3 ? 1 : 5;
  }
  cpf_model_commit(m, REC_INSN, other_pc, WALK_LD, 10, 10, 0, 0, 0x80010008ull, 3, 0);
  step(m);
  EXPECT(t, "new key takes the lowest total", m->histogram.entry[3].cpc, other_cpc);
  cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, 0, 0x80010010ull, 3, 0);
  step(m);
  EXPECT(t, "load of the key taken in the cycle before allocates nothing",
         m->histogram.entry[0].cpc, 0x300);
  EXPECT(t, "load of the key taken in the cycle before makes no view", m->histogram_views, 0);
  for (i = 0; i < CPF_M_HISTOGRAM; i++)
    if (m->histogram.entry[i].valid && m->histogram.entry[i].cpc == WALK_CPC) held++;
  EXPECT(t, "load of the key taken in the cycle before is lost", held, 0);
  EXPECT(t, "new key keeps its count", m->histogram.entry[3].count[1], 1);
  cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, 0, 0x80010010ull, 3, 0);
  step(m);
  EXPECT(t, "a later load of that key takes the lowest total again", m->histogram.entry[3].cpc,
         WALK_CPC);
  cpf_model_destroy(m);
}

/* the views of the offset histogram around a selection, each counted, halved and replaced
   on its own, and a trigger that takes the mask of any of them */
#define HIST_OLD_CPC 0x121
#define HIST_NEW_CPC 0x123

static void hist_load(cpf_model_t *m, uint32_t cpc, uint64_t addr) {
  uint64_t pc = WALK_PC;
  while (cpf_model_cpc(pc) != cpc) pc += 4;
  cpf_model_commit(m, REC_INSN, pc, WALK_LD, 12, 12, 0, 0, addr, 3, 0);
}

static const cpf_m_histogram_t *hist_entry(const cpf_m_histogram_view_t *v, uint32_t cpc) {
  int i;
  for (i = 0; i < CPF_M_HISTOGRAM; i++)
    if (v->entry[i].valid && v->entry[i].cpc == cpc && v->entry[i].ctx == 0) return &v->entry[i];
  return NULL;
}

/* a scan that ends in this cycle, from candidates old_cpc to new_cpc, both friendly */
static void hist_select(cpf_model_t *m, uint32_t old_cpc, uint32_t new_cpc) {
  memset(m->cand_old, 0, sizeof(m->cand_old));
  memset(m->cand, 0, sizeof(m->cand));
  m->cand_old[0].valid = 1;
  m->cand_old[0].cpc = old_cpc;
  m->cand_old[0].friendly = 1;
  m->cand[0].valid = 1;
  m->cand[0].cpc = new_cpc;
  m->cand[0].friendly = 1;
  m->epoch_seen = 1;
  m->selecting = 0;
  m->epoch_end = m->cycle - CPF_M_SAMPLE;
  cpf_m_histogram_fork(m);
}

static void test_histogram_views(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  const cpf_m_histogram_t *h;
  cpf_m_hop_t trigger;
  uint64_t settled;
  int held;
  int i;
  int k;

  cpf_model_apb(m, 1, CPF_REG_EXTRACT, 10u << CPF_EXTRACT_OFFSET_DIV_SHIFT, 0, 0);
  step(m);
  m->ct[entry].friendly = 1;
  m->ct[entry].level_alt_valid = 0;
  memset(&m->histogram, 0, sizeof(m->histogram));
  m->histogram_views = 0;

  /* a selection that keeps the friendly producers needs no other view */
  hist_select(m, WALK_CPC, WALK_CPC);
  EXPECT(t, "same friendly candidates fork no view", m->histogram_views, 0);

  /* a load of a candidate that only the old selection holds counts in the views that have
     not switched yet */
  hist_select(m, WALK_CPC, HIST_NEW_CPC);
  EXPECT(t, "scan end forks a view on the old candidates", m->histogram_views, 1);
  settled = m->epoch_end + CPF_M_CAND_SETTLE;
  hist_load(m, WALK_CPC, 0x80020008ull);
  step(m);
  EXPECT(t, "the model does not count the old candidate's load", hist_entry(&m->histogram, WALK_CPC) == NULL, 1);
  held = 0;
  for (i = 0; i < m->histogram_views; i++) {
    h = hist_entry(&m->histogram_view[i], WALK_CPC);
    if (h != NULL && h->count[1] == 1) held++;
  }
  EXPECT(t, "the views that still match the old candidates count it", held, 2);
  m->ct[entry].uncertain = 0;
  EXPECT(t, "trigger from another view's mask is possible",
         cpf_m_friendly_capture(m, WALK_CPC, 0, 3, &trigger), 2);
  EXPECT(t, "with that view's word", trigger.mask, 1u << 1);
  EXPECT(t, "the word is allowed at the issue", cpf_m_friendly_masks(m, WALK_CPC, 0, m->cycle), 1u << 1);

  /* each view halves at its own overflow */
  for (i = 0; i < 15; i++) {
    hist_load(m, WALK_CPC, 0x80020008ull);
    step(m);
  }
  held = -1;
  for (i = 0; i < m->histogram_views; i++) {
    h = hist_entry(&m->histogram_view[i], WALK_CPC);
    if (h != NULL && m->histogram_view[i].old_cands) held = (int)h->count[1];
  }
  EXPECT(t, "the old view halves before its sixteenth count", held, 8);

  /* from the settle on, every view matches the new candidates */
  while (m->cycle + 1 < settled) step(m);
  k = m->histogram_views;
  step(m);
  held = 0;
  for (i = 0; i < m->histogram_views; i++) held |= m->histogram_view[i].old_cands;
  EXPECT(t, "no view matches the old candidates after the settle", held, 0);
  hist_load(m, WALK_CPC, 0x80020010ull);
  step(m);
  held = 0;
  for (i = 0; i < m->histogram_views; i++) {
    h = hist_entry(&m->histogram_view[i], WALK_CPC);
    if (h != NULL && h->count[2] != 0) held++;
  }
  EXPECT(t, "a load after the settle counts in no view", held, 0);
  check(t, m->histogram_views > 0 && m->histogram_views <= k, "views kept past the settle",
        (unsigned long long)m->histogram_views, (unsigned long long)k);
  cpf_model_destroy(m);

  /* The model replaces the entry of the lowest total for a new candidate's load that the
     block may still match against the old candidates, and then keeps the entry itself. */
  m = walk_model();
  entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  cpf_model_apb(m, 1, CPF_REG_EXTRACT, 10u << CPF_EXTRACT_OFFSET_DIV_SHIFT, 0, 0);
  step(m);
  m->ct[entry].friendly = 1;
  m->ct[entry].level_alt_valid = 0;
  memset(&m->histogram, 0, sizeof(m->histogram));
  m->histogram_views = 0;
  for (i = 0; i < CPF_M_HISTOGRAM; i++) {
    cpf_m_histogram_t *e = &m->histogram.entry[i];
    e->valid = 1;
    e->cpc = i == 3 ? WALK_CPC : 0x200 + (uint32_t)i;
    e->count[3] = i == 3 ? 2 : 6;
  }
  hist_select(m, HIST_OLD_CPC, HIST_NEW_CPC);
  hist_load(m, HIST_NEW_CPC, 0x80030000ull);
  step(m);
  EXPECT(t, "the model replaces the lowest total", hist_entry(&m->histogram, WALK_CPC) == NULL, 1);
  held = 0;
  for (i = 0; i < m->histogram_views; i++) held += hist_entry(&m->histogram_view[i], WALK_CPC) != NULL;
  EXPECT(t, "the old view and its switched twin keep it", held, 2);
  m->ct[entry].uncertain = 0;
  EXPECT(t, "its trigger is possible", cpf_m_friendly_capture(m, WALK_CPC, 0, 3, &trigger), 2);
  EXPECT(t, "with the kept word", trigger.mask, 1u << 3);

  /* Views past the limit are merged. The merged counts make the trigger unsure, and a key
     that the view it is merged into does not hold becomes a ghost. */
  memset(&m->histogram, 0, sizeof(m->histogram));
  m->histogram.entry[0].valid = 1;
  m->histogram.entry[0].cpc = WALK_CPC;
  m->histogram.entry[0].count[0] = 9;
  EXPECT(t, "a single view gives a sure trigger", (m->histogram_views = 0, cpf_m_friendly_capture(m, WALK_CPC, 0, 3, &trigger)), 1);
  EXPECT(t, "with its own word", trigger.mask, 1u);
  for (i = 0; i < CPF_M_HISTOGRAM_VIEWS; i++) {
    m->histogram_view[i] = m->histogram;
    m->histogram_view[i].old_cands = 1;
    m->histogram_view[i].entry[0].count[4] = 1 + (uint32_t)i / 8;
    m->histogram_view[i].entry[0].count[5] = 1 + (uint32_t)i % 8;
    m->histogram_view[i].entry[1].valid = 1;
    m->histogram_view[i].entry[1].cpc = 0x300 + (uint32_t)i;
    m->histogram_view[i].entry[1].count[6] = 3;
  }
  m->histogram_views = CPF_M_HISTOGRAM_VIEWS;
  m->histogram_merged = 0;
  step(m);
  EXPECT(t, "switched views past the limit merge", m->histogram_merged, CPF_M_HISTOGRAM_VIEWS);
  EXPECT(t, "into the model's view", m->histogram.lossy, 1);
  EXPECT(t, "which makes its trigger unsure", cpf_m_friendly_capture(m, WALK_CPC, 0, 3, &trigger), 2);
  check(t, (cpf_m_friendly_masks(m, WALK_CPC, 0, m->cycle) & 0x30u) == 0x30u, "merged words allowed",
        cpf_m_friendly_masks(m, WALK_CPC, 0, m->cycle), 0x31);
  EXPECT(t, "a key that the model's view lacks is a ghost",
         cpf_m_friendly_masks(m, 0x300 + CPF_M_HISTOGRAM_VIEWS - 1, 0, m->cycle), 1u << 6);
  cpf_model_destroy(m);

  /* an entry whose range reaches below the lowest total of another may be taken instead */
  m = walk_model();
  memset(&m->histogram, 0, sizeof(m->histogram));
  m->histogram_views = 0;
  for (i = 0; i < CPF_M_HISTOGRAM; i++) {
    m->histogram.entry[i].valid = 1;
    m->histogram.entry[i].cpc = 0x200 + (uint32_t)i;
    m->histogram.entry[i].count[3] = i == 3 ? 2 : 6;
  }
  m->histogram.entry[7].count[3] = 1;
  m->histogram.entry[7].spread[3] = 4;
  hist_select(m, HIST_NEW_CPC, HIST_NEW_CPC);
  hist_load(m, HIST_NEW_CPC, 0x80030000ull);
  step(m);
  EXPECT(t, "the model's view takes the lowest total", hist_entry(&m->histogram, 0x207) == NULL, 1);
  EXPECT(t, "and a new view the entry whose range reaches it", m->histogram_views, 1);
  EXPECT(t, "which keeps the other",
         hist_entry(&m->histogram_view[0], 0x203) == NULL && hist_entry(&m->histogram_view[0], 0x207) != NULL, 1);
  cpf_model_destroy(m);

  /* views that hold the same keys are kept as one, whose counts span both */
  m = walk_model();
  memset(&m->histogram, 0, sizeof(m->histogram));
  m->histogram.entry[0].valid = 1;
  m->histogram.entry[0].cpc = WALK_CPC;
  m->histogram.entry[0].count[2] = 4;
  m->histogram_view[0] = m->histogram;
  m->histogram_view[0].entry[0].count[2] = 9;
  m->histogram_views = 1;
  step(m);
  EXPECT(t, "views of the same keys are kept as one", m->histogram_views, 0);
  EXPECT(t, "whose count spans both", m->histogram.entry[0].count[2] * 16 + m->histogram.entry[0].spread[2], 4 * 16 + 5);
  cpf_model_destroy(m);
}

/* a lookup that matches two entries, each written only by trees the model is unsure of, may
   find one of them alone in the block */
static void test_double_match_unsure(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  int twin = entry ^ 1;
  uint32_t line[16];
  int pass;
  int k;

  m->ct[entry].conf = 3;
  m->ct[entry].conf_low = 3;
  m->ct[entry].conf_high = 3;
  m->ct[twin] = m->ct[entry];
  m->ct[twin].pctag ^= 1;
  for (pass = 0; pass < 2; pass++) {
    uint64_t base = 0x807A0000ull + ((uint64_t)pass << 16);
    m->ct[entry].alias = 0;
    m->ct[entry].alias_unsure = 0;
    m->ct[twin].alias = 0;
    m->ct[twin].alias_unsure = 0;
    m->ct[entry].uncertain = pass == 0;
    m->ct[entry].sure_written = pass == 0 ? 0 : m->cycle;
    m->ct[twin].uncertain = 1;
    m->ct[twin].sure_written = 0;
    fill_line(line, 8, base);
    cpf_model_fill(m, line, base >> 12 & 0xFFFFFF, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
    k = find_pred(m, base + 8);
    check(t, k >= 0 && m->pred[k].guess, pass == 0 ? "either unsure entry alone starts an allowed chain"
                                                  : "the sure entry alone starts an allowed chain",
          (unsigned long long)k, 0);
    EXPECT(t, "the mark is only possible", m->ct[entry].alias && m->ct[entry].alias_unsure, 1);
    for (k = 0; k < 2 * CPF_M_SETTLE; k++) step(m);
  }

  /* two entries that the block surely holds start nothing and mark for sure */
  m->ct[entry].alias = 0;
  m->ct[twin].alias = 0;
  m->ct[twin].uncertain = 0;
  m->ct[twin].sure_written = m->cycle;
  fill_line(line, 8, 0x807C0000ull);
  cpf_model_fill(m, line, 0x7C0000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "two sure entries start nothing", find_pred(m, 0x807C0008ull), -1);
  EXPECT(t, "and mark for sure", m->ct[entry].alias && !m->ct[entry].alias_unsure, 1);
  cpf_model_destroy(m);
}

/* An edge write into a marked entry that only unsure trees wrote may allocate the entry fresh
   in the block, without the mark. */
static void test_mark_fresh_write(tally_t *t) {
  int pass;
  for (pass = 0; pass < 2; pass++) {
    cpf_model_t *m = walk_model();
    int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
    int i;
    cpf_model_commit(m, REC_TRAP, 0, 0, 0, 0, 0, 0, 0, 3, 0);
    m->busy_until = 0;
    m->late_close = 0;
    for (i = 0; i < 2 * CPF_M_SETTLE; i++) step(m);
    m->ct[entry].alias = 1;
    m->ct[entry].alias_unsure = 0;
    m->ct[entry].uncertain = 1;
    m->ct[entry].sure_written = pass == 0 ? 0 : 1;
    walk_tree(m, 0x80050000ull);
    check(t, m->ct[entry].written + 16 >= m->cycle, "the tree writes the entry",
          (unsigned long long)m->ct[entry].written, (unsigned long long)m->cycle);
    EXPECT(t, pass == 0 ? "write into an entry of unsure trees leaves the mark possible"
                        : "write into an entry a sure tree wrote keeps the mark sure",
           m->ct[entry].alias && m->ct[entry].alias_unsure, pass == 0);
    cpf_model_destroy(m);
  }
}

/* two stores of one key a cycle apart leave both old footprints possible */
static void test_pattern_restore(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t region = 0x80600000ull;
  int i;
  step(m);
  for (i = 0; i < CPF_M_SPATIAL_GEN; i++) {
    m->generation[i].valid = 1;
    m->generation[i].tag = (uint32_t)(i + 1);
    m->generation[i].cpc = i < 2 ? 0x2E : 0x100 + (uint32_t)i;
    m->generation[i].offset = 0;
    m->generation[i].footprint = 1;
  }
  m->pattern_next[5].valid = 1;
  m->pattern_next[5].cpc = 0x2E;
  m->pattern_next[5].offset = 0;
  m->pattern_next[5].footprint = 0x101;
  m->pattern_next[5].stored = 1;
  step(m);
  cpf_model_demand(m, 0x99, 0x80200000ull, 1);
  step(m);
  cpf_model_demand(m, 0x99, 0x80300000ull, 1);
  step(m);
  EXPECT(t, "own-line footprint updates its key", m->pattern[5].footprint, 1);
  cpf_model_demand(m, 0x2E, region, 1);
  EXPECT(t, "line of the version before both stores is possible",
         cpf_model_predictions(m, (region >> 6) + 8, CPF_REQ_SPATIAL), 1);
  cpf_model_destroy(m);
}

static void steps(cpf_model_t *m, int count) {
  int i;
  for (i = 0; i < count; i++) step(m);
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
  for (i = 0; i < 2; i++) step(m);
  /* distance 12, degree 2: lines at +1536 and +1664 from the last access */
  EXPECT(t, "stride candidate k=0", cpf_model_predictions(m, (base + 384 + 1536) >> 6, ENGINE_STRIDE), 1);
  EXPECT(t, "stride candidate k=1", cpf_model_predictions(m, (base + 384 + 1664) >> 6, ENGINE_STRIDE), 1);

  /* an enable written in the cycle after the access still applies to its trigger */
  cpf_model_apb(m, 1, CPF_REG_CTRL, CPF_CTRL_RESET & ~(1u << (1 + ENGINE_STRIDE)), 0, 0);
  step(m);
  cpf_model_demand(m, 0x55, base + 512, 1);
  step(m);
  cpf_model_apb(m, 1, CPF_REG_CTRL, CPF_CTRL_RESET, 0, 0);
  steps(m, 2);
  EXPECT(t, "stride enable read after the access", cpf_model_predictions(m, (base + 512 + 1664) >> 6, ENGINE_STRIDE), 1);

  /* and one cleared in that cycle stops it */
  cpf_model_demand(m, 0x55, base + 640, 1);
  step(m);
  cpf_model_apb(m, 1, CPF_REG_CTRL, CPF_CTRL_RESET & ~(1u << (1 + ENGINE_STRIDE)), 0, 0);
  steps(m, 2);
  EXPECT(t, "stride disable read after the access", cpf_model_predictions(m, (base + 640 + 1664) >> 6, ENGINE_STRIDE), 0);
  cpf_model_destroy(m);
}

/* a privilege change that a later lane of the same cycle undoes discards no work */
static void test_undone_priv(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t base = 0x80400000ull;
  uint64_t line = (base + 384 + 1536) >> 6;
  uint64_t pline = (0x90777ull << 6) | (line & 63);
  int i;
  step(m);
  for (i = 0; i < 4; i++) {
    cpf_model_demand(m, 0x55, base + 128 * (uint64_t)i, 1);
    step(m);
  }
  steps(m, 2);
  EXPECT(t, "stride candidate before the privilege records",
         cpf_model_predictions(m, line, ENGINE_STRIDE), 1);
  cpf_model_commit(m, REC_INSN, 0x1000, 0x13, 0, 0, 0, 0, 0, 0, 0);
  cpf_model_commit(m, REC_INSN, 0x1004, 0x13, 0, 0, 0, 0, 0, 3, 0);
  for (i = 0; i < 6; i++) step(m);
  cpf_model_probe(m, line >> 6, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90777ull);
  EXPECT(t, "undone privilege change keeps the candidate",
         cpf_model_request(m, pline, LEVEL_L1, CPF_REQ_STRIDE, 5, 0, 0), CPF_CHECK_PREDICTED);

  /* a change that stands at the end of the cycle discards it */
  cpf_model_demand(m, 0x55, base + 512, 1);
  step(m);
  step(m);
  line = (base + 512 + 1664) >> 6;
  pline = (0x90777ull << 6) | (line & 63);
  cpf_model_commit(m, REC_INSN, 0x1000, 0x13, 0, 0, 0, 0, 0, 0, 0);
  step(m);
  cpf_model_commit(m, REC_INSN, 0x1004, 0x13, 0, 0, 0, 0, 0, 3, 0);
  for (i = 0; i < 6; i++) step(m);
  cpf_model_probe(m, line >> 6, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90777ull);
  EXPECT(t, "standing privilege change discards the candidate",
         cpf_model_request(m, pline, LEVEL_L1, CPF_REQ_STRIDE, 5, 0, 0), CPF_CHECK_DISCARDED);
  cpf_model_destroy(m);
}

/* an untranslated entry demoted to L2 leaves at L1 when a hop candidate of its line attaches */
static void test_attach_raise(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t base = 0x80400000ull;
  uint64_t line = (base + 384 + 1536) >> 6;
  uint64_t pline = (0x90777ull << 6) | (line & 63);
  cpf_m_origin_t origin;
  cpf_m_hop_t hop;
  int i;
  cpf_model_pressure(m, 3);
  step(m);
  for (i = 0; i < 4; i++) {
    cpf_model_demand(m, 0x55, base + 128 * (uint64_t)i, 1);
    step(m);
  }
  step(m);
  cpf_model_probe(m, line >> 6, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90777ull);
  EXPECT(t, "demoted stride candidate refused at L1 without a hop",
         cpf_model_request(m, pline, LEVEL_L1, CPF_REQ_STRIDE, 5, 0, 0), CPF_CHECK_LEVEL);

  line = (base + 384 + 1664) >> 6;
  pline = (0x90777ull << 6) | (line & 63);
  memset(&origin, 0, sizeof(origin));
  memset(&hop, 0, sizeof(hop));
  origin.created = m->cycle;
  origin.priv = 3;
  origin.level = LEVEL_L1;
  origin.engine = ENGINE_CORR;
  origin.requester = CPF_REQ_CORR_DEMAND;
  origin.root = -1;
  origin.page = line >> 6;
  cpf_m_predict(m, &origin, line << 6, 1, &hop);
  EXPECT(t, "demoted stride candidate raised to L1 by an attached hop",
         cpf_model_request(m, pline, LEVEL_L1, CPF_REQ_STRIDE, 5, 0, 0), CPF_CHECK_PREDICTED);
  cpf_model_destroy(m);
}

/* a stride load trained on a page, so that every further access of it triggers */
static uint64_t stride_train(cpf_model_t *m, uint32_t cpc, uint64_t page) {
  int i;
  for (i = 0; i < 3; i++) {
    cpf_model_demand(m, (int)cpc, page + 64 * (uint64_t)i, 1);
    step(m);
  }
  return page + 192;
}

/* predictions for the second candidate of an access at stride 64 and distance 12, a line that
   the access before it does not offer */
static int stride_candidate(cpf_model_t *m, uint64_t addr) {
  return cpf_model_predictions(m, (addr >> 6) + 13, CPF_REQ_STRIDE);
}

/* predictions for the first candidate, which a probe does not make */
static int stride_first_candidate(cpf_model_t *m, uint64_t addr) {
  return cpf_model_predictions(m, (addr >> 6) + 12, CPF_REQ_STRIDE);
}


static void test_load_usefulness_counter(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  int zero = 0;
  int i;
  step(m);
  EXPECT(t, "load counter after reset", m->load_use[5], CPF_M_LOAD_USE_RESET);
  for (i = 0; i < CPF_M_LOADS; i++)
    if (m->load_probe_count[i] == 0) zero++;
  EXPECT(t, "every probe count 0 after reset", zero, CPF_M_LOADS);

  /* an issue at edge a is in the counter from the start of edge a+1 */
  cpf_model_request(m, 0x1000, LEVEL_L1, CPF_REQ_STRIDE, 5, 0, 0);
  EXPECT(t, "issue not yet applied", m->load_use[5], 8);
  step(m);
  EXPECT(t, "issue costs one", m->load_use[5], 7);
  cpf_model_request(m, 0x1001, LEVEL_L2, CPF_REQ_STRIDE, 5, 0, 0);
  cpf_model_request(m, 0x1002, LEVEL_L1, CPF_REQ_STRIDE, 5, 0, 1);
  step(m);
  EXPECT(t, "L2 issue costs one, a cancelled transfer nothing", m->load_use[5], 6);

  /* used events of both levels, and events that change nothing */
  cpf_model_feedback(m, 0, 0, CPF_REQ_STRIDE, 5);
  cpf_model_feedback(m, 1, 0, CPF_REQ_STRIDE, 5);
  step(m);
  EXPECT(t, "used lines of both levels earn two each", m->load_use[5], 10);
  cpf_model_feedback(m, 0, 1, CPF_REQ_STRIDE, 5);
  cpf_model_feedback(m, 1, 0, CPF_REQ_STREAM, 5);
  cpf_model_request(m, 0x1003, LEVEL_L1, CPF_REQ_STREAM, 0, 0, 0);
  step(m);
  EXPECT(t, "unused evictions and other requesters change nothing", m->load_use[5], 10);
  EXPECT(t, "other loads keep their counters", m->load_use[6], 8);

  /* one cycle's changes are summed before the limits apply */
  m->load_use[5] = 2;
  for (i = 0; i < 3; i++)
    cpf_model_request(m, 0x1010 + (uint64_t)i, LEVEL_L1, CPF_REQ_STRIDE, 5, 0, 0);
  cpf_model_feedback(m, 0, 0, CPF_REQ_STRIDE, 5);
  step(m);
  EXPECT(t, "three issues and a use from 2", m->load_use[5], 1);
  m->load_use[5] = 61;
  cpf_model_feedback(m, 0, 0, CPF_REQ_STRIDE, 5);
  cpf_model_feedback(m, 1, 0, CPF_REQ_STRIDE, 5);
  cpf_model_request(m, 0x1020, LEVEL_L1, CPF_REQ_STRIDE, 5, 0, 0);
  step(m);
  EXPECT(t, "held at 63", m->load_use[5], 63);
  m->load_use[5] = 0;
  cpf_model_request(m, 0x1021, LEVEL_L1, CPF_REQ_STRIDE, 5, 0, 0);
  step(m);
  EXPECT(t, "held at 0", m->load_use[5], 0);

  /* a flush leaves the table */
  cpf_model_commit(m, REC_FLUSH, 0, 0, 0, 0, 0, 0, 0, 3, 0);
  step(m);
  EXPECT(t, "flush leaves the counters", m->load_use[6], 8);
  cpf_model_destroy(m);
}

static void test_load_usefulness_probe(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t addr;
  uint64_t other;
  int silenced = 0;
  int made = 0;
  int i;
  step(m);
  addr = stride_train(m, 0x57, 0x80410000ull);

  /* an issue at the edge of the access is seen by its trigger, and takes 1 to 0 */
  m->load_use[7] = 1;
  cpf_model_demand(m, 0x57, addr, 1);
  cpf_model_request(m, 0x2000, LEVEL_L1, CPF_REQ_STRIDE, 7, 0, 0);
  steps(m, 3);
  EXPECT(t, "trigger at 0 is silenced", stride_candidate(m, addr), 0);
  EXPECT(t, "silenced trigger counted", m->model_event[CPF_EV_LOAD_SILENCED], 1);
  EXPECT(t, "probe count after one silenced trigger", m->load_probe_count[7], 1);
  EXPECT(t, "other entries keep their probe counts", m->load_probe_count[8], 0);

  /* 62 more are silenced, then the 64th trigger is a probe */
  for (i = 0; i < 63; i++) {
    addr += 64;
    cpf_model_demand(m, 0x57, addr, 1);
    steps(m, 3);
    if (stride_candidate(m, addr) != 0) made++;
    else silenced++;
  }
  EXPECT(t, "silenced triggers before the probe", silenced, 62);
  EXPECT(t, "one probe among them", made, 1);
  EXPECT(t, "probe makes its last candidate", stride_candidate(m, addr), 1);
  EXPECT(t, "probe makes no first candidate", stride_first_candidate(m, addr), 0);
  EXPECT(t, "probe clears the probe count", m->load_probe_count[7], 0);
  EXPECT(t, "silenced count before the probe", m->model_event[CPF_EV_LOAD_SILENCED], 63);

  /* a used event at the edge of the access lifts the counter in time */
  addr += 64;
  cpf_model_demand(m, 0x57, addr, 1);
  cpf_model_feedback(m, 1, 0, CPF_REQ_STRIDE, 7);
  steps(m, 3);
  EXPECT(t, "used line at the access edge lets it issue", stride_candidate(m, addr), 1);
  EXPECT(t, "counter after the use and the access", m->load_use[7], 2);

  /* an issue one edge after the access is not seen */
  m->load_use[7] = 1;
  addr += 64;
  cpf_model_demand(m, 0x57, addr, 1);
  step(m);
  cpf_model_request(m, 0x2001, LEVEL_L1, CPF_REQ_STRIDE, 7, 0, 0);
  steps(m, 2);
  EXPECT(t, "issue one edge later is not seen", stride_candidate(m, addr), 1);
  EXPECT(t, "probe count unchanged by a trigger above 0", m->load_probe_count[7], 0);

  /* both lanes of one entry in one cycle: lane 0 takes its probe count to 63, lane 1 probes */
  other = stride_train(m, 0x67, 0x80420000ull);
  m->load_use[7] = 0;
  m->load_probe_count[7] = 62;
  addr += 64;
  cpf_model_demand_peer(m, 0x67, other, 1);
  cpf_model_demand(m, 0x57, addr, 1);
  cpf_model_demand(m, 0x67, other, 1);
  steps(m, 3);
  EXPECT(t, "lane 0 silenced", stride_candidate(m, addr), 0);
  EXPECT(t, "lane 1 sees lane 0's probe count and probes", stride_candidate(m, other), 1);
  EXPECT(t, "probe count after the lane 1 probe", m->load_probe_count[7], 0);

  /* lanes of two entries in one cycle: lane 1 sees its own probe count */
  other = stride_train(m, 0x58, 0x80424000ull);
  m->load_use[8] = 0;
  m->load_probe_count[7] = 62;
  m->load_probe_count[8] = 62;
  addr += 64;
  cpf_model_demand_peer(m, 0x58, other, 1);
  cpf_model_demand(m, 0x57, addr, 1);
  cpf_model_demand(m, 0x58, other, 1);
  steps(m, 3);
  EXPECT(t, "lane 0 of one entry silenced", stride_candidate(m, addr), 0);
  EXPECT(t, "lane 1 of another entry silenced", stride_candidate(m, other), 0);
  EXPECT(t, "lane 0's probe count", m->load_probe_count[7], 63);
  EXPECT(t, "lane 1's probe count", m->load_probe_count[8], 63);
  cpf_model_destroy(m);
}

/* Two silenced loads trigger in turn. Each probes at the 64th silenced trigger of its own,
   where a count shared by both would give every probe to the second. */
static void test_load_usefulness_alternate(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t addr[2];
  int cpc[2] = {0x53, 0x55};
  int probes[2] = {0, 0};
  int first[2] = {0, 0};
  int round;
  int k;
  step(m);
  addr[0] = stride_train(m, (uint32_t)cpc[0], 0x80470000ull);
  addr[1] = stride_train(m, (uint32_t)cpc[1], 0x80480000ull);
  m->load_use[3] = 0;
  m->load_use[5] = 0;

  for (round = 0; round < 2 * CPF_M_LOAD_PROBE_TURN + 2; round++) {
    for (k = 0; k < 2; k++) {
      cpf_model_demand(m, cpc[k], addr[k], 1);
      steps(m, 3);
      if (stride_candidate(m, addr[k]) != 0) {
        if (probes[k] == 0) first[k] = round + 1;
        probes[k]++;
      }
      addr[k] += 64;
    }
  }
  EXPECT(t, "first load probes at its 64th silenced trigger", first[0], 64);
  EXPECT(t, "second load probes at its 64th silenced trigger", first[1], 64);
  EXPECT(t, "first load probes twice in 128 triggers", probes[0], 2);
  EXPECT(t, "second load probes twice in 128 triggers", probes[1], 2);
  EXPECT(t, "first load's probe count", m->load_probe_count[3], 0);
  EXPECT(t, "second load's probe count", m->load_probe_count[5], 0);
  EXPECT(t, "silenced triggers of both", m->model_event[CPF_EV_LOAD_SILENCED], 2 * 126);
  cpf_model_destroy(m);
}

static void test_load_usefulness_drops(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t addr;
  uint64_t silenced;
  step(m);
  addr = stride_train(m, 0x59, 0x80430000ull);
  m->load_use[9] = 0;
  m->load_probe_count[9] = 3;

  /* a flush one edge after the access drops the trigger unjudged */
  silenced = m->model_event[CPF_EV_LOAD_SILENCED];
  cpf_model_demand(m, 0x59, addr, 1);
  step(m);
  cpf_model_commit(m, REC_FLUSH, 0, 0, 0, 0, 0, 0, 0, 3, 0);
  steps(m, 2);
  EXPECT(t, "flushed trigger is not counted", m->model_event[CPF_EV_LOAD_SILENCED], silenced);
  EXPECT(t, "flushed trigger leaves the probe count", m->load_probe_count[9], 3);

  /* a flush two edges after it comes after the judgement */
  addr += 64;
  cpf_model_demand(m, 0x59, addr, 1);
  steps(m, 2);
  cpf_model_commit(m, REC_FLUSH, 0, 0, 0, 0, 0, 0, 0, 3, 0);
  step(m);
  EXPECT(t, "trigger judged before a later flush", m->model_event[CPF_EV_LOAD_SILENCED],
         silenced + 1);
  EXPECT(t, "probe count after it", m->load_probe_count[9], 4);

  /* stride_degree 0 written at the judgement edge leaves the trigger unjudged */
  addr += 64;
  cpf_model_demand(m, 0x59, addr, 1);
  steps(m, 2);
  cpf_model_apb(m, 1, CPF_REG_BASELINE, CPF_BASELINE_RESET & ~CPF_BASELINE_STRIDE_DEGREE_MASK, 0,
                0);
  step(m);
  EXPECT(t, "degree 0 in cycle t+2 leaves the trigger unjudged", m->load_probe_count[9], 4);

  /* written back one edge too late for the trigger at t, so it is not judged either */
  addr += 64;
  cpf_model_demand(m, 0x59, addr, 1);
  steps(m, 3);
  cpf_model_apb(m, 1, CPF_REG_BASELINE, CPF_BASELINE_RESET, 0, 0);
  step(m);
  EXPECT(t, "degree written back after cycle t+2", m->load_probe_count[9], 4);
  addr += 64;
  cpf_model_demand(m, 0x59, addr, 1);
  steps(m, 3);
  EXPECT(t, "next trigger judged again", m->load_probe_count[9], 5);
  cpf_model_destroy(m);
}

static void test_load_usefulness_busy(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t issuing;
  uint64_t silent;
  uint64_t low;
  uint64_t high;
  int p;
  step(m);
  issuing = stride_train(m, 0x5B, 0x80450000ull);
  silent = stride_train(m, 0x5C, 0x80460000ull);
  m->load_use[0xC] = 0;
  m->load_probe_count[0xC] = 3;

  /* a trigger at 0 one edge behind one with candidates is judged before the lane buffer */
  cpf_model_demand(m, 0x5B, issuing, 1);
  step(m);
  cpf_model_demand(m, 0x5C, silent, 1);
  steps(m, 3);
  EXPECT(t, "busy trigger makes its candidates", stride_candidate(m, issuing), 1);
  EXPECT(t, "trigger behind it is judged", m->load_probe_count[0xC], 4);
  EXPECT(t, "and counted silenced", m->model_event[CPF_EV_LOAD_SILENCED], 1);
  cpf_model_event_bounds(m, CPF_EV_LOAD_SILENCED, &low, &high);
  EXPECT(t, "silenced count is exact", low == 1 && high == 1, 1);

  /* a probe right behind a busy trigger makes its one candidate, required */
  m->load_probe_count[0xC] = CPF_M_LOAD_PROBE_TURN;
  issuing += 64;
  silent += 64;
  cpf_model_demand(m, 0x5B, issuing, 1);
  step(m);
  cpf_model_demand(m, 0x5C, silent, 1);
  steps(m, 3);
  p = find_pred(m, silent + 13 * 64);
  EXPECT(t, "probe behind a busy trigger is required", p >= 0 && !m->pred[p].ambiguous, 1);
  EXPECT(t, "and makes one candidate", stride_first_candidate(m, silent), 0);
  EXPECT(t, "probe count after it", m->load_probe_count[0xC], 0);
  cpf_model_destroy(m);
}

static void test_load_id_check(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t addr;
  uint64_t vline;
  uint64_t pline;
  step(m);
  addr = stride_train(m, 0x5A, 0x80440000ull);
  cpf_model_demand(m, 0x5A, addr, 1);
  steps(m, 3);
  vline = (addr >> 6) + 12;
  cpf_model_probe(m, vline >> 6, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90440);
  step(m);
  pline = (0x90440ull << 6) | (vline & 63);
  EXPECT(t, "stride request with another load ID",
         cpf_model_request(m, pline, LEVEL_L1, CPF_REQ_STRIDE, 0xB, 0, 0), CPF_CHECK_LOAD_ID);
  EXPECT(t, "stride request with its load ID",
         cpf_model_request(m, pline, LEVEL_L1, CPF_REQ_STRIDE, 0xA, 0, 0), CPF_CHECK_PREDICTED);
  EXPECT(t, "request of another requester with a load ID",
         cpf_model_request(m, pline + 1, LEVEL_L1, CPF_REQ_STREAM, 0x3, 0, 0), CPF_CHECK_LOAD_ID);
  cpf_model_destroy(m);
}

static void test_probation_guess(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  uint32_t line[16];
  int guessed = 0;
  int i;

  /* a confidence that may be zero in the block also runs the probation turn as a guess */
  m->ct[entry].conf = 1;
  m->ct[entry].conf_low = 0;
  m->ct[entry].conf_high = 1;
  fill_line(line, 8, 0x80070000ull);
  cpf_model_fill(m, line, 0x907, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  for (i = 0; i < CPF_M_PRED_POOL; i++) {
    const cpf_m_pred_t *p = &m->pred[i];
    if (p->state == PRED_LIVE && p->vline == (0x80070008ull >> 6) && p->probation && p->guess)
      guessed = 1;
  }
  check(t, guessed, "unsure confidence guesses the probation turn", (unsigned long long)guessed, 1);

  /* the confident twin takes the response, and the restore stays possible */
  m->ct[entry].conf = 0;
  m->ct[entry].conf_low = 0;
  m->ct[entry].conf_high = 0;
  cpf_model_probe(m, 0x80070ull, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x80070ull);
  EXPECT(t, "restore possible after the twin's response", m->ct[entry].conf_high, 1);
  cpf_model_destroy(m);
}

/* sample table: two lanes of one cycle, and a victim ranked before the scan's halving */
static void test_sample_lanes(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  int i;

  step(m);
  for (i = 0; i < CPF_M_SAMPLE; i++) {
    memset(&m->sample[i], 0, sizeof(m->sample[i]));
    m->sample[i].valid = 1;
    m->sample[i].cpc = 0x100 + (uint32_t)i;
    m->sample[i].count[SAMPLE_L1_MISS] = 20 + (uint32_t)i;
  }
  m->sample[5].count[SAMPLE_L1_MISS] = 2;
  m->sample[9].count[SAMPLE_L1_MISS] = 4;

  /* lane 0 misses a new cPC, lane 1 the cPC of the lowest entry */
  step(m);
  cpf_model_demand(m, 0x200, 0x80400000ull, DEMAND_MISS);
  cpf_model_demand(m, 0x105, 0x80410000ull, DEMAND_MISS);
  step(m);
  EXPECT(t, "lane 1 counts in the lowest entry", m->sample[5].cpc, 0x105);
  EXPECT(t, "lowest entry keeps its count", m->sample[5].count[SAMPLE_L1_MISS], 3);
  EXPECT(t, "lane 0 takes the next-best victim", m->sample[9].cpc, 0x200);
  EXPECT(t, "new entry starts with its event", m->sample[9].count[SAMPLE_L1_MISS], 1);

  /* one cPC on both lanes and the fill allocates once */
  cpf_model_demand(m, 0x201, 0x80420000ull, DEMAND_MISS);
  cpf_model_demand(m, 0x201, 0x80430000ull, DEMAND_PREFETCH_HIT);
  step(m);
  EXPECT(t, "one allocation for one cPC, over the lowest", m->sample[9].cpc, 0x201);
  EXPECT(t, "shared entry takes both lanes",
         m->sample[9].count[SAMPLE_L1_MISS] + m->sample[9].count[SAMPLE_L1_PF_HIT], 2);
  EXPECT(t, "entry of the second-lowest kept", m->sample[0].cpc, 0x100);

  /* entry 3 at 40 is halved to 20 by its scan, entry 4 holds 24 at the cycle start */
  for (i = 0; i < CPF_M_SAMPLE; i++) {
    memset(m->sample[i].count, 0, sizeof(m->sample[i].count));
    m->sample[i].count[SAMPLE_L1_MISS] = 30;
  }
  m->sample[3].count[SAMPLE_L1_MISS] = 40;
  m->sample[4].count[SAMPLE_L1_MISS] = 24;
  m->selecting = 1;
  m->scan_start = m->cycle + 1 - 3;
  step(m);
  EXPECT(t, "scan halves entry 3", m->sample[3].count[SAMPLE_L1_MISS], 20);
  cpf_model_demand(m, 0x202, 0x80440000ull, DEMAND_MISS);
  step(m);
  EXPECT(t, "victim ranked before the halving", m->sample[4].cpc, 0x202);
  EXPECT(t, "halved entry kept", m->sample[3].cpc, 0x103);
  m->selecting = 0;
  cpf_model_destroy(m);
}

/* a THETA write applies to the entries judged after it, each in the cycle after its scan */
static void test_theta_during_selection(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  int i;

  step(m);
  for (i = 0; i < CPF_M_SAMPLE; i++) {
    memset(&m->sample[i], 0, sizeof(m->sample[i]));
    m->sample[i].valid = 1;
    m->sample[i].cpc = 0x100 + (uint32_t)i;
    m->sample[i].count[SAMPLE_L1_MISS] = 3;
  }

  /* theta_miss_l1 drops from 4 to 3 in the scan cycle of entry 8 */
  m->selecting = 1;
  m->scan_start = m->cycle + 1;
  for (i = 0; i <= 8; i++) step(m);
  cpf_model_apb(m, 1, CPF_REG_THETA, 0x00200403, 0, 0);
  for (i = 9; i < CPF_M_SAMPLE; i++) step(m);
  EXPECT(t, "selection done", m->selecting, 0);
  EXPECT(t, "first entry judged under the new theta", m->cand[0].cpc, 0x108);
  EXPECT(t, "last entry judged under the new theta", m->cand[7].cpc, 0x10F);
  cpf_model_destroy(m);
}

/* a poisoned demand beat on a tracker hit makes no lookup, so two matches mark nothing */
static void test_poison_no_alias(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  int twin = entry ^ 1;
  uint32_t line[16];
  int pass;

  m->ct[twin] = m->ct[entry];
  m->ct[twin].pctag ^= 1;
  for (pass = 0; pass < 2; pass++) {
    cpf_m_track_t *track = &m->track[0];
    m->ct[entry].alias = 0;
    m->ct[twin].alias = 0;
    memset(m->alias_epoch, 0, sizeof(m->alias_epoch));
    memset(track, 0, sizeof(*track));
    track->valid = 1;
    track->pline = 0x7A0000 + (uint64_t)pass;
    track->allocated = m->cycle;
    track->ctx = 0;
    track->priv = 3;
    track->hop.index = entry;
    track->hop.cpc = WALK_CPC;
    track->hop.pctag = cpf_model_pctag(WALK_PC);
    track->hop.width = 3;
    track->hop.offset = 8;
    track->hop.budget = 6;
    fill_line(line, 8, 0x80010000ull);
    cpf_model_fill(m, line, 0x7A0000 + (uint64_t)pass, 1, 1, CPF_REQ_CORR_HOP, pass == 0,
                   FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
    EXPECT(t, pass == 0 ? "poisoned beat consumes the tracker entry"
                        : "clean beat consumes the tracker entry",
           track->valid, 0);
    EXPECT(t, pass == 0 ? "poisoned beat marks no alias" : "clean beat's lookup marks the alias",
           m->ct[entry].alias + m->ct[twin].alias, pass == 0 ? 0 : 2);
    step(m);
  }
  cpf_model_destroy(m);
}

/* three lanes of one cycle match three source-predictor entries, and two are consumers */
static void test_two_consumers(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t pc[3] = {0x80003000ull, 0x80003104ull, 0x80003208ull};
  int i;

  step(m);
  for (i = 0; i < 3; i++) {
    memset(&m->sp[i], 0, sizeof(m->sp[i]));
    m->sp[i].valid = 1;
    m->sp[i].cpc = cpf_model_cpc(pc[i]);
    m->sp[i].pctag = cpf_model_pctag(pc[i]);
    m->sp[i].reg = 5 + i;
    m->sp[i].ctx = 0;
    m->sp[i].value = 0x1000;
    m->regfile[5 + i] = 0x1000;
  }
  for (i = 0; i < 3; i++) cpf_model_commit(m, REC_INSN, pc[i], NOP_INSN, 0, 0, 0, 0, 0, 3, 0);
  EXPECT(t, "first consumer trains", m->sp[0].conf, 1);
  EXPECT(t, "second consumer trains", m->sp[1].conf, 1);
  EXPECT(t, "third match is no consumer", m->sp[2].conf, 0);
  step(m);
  cpf_model_commit(m, REC_INSN, pc[2], NOP_INSN, 0, 0, 0, 0, 0, 3, 0);
  EXPECT(t, "third entry trains in the next cycle", m->sp[2].conf, 1);
  cpf_model_destroy(m);
}

/* a full set of the walk's key, way 0 the oldest, no way recent */
static cpf_model_t *victim_model(const int *conf, int *set) {
  cpf_model_t *m = walk_model();
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  cpf_m_ct_t walk = m->ct[entry];
  int way;

  *set = entry / CPF_M_CT_WAYS;
  for (way = 0; way < CPF_M_CT_WAYS; way++) {
    cpf_m_ct_t *e = &m->ct[*set * CPF_M_CT_WAYS + way];
    *e = walk;
    e->pctag = walk.pctag ^ (uint32_t)(way + 1);
    e->allocated = (uint64_t)way + 1;
    e->alloc_cycle = 0;
    e->uncertain = 0;
    e->recent = 0;
    e->recent_edge = 0;
    e->recent_sure = ~0ull;
    e->recent_unsure = 0;
    confidence_set(m, *set * CPF_M_CT_WAYS + way, conf[way]);
  }
  m->ct_lost[*set] = 0;
  memset(m->verdict, 0, sizeof(m->verdict));
  memset(m->alloc, 0, sizeof(m->alloc));

  /* the walk's open tree is taken as sure, and no alternative tree marks a way */
  m->tree.uncertain = 0;
  m->late_close = 0;
  for (way = 0; way < CPF_M_ALT_TREES; way++) m->alt_tree[way].open = 0;
  return m;
}

/* the ways other than way 0, which the walk's key takes, that the block may have evicted */
static int ways_uncertain(const cpf_model_t *m, int set) {
  int way;
  int mask = 0;
  for (way = 1; way < CPF_M_CT_WAYS; way++)
    if (m->ct[set * CPF_M_CT_WAYS + way].uncertain) mask |= 1 << way;
  return mask;
}

static int alt_edge_of(const cpf_model_t *m, uint32_t pctag) {
  int i;
  for (i = 0; i < CPF_M_ALT_EDGES; i++)
    if (m->alt_edge[i].valid && m->alt_edge[i].cpc == WALK_CPC && m->alt_edge[i].pctag == pctag)
      return 1;
  return 0;
}

/* an allocating write beside a verdict in its set ranks either victim within the bounds */
static void test_victim_verdict(tally_t *t) {
  int conf[4] = {2, 1, 2, 2};
  int after[4] = {2, 2, 2, 2};
  cpf_model_t *m;
  int set;
  int i;

  /* an increment of way 1 sixteen edges before the write may still be in the fifo */
  m = victim_model(conf, &set);
  cpf_m_confidence(m, set * CPF_M_CT_WAYS + 1, 1);
  for (i = 0; i < 2; i++) step(m);
  walk_tree(m, 0x80500000ull);
  EXPECT(t, "write takes the oldest way at equal confidence", m->ct[set * CPF_M_CT_WAYS].pctag,
         cpf_model_pctag(WALK_PC));
  EXPECT(t, "way 1 possibly evicted", ways_uncertain(m, set), 0x2);
  EXPECT(t, "set lost", m->ct_lost[set], 1);
  EXPECT(t, "old way 0 slots stay possible",
         alt_edge_of(m, cpf_model_pctag(WALK_PC) ^ 1), 1);
  cpf_model_destroy(m);

  /* the same increment seventeen edges before the write has surely reached the table */
  m = victim_model(conf, &set);
  cpf_m_confidence(m, set * CPF_M_CT_WAYS + 1, 1);
  for (i = 0; i < 3; i++) step(m);
  walk_tree(m, 0x80500000ull);
  EXPECT(t, "verdict outside the bound changes nothing", ways_uncertain(m, set), 0);
  EXPECT(t, "old way 0 slots not kept", alt_edge_of(m, cpf_model_pctag(WALK_PC) ^ 1), 0);
  cpf_model_destroy(m);

  /* a decrement of way 2 after the model's write may come before the block's */
  m = victim_model(after, &set);
  walk_tree(m, 0x80500000ull);
  EXPECT(t, "no verdict, no other victim", ways_uncertain(m, set), 0);
  cpf_m_confidence(m, set * CPF_M_CT_WAYS + 2, -1);
  EXPECT(t, "way 2 possibly evicted", ways_uncertain(m, set), 0x4);
  cpf_model_destroy(m);

  /* at the idle bound the write has surely been made */
  m = victim_model(after, &set);
  walk_tree(m, 0x80500000ull);
  for (i = 0; i < 64; i++) step(m);
  cpf_m_confidence(m, set * CPF_M_CT_WAYS + 2, -1);
  EXPECT(t, "verdict after the idle bound changes nothing", ways_uncertain(m, set), 0);
  cpf_model_destroy(m);
}

static void recent_set(cpf_model_t *m, int set, int ways) {
  int way;
  for (way = 0; way < CPF_M_CT_WAYS; way++) {
    cpf_m_ct_t *e = &m->ct[set * CPF_M_CT_WAYS + way];
    e->recent = (ways >> way) & 1;
    e->recent_edge = e->recent;
    e->recent_sure = e->recent ? 0 : ~0ull;
  }
}

static int recent_of(const cpf_model_t *m, int set) {
  int way;
  int mask = 0;
  for (way = 0; way < CPF_M_CT_WAYS; way++)
    if (m->ct[set * CPF_M_CT_WAYS + way].recent) mask |= 1 << way;
  return mask;
}

/* the victim among the ways whose recent bit is clear, or among all four, which clears them */
static void test_victim_recent(tally_t *t) {
  int rising[4] = {0, 1, 2, 3};
  int lowest_second[4] = {1, 0, 2, 3};
  uint32_t pctag = cpf_model_pctag(WALK_PC);
  uint32_t line[16];
  cpf_model_t *m;
  int set;
  int way;
  int i;

  /* recent ways are passed over, whatever their confidence */
  m = victim_model(rising, &set);
  recent_set(m, set, 0x3);
  walk_tree(m, 0x80500000ull);
  EXPECT(t, "write takes the lowest confidence of the ways not recent",
         m->ct[set * CPF_M_CT_WAYS + 2].pctag, pctag);
  EXPECT(t, "no other victim beside sure recent bits", ways_uncertain(m, set), 0);
  EXPECT(t, "write leaves the recent bits", recent_of(m, set), 0x7);
  cpf_model_destroy(m);

  /* every way recent: the lowest confidence of the four, and the other three are cleared */
  m = victim_model(lowest_second, &set);
  recent_set(m, set, 0xF);
  walk_tree(m, 0x80500000ull);
  EXPECT(t, "full recent set takes the lowest confidence", m->ct[set * CPF_M_CT_WAYS + 1].pctag,
         pctag);
  EXPECT(t, "write clears the other recent bits", recent_of(m, set), 0x2);
  for (way = 0; way < CPF_M_CT_WAYS; way++)
    EXPECT(t, "edge-set bits are cleared for sure", m->ct[set * CPF_M_CT_WAYS + way].recent_unsure,
           0);
  EXPECT(t, "no other victim of a full recent set", ways_uncertain(m, set) | m->ct[set * 4].uncertain,
         0);

  /* a demand lookup before the block's write may come after its clear */
  fill_line(line, 8, 0x80510000ull);
  cpf_model_fill(m, line, 0x510000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "lookup sets the bits again", recent_of(m, set), 0xF);
  EXPECT(t, "lookup before the idle bound may be cleared", m->ct[set * CPF_M_CT_WAYS].recent_unsure,
         1);
  steps(m, 2 * CPF_M_SETTLE);
  cpf_model_fill(m, line, 0x510001, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "lookup after the idle bound is sure", m->ct[set * CPF_M_CT_WAYS].recent_unsure, 0);
  cpf_model_destroy(m);

  /* a lookup that the block may make after the write leaves the way possibly clear */
  m = victim_model(rising, &set);
  recent_set(m, set, 0x1);
  m->ct[set * CPF_M_CT_WAYS].recent_edge = 0;
  m->ct[set * CPF_M_CT_WAYS].recent_sure = ~0ull - 2;
  walk_tree(m, 0x80500000ull);
  EXPECT(t, "model passes over the looked-up way", m->ct[set * CPF_M_CT_WAYS + 1].pctag, pctag);
  EXPECT(t, "looked-up way possibly evicted", m->ct[set * CPF_M_CT_WAYS].uncertain, 1);
  EXPECT(t, "new entry beside it uncertain", m->ct[set * CPF_M_CT_WAYS + 1].uncertain, 1);
  EXPECT(t, "old entry's slots stay possible", alt_edge_of(m, pctag ^ 2), 1);
  cpf_model_destroy(m);

  /* a set that nothing looks up gives a confidence-3 way by the second allocation */
  m = victim_model(rising, &set);
  for (way = 0; way < CPF_M_CT_WAYS; way++) confidence_set(m, set * CPF_M_CT_WAYS + way, 3);
  recent_set(m, set, 0xF);
  walk_tree(m, 0x80500000ull);
  EXPECT(t, "first allocation takes the oldest way", m->ct[set * CPF_M_CT_WAYS].pctag, pctag);
  EXPECT(t, "and leaves only its own bit", recent_of(m, set), 0x1);
  for (i = 0; i < m->ct_entries; i++) m->ct[i].uncertain = 0;
  m->ct[set * CPF_M_CT_WAYS].pctag = pctag ^ 7;
  m->ct[set * CPF_M_CT_WAYS].recent_edge = 1;
  walk_tree(m, 0x80600000ull);
  EXPECT(t, "second allocation takes an unused way", m->ct[set * CPF_M_CT_WAYS + 1].pctag, pctag);
  cpf_model_destroy(m);
}

/* the entry at way 0 of another set, a copy of the walk's entry under another cPC */
static int second_entry(cpf_model_t *m, uint32_t cpc) {
  int walk = walk_root(m);
  int index = (int)(cpc % (uint32_t)m->ct_sets) * CPF_M_CT_WAYS;
  m->ct[index] = m->ct[walk];
  m->ct[index].cpc = cpc;
  return index;
}

/* every entry counts its own late and early turns */
static void test_turns_per_entry(tally_t *t) {
  cpf_model_t *m = walk_model();
  uint32_t other_cpc = WALK_CPC + 1;
  int entry[2];
  uint32_t cpc[2];
  uint32_t line[16];
  uint64_t held;
  uint64_t node;
  int k;
  int i;
  int p;

  entry[0] = walk_root(m);
  m->ct[entry[0]].uncertain = 0;
  entry[1] = second_entry(m, other_cpc);
  cpc[0] = WALK_CPC;
  cpc[1] = other_cpc;

  /* interleaved demand lookups of two saturated entries hold fifteen each */
  for (k = 0; k < 2; k++) {
    m->ct[entry[k]].late_low = CPF_M_LATE_MAX;
    m->ct[entry[k]].late_high = CPF_M_LATE_MAX;
    m->ct[entry[k]].late_turns = 1;
  }
  held = m->model_event[CPF_EV_LATE_HELD];
  for (i = 0; i < 30; i++) {
    node = 0x80C00000ull + 0x1000 * (uint64_t)i;
    fill_line(line, 8, node);
    cpf_model_fill(m, line, 0xC00000 + (uint64_t)i, 1, 0, 0, 0, FILL_FROM_MEMORY, 8,
                   (int)cpc[i % 2], 0, 3);
  }
  EXPECT(t, "each entry holds its own fifteen", m->model_event[CPF_EV_LATE_HELD], held + 30);
  EXPECT(t, "first late-turn count at 15", m->ct[entry[0]].late_turns, 1u << 15);
  EXPECT(t, "second late-turn count at 15", m->ct[entry[1]].late_turns, 1u << 15);
  for (k = 0; k < 2; k++) {
    node = 0x80D00000ull + 0x1000 * (uint64_t)k;
    fill_line(line, 8, node);
    cpf_model_fill(m, line, 0xD00000 + (uint64_t)k, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, (int)cpc[k],
                   0, 3);
    p = find_pred(m, node + 8);
    check(t, p >= 0 && !m->pred[p].ambiguous, "sixteenth lookup of each entry runs",
          (unsigned long long)p, 0);
    EXPECT(t, "its count wraps", m->ct[entry[k]].late_turns, 1);
  }
  EXPECT(t, "the runs hold nothing", m->model_event[CPF_EV_LATE_HELD], held + 30);

  /* early lookups of one entry leave the other's early-turn count */
  for (k = 0; k < 2; k++) {
    confidence_set(m, entry[k], 2);
    m->ct[entry[k]].early_low = CPF_M_EARLY_MAX;
    m->ct[entry[k]].early_high = CPF_M_EARLY_MAX;
    m->ct[entry[k]].early_turns = 1;
  }
  for (i = 0; i < 15; i++) friendly_start_key(m, entry[0], cpc[0], 0x80E00000ull + 0x1000 * (uint64_t)i);
  EXPECT(t, "first early-turn count at 15", m->ct[entry[0]].early_turns, 1u << 15);
  EXPECT(t, "second early-turn count untouched", m->ct[entry[1]].early_turns, 1);
  node = 0x80F00000ull;
  friendly_start_key(m, entry[1], cpc[1], node);
  EXPECT(t, "other entry's lookup at L2", find_pred_level(m, node + 8, LEVEL_L2) >= 0, 1);
  EXPECT(t, "and not at L1", find_pred_level(m, node + 8, LEVEL_L1), -1);
  node += 0x1000;
  friendly_start_key(m, entry[0], cpc[0], node);
  p = find_pred_level(m, node + 8, LEVEL_L1);
  check(t, p >= 0 && !m->pred[p].ambiguous, "first entry's turn 15 at L1", (unsigned long long)p, 0);
  EXPECT(t, "first count wraps", m->ct[entry[0]].early_turns, 1);
  EXPECT(t, "second count advanced once", m->ct[entry[1]].early_turns, 2);

  /* before the block may have written a new entry, a lookup may find nothing to advance */
  m->ct[entry[1]].alloc_until = m->cycle + CPF_M_SETTLE;
  m->ct[entry[1]].late_turns = 1;
  m->ct[entry[1]].early_turns = 1;
  friendly_start_key(m, entry[1], cpc[1], node + 0x1000);
  EXPECT(t, "early count of an unwritten entry may stay 0", m->ct[entry[1]].early_turns, 3);
  fill_line(line, 8, node + 0x2000);
  cpf_model_fill(m, line, 0xF00002, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, (int)cpc[1], 0, 3);
  EXPECT(t, "late count of an unwritten entry may stay 0", m->ct[entry[1]].late_turns, 3);
  cpf_model_destroy(m);
}

/* a PC of the walk's cPC with another PC tag, 0 when there is none */
static uint64_t walk_other_pc(void) {
  uint64_t k;
  for (k = 1; k < 4096; k++) {
    uint64_t pc = WALK_PC ^ (k << 12);
    if (cpf_model_cpc(pc) == WALK_CPC && cpf_model_pctag(pc) != cpf_model_pctag(WALK_PC))
      return pc;
  }
  return 0;
}

/* a load that aliases a new candidate before the settle may have met the old table */
static void test_alias_settle(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3);
  uint64_t other = walk_other_pc();
  uint32_t line[16];
  uint64_t k;
  int pass;

  check(t, other != 0, "a PC of the walk's cPC with another tag", other, 1);

  for (pass = 0; pass < 2; pass++) {
    cpf_m_cand_t *cand = (cpf_m_cand_t *)&m->cand[0];
    int slot;
    for (slot = 0; slot < CPF_M_CAND; slot++)
      if (m->cand[slot].valid && m->cand[slot].cpc == WALK_CPC) cand = &m->cand[slot];
    cand->alias = 0;
    m->ct[entry].alias = 0;
    m->ct[entry].alias_unsure = 0;
    memset(m->cand_old, 0, sizeof(m->cand_old));
    if (pass == 1) m->cand_old[0] = *cand;
    m->epoch_end = m->cycle - 10;
    cpf_model_commit(m, REC_INSN, other, WALK_LD, 11, 11, 0, 0x80010100ull, 0x80010008ull, 3, 0);
    EXPECT(t, pass == 0 ? "mark before the settle marks the entry" : "old table marks too",
           m->ct[entry].alias, 1);
    EXPECT(t, pass == 0 ? "mark the old table would not make is unsure"
                        : "mark that both tables make is sure",
           m->ct[entry].alias_unsure, pass == 0);
    EXPECT(t, "candidate only possibly aliased before the settle", cand->alias_unsure, 1);
    step(m);
  }

  /* the unsure mark lets a demand beat start a chain that is allowed */
  m->ct[entry].alias_unsure = 1;
  m->alias_unsure[WALK_CPC] = 1;
  fill_line(line, 8, 0x807B0000ull);
  cpf_model_fill(m, line, 0x7B0000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  k = (uint64_t)find_pred(m, 0x807B0008ull);
  check(t, (int)k >= 0 && m->pred[k].ambiguous, "unsure mark allows the demand chain", k, 0);

  /* a load of the learned tag after the settle may root a tree in the block */
  m->epoch_end = m->cycle - 100;
  cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, 0x80010200ull, 0x80010108ull, 3, 0);
  for (pass = 0, k = 0; pass < CPF_M_ALT_TREES; pass++) k |= (uint64_t)m->alt_tree[pass].open;
  EXPECT(t, "trigger of a possibly aliased candidate follows the block's tree", k, 1);
  nops(m, 130);
  for (pass = 0; pass < 2 * CPF_M_SETTLE; pass++) step(m);

  /* a load with the other tag after the settle makes the mark sure */
  cpf_model_commit(m, REC_INSN, other, WALK_LD, 11, 11, 0, 0x80010100ull, 0x80010008ull, 3, 0);
  EXPECT(t, "load after the settle makes the mark sure", m->ct[entry].alias_unsure, 0);
  {
    int slot;
    for (slot = 0; slot < CPF_M_CAND; slot++)
      if (m->cand[slot].valid && m->cand[slot].cpc == WALK_CPC)
        EXPECT(t, "and the candidate's alias sure", m->cand[slot].alias_unsure, 0);
  }
  for (pass = 0; pass <= CPF_M_ALIAS_SETTLE; pass++) step(m);
  fill_line(line, 8, 0x807C0000ull);
  cpf_model_fill(m, line, 0x7C0000, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  EXPECT(t, "sure mark starts nothing", find_pred(m, 0x807C0008ull), -1);
  cpf_model_destroy(m);
}

/* a floating-point load teaches and aliases a candidate as an integer load does */
#define WALK_FLD 0x0085B507u /* fld f10, 8(x11) */

static void test_fp_load_alias(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = walk_root(m);
  cpf_m_cand_t *cand = NULL;
  uint64_t other = walk_other_pc();
  uint64_t busy;
  uint64_t k;
  int slot;

  check(t, other != 0, "a PC of the walk's cPC with another tag", other, 1);
  for (slot = 0; slot < CPF_M_CAND; slot++)
    if (m->cand[slot].valid && m->cand[slot].cpc == WALK_CPC) cand = &m->cand[slot];
  check(t, cand != NULL, "the walk's candidate", 0, 1);
  if (cand == NULL || other == 0) {
    cpf_model_destroy(m);
    return;
  }

  /* the first load of a candidate without a tag teaches it */
  cand->tag_valid = 0;
  cpf_model_commit(m, REC_INSN, WALK_PC, WALK_FLD, 10, 11, 0, 0, 0x80010008ull, 3, 0);
  EXPECT(t, "floating-point load teaches the tag",
         cand->tag_valid && cand->pctag == cpf_model_pctag(WALK_PC), 1);
  step(m);

  /* one of another tag marks the candidate and its entries */
  busy = m->model_event[CPF_EV_TRIGGER_BUSY];
  cpf_model_commit(m, REC_INSN, other, WALK_FLD, 10, 11, 0, 0, 0x80010008ull, 3, 0);
  EXPECT(t, "floating-point load of another tag aliases the candidate",
         cand->alias && !cand->alias_unsure, 1);
  EXPECT(t, "and marks its entry", m->ct[entry].alias && !m->ct[entry].alias_unsure, 1);
  step(m);

  /* the aliased candidate is no trigger, inside the walk's open tree or after it */
  check(t, m->tree.open, "the walk's tree is still open", 0, 1);
  cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, 0x80020100ull, 0x80020008ull, 3, 0);
  EXPECT(t, "load of the learned tag counts no busy trigger",
         m->model_event[CPF_EV_TRIGGER_BUSY], busy);
  nops(m, 130);
  for (k = 0; k < 2 * CPF_M_SETTLE; k++) step(m);
  cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, 0x80020200ull, 0x80020108ull, 3, 0);
  EXPECT(t, "and opens no tree once the detector is idle", m->tree.open, 0);
  cpf_model_destroy(m);
}

/* a child that only the block's possible tag makes a target forks the model's tree once */
static void test_possible_target_fork(tally_t *t) {
  cpf_model_t *m = walk_model();
  cpf_m_cand_t *cand = NULL;
  uint64_t alt_before;
  int forks = 0;
  int fork = -1;
  int slot;
  int i;

  for (slot = 0; slot < CPF_M_CAND; slot++)
    if (m->cand[slot].valid && m->cand[slot].cpc == WALK_CPC) cand = &m->cand[slot];
  check(t, cand != NULL && m->tree.open && m->tree.map[10] >= 0, "the walk's open tree", 0, 1);
  if (cand == NULL || !m->tree.open || m->tree.map[10] < 0) {
    cpf_model_destroy(m);
    return;
  }

  /* the model learned another tag inside the settle, and the block may have learned this one */
  m->tree.uncertain = 0;
  cand->pctag = cpf_model_pctag(WALK_PC) ^ 1;
  cand->tag_unsure = 1;
  cand->alt_tag_valid = 0;
  cand->alias = 0;
  for (i = 0; i < CPF_M_ALT_TREES; i++) m->alt_tree[i].open = 0;
  alt_before = m->trees_alt;
  for (i = 0; i < 2; i++) {
    cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, 0x80030100ull + 0x100 * (uint64_t)i,
                     0x80030008ull + 0x100 * (uint64_t)i, 3, 0);
    step(m);
  }
  for (i = 0; i < CPF_M_ALT_TREES; i++) {
    if (m->alt_tree[i].open) {
      forks++;
      fork = i;
    }
  }
  EXPECT(t, "possible target forks the model's tree once", forks, 1);
  if (fork >= 0) {
    const cpf_m_tree_t *copy = &m->alt_tree[fork];
    EXPECT(t, "the copy takes the load as a target", copy->node[copy->nodes - 2].target, 1);
    EXPECT(t, "and the later one", copy->node[copy->nodes - 1].target, 1);
    EXPECT(t, "the model's own tree does not", m->tree.node[m->tree.nodes - 2].target, 0);
  }
  nops(m, 130);
  EXPECT(t, "the copy closes with the model's tree", m->alt_tree[fork < 0 ? 0 : fork].open, 0);
  EXPECT(t, "and is no further tree of the block", m->trees_alt, alt_before);
  cpf_model_destroy(m);
}

/* the early counter of an entry, fed by the L1 feedback of its friendly requests, and the
   early-turn count that sends all but one early lookup in 16 to the L2 */
static void early_beat(cpf_model_t *m, int entry, uint64_t pline, uint64_t value, int poison) {
  uint32_t line[16];
  cpf_m_track_t *track = &m->track[0];
  memset(track, 0, sizeof(*track));
  track->valid = 1;
  track->pline = pline;
  track->priv = 3;
  track->allocated = m->cycle;
  track->hop.index = entry;
  track->hop.cpc = WALK_CPC;
  track->hop.pctag = cpf_model_pctag(WALK_PC);
  track->hop.width = 3;
  track->hop.friendly = 1;
  track->hop.mask = 1u << 1;
  fill_line(line, 8, value);
  cpf_model_fill(m, line, pline, 0, 1, CPF_REQ_STRIDE, poison, FILL_FROM_MEMORY, 0, 0, 0, 3);
}

static void test_early_counter(tally_t *t) {
  cpf_model_t *m = walk_model();
  int entry = walk_root(m);
  uint64_t node = 0x80A00000ull;
  int p;
  int i;

  /* the walk's trees root inside each other's idle bound, so its entry is taken as sure here */
  m->ct[entry].uncertain = 0;
  confidence_set(m, entry, 2);
  EXPECT(t, "early counter of a new entry", m->ct[entry].early_high, 0);
  EXPECT(t, "early-turn count after reset", m->ct[entry].early_turns, 1);

  /* below 3 a friendly start keeps the entry's level and leaves the turn count */
  friendly_start(m, entry, node);
  p = find_pred_level(m, node + 8, LEVEL_L1);
  check(t, p >= 0 && !m->pred[p].ambiguous, "friendly start below 3 at L1", (unsigned long long)p, 0);
  EXPECT(t, "friendly start below 3 has no L2 candidate", find_pred_level(m, node + 8, LEVEL_L2), -1);
  EXPECT(t, "friendly start below 3 leaves the turn count", m->ct[entry].early_turns, 1);

  /* only L1 unused and used events of the friendly requester change the counter */
  cpf_model_feedback(m, 1, 1, CPF_REQ_CORR_FRIENDLY, entry);
  cpf_model_feedback(m, 0, 1, CPF_REQ_CORR_DEMAND, entry);
  cpf_model_feedback(m, 0, 1, CPF_REQ_CORR_HOP, entry);
  cpf_model_feedback(m, 0, 1, CPF_REQ_STRIDE, entry);
  cpf_model_feedback(m, 0, 1, CPF_REQ_CORR_FRIENDLY, 100);
  EXPECT(t, "L2 and other requesters leave the counter", m->ct[entry].early_high, 0);
  cpf_model_feedback(m, 0, 0, CPF_REQ_CORR_FRIENDLY, entry);
  EXPECT(t, "used event held at 0", m->ct[entry].early_high, 0);
  for (i = 0; i < 4; i++) {
    cpf_model_feedback(m, 0, 1, CPF_REQ_CORR_FRIENDLY, entry);
    step(m);
  }
  EXPECT(t, "unused evictions saturate at 3", m->ct[entry].early_low, 3);
  cpf_model_feedback(m, 0, 0, CPF_REQ_CORR_FRIENDLY, entry);
  step(m);
  EXPECT(t, "used event takes it down", m->ct[entry].early_high, 2);
  cpf_model_feedback(m, 0, 1, CPF_REQ_CORR_FRIENDLY, entry | 0x40);
  EXPECT(t, "index outside the table changes nothing", m->ct[entry].early_high, 2);
  cpf_model_feedback(m, 0, 1, CPF_REQ_CORR_FRIENDLY, entry);
  step(m);
  EXPECT(t, "lower bound back at 3", m->ct[entry].early_low, 3);
  EXPECT(t, "upper bound back at 3", m->ct[entry].early_high, 3);

  /* fifteen early lookups start at L2 without a continuation, the sixteenth at L1 */
  for (i = 0; i < 17; i++) {
    int level = i == 15 ? LEVEL_L1 : LEVEL_L2;
    node += 0x1000;
    friendly_start(m, entry, node);
    p = find_pred_level(m, node + 8, level);
    check(t, p >= 0 && !m->pred[p].ambiguous, i == 15 ? "turn 15 starts at L1" : "early start at L2",
          (unsigned long long)i, 0);
    EXPECT(t, "early start has no candidate at the other level",
           find_pred_level(m, node + 8, 1 - level), -1);
    if (p >= 0) EXPECT(t, "continuation only at L1", m->pred[p].hop_valid, level == LEVEL_L1);
    EXPECT(t, "early lookup advances the turn count", m->ct[entry].early_turns, 1u << ((i + 1) % 16));
  }

  /* the root index is the load ID of every correlation request */
  node += 0x1000;
  friendly_start(m, entry, node);
  step(m);
  cpf_model_probe(m, (node + 8) >> 12, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90A00);
  EXPECT(t, "request with another entry's index",
         cpf_model_request(m, walk_pline(node + 8, 0x90A00), LEVEL_L2, CPF_REQ_CORR_FRIENDLY,
                           entry ^ 1, 0, 0),
         CPF_CHECK_LOAD_ID);
  node += 0x1000;
  friendly_start(m, entry, node);
  step(m);
  cpf_model_probe(m, (node + 8) >> 12, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90A01);
  EXPECT(t, "early request at L1 refused", 
         cpf_model_request(m, walk_pline(node + 8, 0x90A01), LEVEL_L1, CPF_REQ_CORR_FRIENDLY,
                           entry, 0, 0),
         CPF_CHECK_LEVEL);
  EXPECT(t, "early request at L2 with its root index",
         cpf_model_request(m, walk_pline(node + 8, 0x90A01), LEVEL_L2, CPF_REQ_CORR_FRIENDLY,
                           entry, 0, 0),
         CPF_CHECK_PREDICTED);
  EXPECT(t, "stride load ID with bits 6:4 set",
         cpf_model_request(m, 0x12345, LEVEL_L1, CPF_REQ_STRIDE, 0x15, 0, 0), CPF_CHECK_LOAD_ID);

  /* a beat's lookup advances the count, a poisoned beat's does not */
  m->ct[entry].early_turns = 1;
  early_beat(m, entry, 0x7A001, node + 0x1000, 0);
  EXPECT(t, "tracker lookup of an early entry", find_pred_level(m, node + 0x1008, LEVEL_L2) >= 0, 1);
  EXPECT(t, "tracker lookup advances the count", m->ct[entry].early_turns, 2);
  step(m);
  early_beat(m, entry, 0x7A002, node + 0x2000, 1);
  EXPECT(t, "poisoned beat starts nothing", find_pred(m, node + 0x2008), -1);
  EXPECT(t, "poisoned beat leaves the count", m->ct[entry].early_turns, 2);
  step(m);

  /* a counter the model is unsure of allows both levels and both counts */
  m->ct[entry].early_low = 2;
  friendly_start(m, entry, node + 0x3000);
  EXPECT(t, "unsure counter allows L1", find_pred_level(m, node + 0x3008, LEVEL_L1) >= 0, 1);
  EXPECT(t, "unsure counter allows L2", find_pred_level(m, node + 0x3008, LEVEL_L2) >= 0, 1);
  p = find_pred_level(m, node + 0x3008, LEVEL_L1);
  if (p >= 0) EXPECT(t, "unsure level is only allowed", m->pred[p].ambiguous, 1);
  EXPECT(t, "unsure lookup keeps both counts", m->ct[entry].early_turns, 6);

  /* a new owner of the index starts at 0 */
  m->ct[entry].valid = 0;
  m->ct[entry].early_low = 3;
  m->ct[entry].early_high = 3;
  node = 0x80B00000ull;
  for (i = 0; i < 16; i++) {
    cpf_model_commit(m, REC_INSN, WALK_PC, WALK_LD, 10, 10, 0, node + 0x100, node + 8, 3, 0);
    node += 0x100;
    step(m);
  }
  steps(m, 2 * CPF_M_SETTLE);
  EXPECT(t, "the walk's key is written again at its index", walk_root(m), entry);
  EXPECT(t, "allocation clears the early counter", m->ct[entry].early_high, 0);
  EXPECT(t, "allocation clears the early-turn count", m->ct[entry].early_turns, 1);
  EXPECT(t, "allocation clears the late-turn count", m->ct[entry].late_turns, 1);

  /* an event near the entry's allocation may come before the block's write */
  m->ct[entry].early_low = 0;
  m->ct[entry].early_high = 0;
  m->ct[entry].alloc_cycle = m->cycle;
  cpf_model_feedback(m, 0, 1, CPF_REQ_CORR_FRIENDLY, entry);
  EXPECT(t, "event near the allocation may be lost", m->ct[entry].early_low, 0);
  EXPECT(t, "event near the allocation may count", m->ct[entry].early_high, 1);
  cpf_model_destroy(m);
}

/* a load of the other PC tag aliases the target candidate and is never a target itself */
static void test_target_tag(tally_t *t) {
  cpf_model_t *m = cpf_model_create(8, 64, 16);
  uint64_t alias_pc = WALK_PC ^ 0x1004ull;
  uint64_t node = 0x80010000ull;
  int i;

  check(t, cpf_model_cpc(alias_pc) == WALK_CPC && cpf_model_pctag(alias_pc) != cpf_model_pctag(WALK_PC),
        "aliasing PC shares the cPC", cpf_model_cpc(alias_pc), WALK_CPC);
  step(m);
  cpf_model_apb(m, 1, CPF_REG_EPOCH, (4u << CPF_EPOCH_USE_COUNT_SHIFT) | 4u, 0, 0);
  for (i = 0; i < 4; i++) cpf_model_demand(m, WALK_CPC, node + 64 * (uint64_t)i, 1);
  step(m);
  for (i = 0; i < CPF_M_CAND_SETTLE; i++) step(m);

  /* root at one PC, its child at the other, then children at the root's PC */
  for (i = 0; i < 16; i++) {
    cpf_model_commit(m, REC_INSN, i == 1 ? alias_pc : WALK_PC, WALK_LD, 10, 10, 0, node + 0x100,
                     node + 8, 3, 0);
    node += 0x100;
    step(m);
  }
  for (i = 0; i < 2 * CPF_M_SETTLE; i++) step(m);
  EXPECT(t, "tree without a target writes no edge", m->model_event[CPF_EV_EDGE_WRITTEN], 0);
  EXPECT(t, "no producer entry", cpf_m_ct_find_load(m, WALK_CPC, cpf_model_pctag(WALK_PC), 0, 3) < 0, 1);
  cpf_model_destroy(m);
}

static void test_enable_at_arbiter(tally_t *t) {
  cpf_model_t *m = walk_model();
  uint32_t line[16];
  uint32_t corr_off = CPF_CTRL_RESET & ~(1u << (CPF_CTRL_ENGINE_ENABLE_SHIFT + ENGINE_CORR));
  uint64_t pline;
  int p;

  /* a chain of a beat while the engine is off may reach the arbiter after it is set again */
  cpf_model_apb(m, 1, CPF_REG_CTRL, corr_off, 0, 0);
  step(m);
  fill_line(line, 8, 0x80002000ull);
  cpf_model_fill(m, line, 0x123456, 1, 0, 0, 0, FILL_FROM_MEMORY, 8, WALK_CPC, 0, 3);
  p = find_pred(m, 0x80002008ull);
  check(t, p >= 0, "beat with the engine off predicts the next node", (unsigned long long)p, 0);
  if (p >= 0) EXPECT(t, "its request is allowed, not required", m->pred[p].ambiguous, 1);
  step(m);
  cpf_model_apb(m, 1, CPF_REG_CTRL, CPF_CTRL_RESET, 0, 0);
  step(m);
  cpf_model_probe(m, 0x80002, 0, 3);
  step(m);
  cpf_model_response(m, TLB_HIT, 0x90002);
  pline = (0x90002ull << 6) | ((0x80002008ull >> 6) & 63);
  step(m);
  EXPECT(t, "request after the enable write predicted",
         cpf_model_request(m, pline, LEVEL_L1, ENGINE_CORR, walk_root(m), 0, 0), CPF_CHECK_PREDICTED);

  /* the port check still refuses a request while the engine is off */
  cpf_model_apb(m, 1, CPF_REG_CTRL, corr_off, 0, 0);
  step(m);
  EXPECT(t, "request of the engine that is off refused",
         cpf_model_request(m, pline, LEVEL_L1, ENGINE_CORR, 0, 0, 0), CPF_CHECK_DISABLED);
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
  test_trigger_bounds(&tally);
  test_idle_bound(&tally);
  test_spent_use(&tally);
  test_discard_and_probation(&tally);
  test_tracker_age_and_split(&tally);
  test_duplicate_hop_budgets(&tally);
  test_tracker_expiry(&tally);
  test_successor_operation(&tally);
  test_tracker_context(&tally);
  test_tracker_stale_allocation(&tally);
  test_stride(&tally);
  test_undone_priv(&tally);
  test_attach_raise(&tally);
  test_epoch_after_selection(&tally);
  test_load_usefulness_counter(&tally);
  test_load_usefulness_probe(&tally);
  test_load_usefulness_alternate(&tally);
  test_load_usefulness_drops(&tally);
  test_load_usefulness_busy(&tally);
  test_load_id_check(&tally);
  test_verdict_order(&tally);
  test_probation_guess(&tally);
  test_requester_ids(&tally);
  test_accuracy_and_shadow(&tally);
  test_shadow_life(&tally);
  test_shadow_sampling(&tally);
  test_shadow_exact(&tally);
  test_shadow_at_low_entry(&tally);
  test_rise_window(&tally);
  test_demand_filter_and_late(&tally);
  test_late_saturation(&tally);
  test_demanded_entries(&tally);
  test_probation_two_matches(&tally);
  test_track_only(&tally);
  test_track_only_sure(&tally);
  test_track_only_same_line(&tally);
  test_track_only_two_hops(&tally);
  test_track_only_four_hops(&tally);
  test_alt_demand_late_hold(&tally);
  test_unsure_attributes(&tally);
  test_pattern_restore(&tally);
  test_histogram_lanes(&tally);
  test_histogram_taken_key(&tally);
  test_histogram_views(&tally);
  test_double_match_unsure(&tally);
  test_mark_fresh_write(&tally);
  test_fault_verdicts(&tally);
  test_unsure_replacement(&tally);
  test_translation_ring(&tally);
  test_sample_lanes(&tally);
  test_theta_during_selection(&tally);
  test_poison_no_alias(&tally);
  test_two_consumers(&tally);
  test_victim_verdict(&tally);
  test_victim_recent(&tally);
  test_turns_per_entry(&tally);
  test_alias_settle(&tally);
  test_fp_load_alias(&tally);
  test_possible_target_fork(&tally);
  test_early_counter(&tally);
  test_enable_at_arbiter(&tally);
  test_target_tag(&tally);
  printf("model_selftest: %d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
