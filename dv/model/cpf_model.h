#ifndef CPF_MODEL_H
#define CPF_MODEL_H

#include <stdint.h>

typedef struct cpf_model cpf_model_t;

/* result of checking one request accepted at the request port */
enum {
  CPF_CHECK_PREDICTED = 0,
  CPF_CHECK_NO_TRANSLATION = 1,
  CPF_CHECK_NO_PREDICTION = 2,
  CPF_CHECK_DISCARDED = 3,
  CPF_CHECK_WINDOW = 4,
  CPF_CHECK_DISABLED = 5,
  CPF_CHECK_LEVEL = 6,
  CPF_CHECK_LATE = 7,
  CPF_CHECK_PROBATION = 8,
  CPF_CHECK_CANCEL = 9,
  CPF_CHECK_SHADOW = 10,
  CPF_CHECK_DEMAND_FILTER = 11,
  CPF_CHECK_DEMANDED = 12,
  CPF_CHECK_LOAD_ID = 13
};

/* requester IDs, numbered as cpf_requester_e */
enum {
  CPF_REQ_CORR_DEMAND = 0,
  CPF_REQ_STRIDE = 1,
  CPF_REQ_STREAM = 2,
  CPF_REQ_SPATIAL = 3,
  CPF_REQ_CORR_FRIENDLY = 4,
  CPF_REQ_CORR_HOP = 5,
  CPF_REQ_COUNT = 6
};

/* instruction classes, numbered as cpf_op_e */
enum {
  CPF_OP_NONE = 0,
  CPF_OP_OTHER = 1,
  CPF_OP_LOAD = 2,
  CPF_OP_FP_LOAD = 3,
  CPF_OP_ADD = 4,
  CPF_OP_SUB = 5,
  CPF_OP_SLL = 6,
  CPF_OP_SRL = 7,
  CPF_OP_SRA = 8,
  CPF_OP_AND = 9,
  CPF_OP_OR = 10,
  CPF_OP_XOR = 11
};

typedef struct {
  int op;
  int imm_form;
  int word_form;
  int width;
  int sign;
  int writes_rd;
  int32_t imm;
} cpf_model_decode_t;

typedef struct {
  uint64_t requests;
  uint64_t unpredicted;
  uint64_t mismatches;
  uint64_t corr_request_exact;
  uint64_t corr_request_allowed;
  uint64_t corr_drop_exact;
  uint64_t corr_drop_allowed;
} cpf_model_summary_t;

cpf_model_t *cpf_model_create(int commit_width, int ct_entries, int node_entries);
void cpf_model_destroy(cpf_model_t *model);
void cpf_model_reset(cpf_model_t *model);

/* one call per cycle in which the block is out of reset, before its transactions */
void cpf_model_cycle(cpf_model_t *model, uint64_t cycle);

void cpf_model_commit(cpf_model_t *model, int kind, uint64_t pc, uint32_t insn, int rd, int rs1,
                      int rs2, uint64_t value, uint64_t addr, int priv, int asid);
void cpf_model_demand(cpf_model_t *model, int cpc, uint64_t addr, int outcome);
/* lane 1 of a cycle, announced before lane 0 is stepped */
void cpf_model_demand_peer(cpf_model_t *model, int cpc, uint64_t addr, int outcome);
void cpf_model_fill(cpf_model_t *model, const uint32_t *data, uint64_t pline, int demand,
                    int prefetched, int requester, int poison, int source, int offset, int cpc,
                    int asid, int priv);
void cpf_model_feedback(cpf_model_t *model, int level, int kind, int requester, int load_id);
void cpf_model_pressure(cpf_model_t *model, int pressure);
int cpf_model_apb(cpf_model_t *model, int write, int addr, uint32_t wdata, uint32_t rdata,
                  int error);
void cpf_model_probe(cpf_model_t *model, uint64_t vpn, int asid, int priv);
void cpf_model_response(cpf_model_t *model, int status, uint64_t ppn);
int cpf_model_request(cpf_model_t *model, uint64_t pline, int level, int requester, int load_id,
                      int asid, int cancel);
void cpf_model_port_state(cpf_model_t *model, int request_valid, int probe_valid,
                          int probes_outstanding);
void cpf_model_finish(cpf_model_t *model, cpf_model_summary_t *summary);

/* the range the model allows for a counter, 0 for a counter it gives no range */
int cpf_model_event_bounds(const cpf_model_t *model, int code, uint64_t *low, uint64_t *high);

/* correlation requests and drops so far, predicted exactly or only allowed */
void cpf_model_corr_tally(const cpf_model_t *model, uint64_t tally[4]);

/* the bounds the model keeps for the early counter of one correlation table entry, 0 for an
   index outside the table */
int cpf_model_early_bounds(const cpf_model_t *model, int index, int *low, int *high);

/* arithmetic and rules, also used by the self-test */
uint32_t cpf_model_cpc(uint64_t pc);
uint32_t cpf_model_pctag(uint64_t pc);
uint32_t cpf_model_filter_hash(uint64_t vline, uint32_t ctx);
int cpf_model_canonical(uint64_t addr);
int cpf_model_first_page(uint64_t addr);
uint64_t cpf_model_alu(int op, int word_form, uint64_t a, uint64_t b);
void cpf_model_decode(uint32_t insn, cpf_model_decode_t *decode);
uint64_t cpf_model_extract(const uint32_t *data, int offset, int width, int sign);
int cpf_model_fork_budget(int remaining);
int cpf_model_window_ok(const cpf_model_t *model, uint64_t ppn);
int cpf_model_action(int pressure, int accuracy_class);
uint64_t cpf_model_register(const cpf_model_t *model, int offset);
int cpf_model_predictions(const cpf_model_t *model, uint64_t vline, int requester);
int cpf_model_requester_engine(int requester);
uint32_t cpf_model_line_hash(uint64_t vline);
int cpf_model_tracker_live(const cpf_model_t *model, uint64_t pline);

#endif
