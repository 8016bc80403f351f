#include "svdpi.h"

#include "cpf_model.h"

/* verilator builds these files as c++, and the dpi names must stay unmangled */
#ifdef __cplusplus
extern "C" {
#endif

void *cpf_refmodel_create(int commit_width, int ct_entries, int node_entries) {
  return cpf_model_create(commit_width, ct_entries, node_entries);
}

void cpf_refmodel_destroy(void *handle) { cpf_model_destroy((cpf_model_t *)handle); }

void cpf_refmodel_reset(void *handle) { cpf_model_reset((cpf_model_t *)handle); }

void cpf_refmodel_cycle(void *handle, long long cycle) {
  cpf_model_cycle((cpf_model_t *)handle, (uint64_t)cycle);
}

void cpf_refmodel_commit(void *handle, int kind, long long pc, int insn, int rd, int rs1, int rs2,
                         long long value, long long addr, int priv, int asid) {
  cpf_model_commit((cpf_model_t *)handle, kind, (uint64_t)pc, (uint32_t)insn, rd, rs1, rs2,
                   (uint64_t)value, (uint64_t)addr, priv, asid);
}

void cpf_refmodel_demand(void *handle, int cpc, long long addr, int outcome) {
  cpf_model_demand((cpf_model_t *)handle, cpc, (uint64_t)addr, outcome);
}

void cpf_refmodel_fill(void *handle, const svBitVecVal *data, long long pline, int demand,
                       int prefetched, int requester, int poison, int source, int offset, int cpc,
                       int asid, int priv) {
  cpf_model_fill((cpf_model_t *)handle, (const uint32_t *)data, (uint64_t)pline, demand,
                 prefetched, requester, poison, source, offset, cpc, asid, priv);
}

void cpf_refmodel_demand_peer(void *handle, int cpc, long long addr, int outcome) {
  cpf_model_demand_peer((cpf_model_t *)handle, cpc, (uint64_t)addr, outcome);
}

void cpf_refmodel_feedback(void *handle, int level, int kind, int requester, int load_id) {
  cpf_model_feedback((cpf_model_t *)handle, level, kind, requester, load_id);
}

void cpf_refmodel_pressure(void *handle, int pressure) {
  cpf_model_pressure((cpf_model_t *)handle, pressure);
}

int cpf_refmodel_apb(void *handle, int write, int addr, int wdata, int rdata, int error) {
  return cpf_model_apb((cpf_model_t *)handle, write, addr, (uint32_t)wdata, (uint32_t)rdata,
                       error);
}

void cpf_refmodel_probe(void *handle, long long vpn, int asid, int priv) {
  cpf_model_probe((cpf_model_t *)handle, (uint64_t)vpn, asid, priv);
}

void cpf_refmodel_response(void *handle, int status, long long ppn) {
  cpf_model_response((cpf_model_t *)handle, status, (uint64_t)ppn);
}

int cpf_refmodel_request(void *handle, long long pline, int level, int requester, int load_id,
                         int asid, int cancel) {
  return cpf_model_request((cpf_model_t *)handle, (uint64_t)pline, level, requester, load_id, asid,
                           cancel);
}

void cpf_refmodel_port_state(void *handle, int request_valid, int probe_valid,
                             int probes_outstanding) {
  cpf_model_port_state((cpf_model_t *)handle, request_valid, probe_valid, probes_outstanding);
}

void cpf_refmodel_finish(void *handle, long long *requests, long long *unpredicted,
                         long long *mismatches, long long *request_exact,
                         long long *request_allowed, long long *drop_exact,
                         long long *drop_allowed) {
  cpf_model_summary_t summary;
  cpf_model_finish((cpf_model_t *)handle, &summary);
  *requests = (long long)summary.requests;
  *unpredicted = (long long)summary.unpredicted;
  *mismatches = (long long)summary.mismatches;
  *request_exact = (long long)summary.corr_request_exact;
  *request_allowed = (long long)summary.corr_request_allowed;
  *drop_exact = (long long)summary.corr_drop_exact;
  *drop_allowed = (long long)summary.corr_drop_allowed;
}

int cpf_refmodel_event_bounds(void *handle, int code, long long *low, long long *high) {
  uint64_t low_count;
  uint64_t high_count;
  int compared = cpf_model_event_bounds((const cpf_model_t *)handle, code, &low_count, &high_count);
  *low = (long long)low_count;
  *high = (long long)high_count;
  return compared;
}

void cpf_refmodel_corr_tally(void *handle, long long *request_exact, long long *request_allowed,
                             long long *drop_exact, long long *drop_allowed) {
  uint64_t tally[4];
  cpf_model_corr_tally((const cpf_model_t *)handle, tally);
  *request_exact = (long long)tally[0];
  *request_allowed = (long long)tally[1];
  *drop_exact = (long long)tally[2];
  *drop_allowed = (long long)tally[3];
}

int cpf_refmodel_early_bounds(void *handle, int index, int *low, int *high) {
  return cpf_model_early_bounds((const cpf_model_t *)handle, index, low, high);
}

#ifdef __cplusplus
}
#endif
