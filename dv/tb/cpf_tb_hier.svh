// reference cache configuration
localparam int CPF_TB_L1_SETS = 256;
localparam int CPF_TB_L1_WAYS = 4;
localparam int CPF_TB_L1_MSHRS = 16;
localparam int CPF_TB_L1_TARGETS = 8;
localparam longint CPF_TB_L1_HIT = 2;
localparam int CPF_TB_L2_SETS = 1024;
localparam int CPF_TB_L2_WAYS = 8;
localparam int CPF_TB_L2_MSHRS = 32;
localparam longint CPF_TB_L2_HIT = 9;
localparam int CPF_TB_L2_LOOKUPS = 2;
localparam int CPF_TB_L2_QUEUE = 16;
localparam int CPF_TB_L3_SETS = 2048;
localparam int CPF_TB_L3_WAYS = 16;
localparam longint CPF_TB_L3_HIT = 20;

// LPDDR5-5500 x16: 100 ns and 11 GB/s at 533 MHz
localparam longint CPF_TB_DRAM_LATENCY = 53;
localparam longint CPF_TB_DRAM_INTERVAL = 3;

// DRAM backlog in cycles at which each pressure level starts
localparam longint CPF_TB_PRESSURE_1 = 12;
localparam longint CPF_TB_PRESSURE_2 = 36;
localparam longint CPF_TB_PRESSURE_3 = 72;

typedef struct {
  int index;
  bit [LINE_OFF_W-1:0] offset;
  bit [CPC_W-1:0] cpc;
  bit [PRIV_W-1:0] priv;
} cpf_tb_target_t;

class cpf_tb_mshr;
  bit valid = 0;
  longint unsigned pline;
  longint unsigned vline;
  int pf_id;
  bit demand;
  longint fill_cycle;
  cpf_fill_source_e source;
  cpf_tb_target_t targets[$];
endclass

class cpf_tb_l2_mshr;
  bit valid = 0;
  longint unsigned pline;
  longint done_cycle;
  int pf_id;
  bit used;
  int waiting[$];
endclass

typedef struct {
  int l1_mshr;
  int pf_id;
  longint unsigned pline;
} cpf_tb_l2_req_t;

typedef enum byte {
  PF_PENDING,
  PF_USED,
  PF_UNUSED,
  PF_REDUNDANT
} cpf_tb_pf_state_e;

typedef struct {
  cpf_engine_e engine;
  cpf_requester_e requester;
  logic [REQUEST_ID_W-1:0] load_id;
  cpf_level_e level;
  longint unsigned pline;
  longint cycle;
  int head;
  bit measured;
  bit after_warm;
  bit scored;
  bit any_load;
  bit late;
  bit in_flight;
  cpf_tb_pf_state_e state;
} cpf_tb_pf_t;

typedef struct {
  cpf_fill_t beat;
  int index;
} cpf_tb_beat_t;

class cpf_tb_hier;
  cpf_tb_cache l1;
  cpf_tb_cache l2;
  cpf_tb_cache l3;
  cpf_tb_mshr mshr[CPF_TB_L1_MSHRS];
  cpf_tb_l2_mshr l2_mshr[CPF_TB_L2_MSHRS];
  cpf_tb_l2_req_t l2_queue[$];
  cpf_tb_beat_t beats[$];
  cpf_feedback_t l1_feedback[$];
  cpf_feedback_t l2_feedback[$];
  cpf_tb_pf_t pf[$];
  int done_index[$];
  longint done_cycle[$];
  longint dram_free = 0;

  cpf_tb_trace trace;
  cpf_tb_dtlb dtlb;
  cpf_tb_rng rng;
  bit noise;
  int pressure_force = -1;

  int cancelled = 0;
  int dram_lines = 0;
  int fill_beats = 0;

  function new(cpf_tb_trace trace, cpf_tb_dtlb dtlb, longint unsigned seed, bit noise);
    this.trace = trace;
    this.dtlb = dtlb;
    this.noise = noise;
    rng = new(seed ^ 64'h6669_6c6c);
    l1 = new(CPF_TB_L1_SETS, CPF_TB_L1_WAYS);
    l2 = new(CPF_TB_L2_SETS, CPF_TB_L2_WAYS);
    l3 = new(CPF_TB_L3_SETS, CPF_TB_L3_WAYS);
    foreach (mshr[m]) mshr[m] = new();
    foreach (l2_mshr[k]) l2_mshr[k] = new();
  endfunction

  function longint unsigned translate_line(longint unsigned vline);
    return (dtlb.ppn_of(vline >> 6) << 6) | (vline & 63);
  endfunction

  function longint unsigned reverse_line(longint unsigned pline);
    return (dtlb.vpn_of(pline >> 6) << 6) | (pline & 63);
  endfunction

  function int find_mshr(longint unsigned pline);
    foreach (mshr[m]) if (mshr[m].valid && mshr[m].pline == pline) return m;
    return -1;
  endfunction

  function int free_mshr();
    foreach (mshr[m]) if (!mshr[m].valid) return m;
    return -1;
  endfunction

  function int find_l2_mshr(longint unsigned pline);
    foreach (l2_mshr[k]) if (l2_mshr[k].valid && l2_mshr[k].pline == pline) return k;
    return -1;
  endfunction

  function int free_l2_mshr();
    foreach (l2_mshr[k]) if (!l2_mshr[k].valid) return k;
    return -1;
  endfunction

  function void complete(int index, longint cycle);
    done_index.push_back(index);
    done_cycle.push_back(cycle);
  endfunction

  function void feedback(int id, cpf_feedback_kind_e kind);
    cpf_feedback_t event_out;
    event_out.kind = kind;
    event_out.requester = pf[id].requester;
    event_out.load_id = pf[id].load_id;
    if (pf[id].level == LEVEL_L1) l1_feedback.push_back(event_out);
    else l2_feedback.push_back(event_out);
  endfunction

  function void pf_used(int id, bit late);
    if (id < 0 || pf[id].state != PF_PENDING) return;
    pf[id].state = PF_USED;
    pf[id].late = late;
    feedback(id, FEEDBACK_USED);
  endfunction

  function void pf_unused(int id);
    if (id < 0 || pf[id].state != PF_PENDING) return;
    pf[id].state = PF_UNUSED;
    feedback(id, FEEDBACK_UNUSED_EVICT);
  endfunction

  function void l1_evict(int slot);
    pf_unused(l1.pf[slot]);
    l1.invalidate(slot);
  endfunction

  // inclusive L2: a victim leaves the L1 too and moves to the L3
  function void l2_evict(int slot);
    longint unsigned pline = l2.line_of(slot);
    int l1_slot = l1.find(pline);
    if (l1_slot >= 0) l1_evict(l1_slot);
    pf_unused(l2.pf[slot]);
    l2.invalidate(slot);
    l3.fill(l3.victim(pline), pline, -1);
  endfunction

  function void l1_install(longint unsigned pline, int pf_id);
    int slot = l1.victim(pline);
    if (l1.valid(slot)) l1_evict(slot);
    l1.fill(slot, pline, pf_id);
  endfunction

  function void l2_install(longint unsigned pline, int pf_id);
    int slot = l2.find(pline);
    if (slot < 0) begin
      slot = l2.victim(pline);
      if (l2.valid(slot)) l2_evict(slot);
    end
    l2.fill(slot, pline, pf_id);
  endfunction

  // demand load: 1 hit, 0 miss in an MSHR, -1 no room this cycle; late is
  // set for a miss that merges into the MSHR of a prefetch
  function int access(int index, longint unsigned vaddr, longint unsigned pc, bit [PRIV_W-1:0] priv,
                      longint cycle, output cpf_outcome_e outcome, output bit late);
    longint unsigned vline = vaddr >> LINE_OFF_W;
    longint unsigned pline = translate_line(vline);
    int slot = l1.find(pline);
    int m;
    cpf_tb_target_t target;
    outcome = DEMAND_MISS;
    late = 0;
    if (slot >= 0) begin
      l1.touch(slot);
      outcome = DEMAND_HIT;
      if (l1.pf[slot] >= 0) begin
        outcome = DEMAND_PREFETCH_HIT;
        pf_used(l1.pf[slot], 0);
        l1.pf[slot] = -1;
      end
      complete(index, cycle + CPF_TB_L1_HIT);
      return 1;
    end

    target.index = index;
    target.offset = vaddr[LINE_OFF_W-1:0];
    target.cpc = cpf_tb_cpc(pc);
    target.priv = priv;
    m = find_mshr(pline);
    if (m >= 0) begin
      if (mshr[m].targets.size() >= CPF_TB_L1_TARGETS) return -1;
      mshr[m].targets.push_back(target);
      late = mshr[m].pf_id >= 0;
      if (!mshr[m].demand) pf_used(mshr[m].pf_id, 1);
      mshr[m].demand = 1;
      return 0;
    end

    m = free_mshr();
    if (m < 0) return -1;
    mshr[m].valid = 1;
    mshr[m].pline = pline;
    mshr[m].vline = vline;
    mshr[m].pf_id = -1;
    mshr[m].demand = 1;
    mshr[m].fill_cycle = -1;
    mshr[m].targets.delete();
    mshr[m].targets.push_back(target);
    l2_queue.push_back('{l1_mshr: m, pf_id: -1, pline: pline});
    return 0;
  endfunction

  // the request port stalls while the L1 has no free MSHR
  function bit ready();
    return free_mshr() >= 0 && l2_queue.size() < CPF_TB_L2_QUEUE;
  endfunction

  function int accept(cpf_request_t req, longint cycle, int head, bit measured, bit after_warm,
                      bit scored, bit any_load);
    cpf_tb_pf_t record;
    longint unsigned pline = longint'(req.pline);
    int id = pf.size();
    int m;
    record.engine = cpf_requester_engine(req.requester);
    record.requester = req.requester;
    record.load_id = req.load_id;
    record.level = req.level;
    record.pline = pline;
    record.cycle = cycle;
    record.head = head;
    record.measured = measured;
    record.after_warm = after_warm;
    record.scored = scored;
    record.any_load = any_load;
    record.late = 0;
    record.in_flight = 0;
    record.state = PF_PENDING;
    pf.push_back(record);

    if (req.level == LEVEL_L1) begin
      if (l1.find(pline) >= 0 || find_mshr(pline) >= 0) begin
        pf[id].state = PF_REDUNDANT;
        pf[id].in_flight = find_mshr(pline) >= 0;
        return id;
      end
      m = free_mshr();
      if (m < 0) $fatal(1, "prefetch accepted with every L1 MSHR busy");
      mshr[m].valid = 1;
      mshr[m].pline = pline;
      mshr[m].vline = reverse_line(pline);
      mshr[m].pf_id = id;
      mshr[m].demand = 0;
      mshr[m].fill_cycle = -1;
      mshr[m].targets.delete();
      l2_queue.push_back('{l1_mshr: m, pf_id: -1, pline: pline});
    end else begin
      if (l2.find(pline) >= 0 || find_l2_mshr(pline) >= 0) begin
        pf[id].state = PF_REDUNDANT;
        return id;
      end
      l2_queue.push_back('{l1_mshr: -1, pf_id: id, pline: pline});
    end
    return id;
  endfunction

  function void lookup_l2(longint cycle);
    for (int n = 0; n < CPF_TB_L2_LOOKUPS && l2_queue.size() > 0; n++) begin
      cpf_tb_l2_req_t r = l2_queue[0];
      int slot = l2.find(r.pline);
      int k;
      longint start;
      if (slot >= 0) begin
        l2.touch(slot);
        if (r.l1_mshr >= 0) begin
          cpf_tb_mshr m = mshr[r.l1_mshr];
          m.source = FILL_FROM_L2;
          if (l2.pf[slot] >= 0) begin
            m.source = FILL_FROM_L2_PREFETCHED;
            if (m.demand) begin
              pf_used(l2.pf[slot], 0);
              l2.pf[slot] = -1;
            end
          end
          m.fill_cycle = cycle + CPF_TB_L1_HIT + CPF_TB_L2_HIT;
        end else begin
          pf[r.pf_id].state = PF_REDUNDANT;
        end
        void'(l2_queue.pop_front());
        continue;
      end

      k = find_l2_mshr(r.pline);
      if (k >= 0) begin
        if (r.l1_mshr >= 0) begin
          l2_mshr[k].waiting.push_back(r.l1_mshr);
          if (mshr[r.l1_mshr].demand && !l2_mshr[k].used) begin
            pf_used(l2_mshr[k].pf_id, 1);
            l2_mshr[k].used = 1;
          end
        end else begin
          pf[r.pf_id].state = PF_REDUNDANT;
        end
        void'(l2_queue.pop_front());
        continue;
      end

      k = free_l2_mshr();
      if (k < 0) break;
      start = cycle + CPF_TB_L1_HIT + CPF_TB_L2_HIT + CPF_TB_L3_HIT;
      slot = l3.find(r.pline);
      if (slot >= 0) begin
        l3.invalidate(slot);
        l2_mshr[k].done_cycle = start;
      end else begin
        if (dram_free > start) start = dram_free;
        dram_free = start + CPF_TB_DRAM_INTERVAL;
        l2_mshr[k].done_cycle = start + CPF_TB_DRAM_LATENCY;
        dram_lines++;
      end
      l2_mshr[k].valid = 1;
      l2_mshr[k].pline = r.pline;
      l2_mshr[k].pf_id = r.pf_id;
      l2_mshr[k].used = r.l1_mshr >= 0 && mshr[r.l1_mshr].demand;
      l2_mshr[k].waiting.delete();
      if (r.l1_mshr >= 0) l2_mshr[k].waiting.push_back(r.l1_mshr);
      void'(l2_queue.pop_front());
    end
  endfunction

  function bit [LINE_W-1:0] fill_data(cpf_tb_mshr m);
    bit [LINE_W-1:0] data;
    if (noise) return rng.line();
    data = trace.line_data(m.vline);
    foreach (m.targets[t]) begin
      int offset = int'(m.targets[t].offset);
      cpf_tb_rec_t r = trace.rec[m.targets[t].index];
      for (int b = 0; b < int'(r.size) && offset + b < LINE_BYTES; b++)
        data[8*(offset+b)+:8] = r.value[8*b+:8];
    end
    return data;
  endfunction

  function void fill_l1(cpf_tb_mshr m);
    cpf_tb_beat_t entry;
    bit prefetched = m.pf_id >= 0;
    l1_install(m.pline, (prefetched && !m.demand) ? m.pf_id : -1);

    entry.beat = '0;
    entry.beat.data = fill_data(m);
    entry.beat.pline = PLINE_W'(m.pline);
    entry.beat.prefetched = prefetched;
    entry.beat.requester = prefetched ? pf[m.pf_id].requester : REQ_CORR_DEMAND;
    entry.beat.poison = 1'b0;
    entry.beat.source = m.source;
    entry.index = -1;
    if (m.targets.size() == 0) begin
      entry.beat.demand = 1'b0;
      beats.push_back(entry);
    end
    foreach (m.targets[t]) begin
      entry.beat.demand = 1'b1;
      entry.beat.offset = m.targets[t].offset;
      entry.beat.cpc = m.targets[t].cpc;
      entry.beat.asid = '0;
      entry.beat.priv = m.targets[t].priv;
      entry.index = m.targets[t].index;
      beats.push_back(entry);
    end
    m.valid = 0;
  endfunction

  function void begin_cycle(longint cycle);
    foreach (l2_mshr[k]) begin
      if (!l2_mshr[k].valid || l2_mshr[k].done_cycle > cycle) continue;
      l2_install(l2_mshr[k].pline, l2_mshr[k].used ? -1 : l2_mshr[k].pf_id);
      foreach (l2_mshr[k].waiting[w]) begin
        mshr[l2_mshr[k].waiting[w]].fill_cycle = cycle;
        mshr[l2_mshr[k].waiting[w]].source = FILL_FROM_MEMORY;
      end
      l2_mshr[k].valid = 0;
    end
    foreach (mshr[m]) begin
      if (mshr[m].valid && mshr[m].fill_cycle >= 0 && mshr[m].fill_cycle <= cycle) fill_l1(mshr[m]);
    end
  endfunction

  // one fill beat a cycle; its target's data is usable in the next cycle
  function bit next_beat(longint cycle, output cpf_fill_t beat);
    cpf_tb_beat_t entry;
    beat = '0;
    if (beats.size() == 0) return 0;
    entry = beats.pop_front();
    if (entry.index >= 0) complete(entry.index, cycle + 1);
    beat = entry.beat;
    fill_beats++;
    return 1;
  endfunction

  function bit next_feedback(bit l2_port, output cpf_feedback_t event_out);
    event_out = '0;
    if (!l2_port && l1_feedback.size() > 0) begin
      event_out = l1_feedback.pop_front();
      return 1;
    end
    if (l2_port && l2_feedback.size() > 0) begin
      event_out = l2_feedback.pop_front();
      return 1;
    end
    return 0;
  endfunction

  function bit [PRESSURE_W-1:0] pressure(longint cycle);
    longint backlog = dram_free - cycle;
    if (pressure_force >= 0) return PRESSURE_W'(pressure_force);
    if (backlog >= CPF_TB_PRESSURE_3) return 2'd3;
    if (backlog >= CPF_TB_PRESSURE_2) return 2'd2;
    if (backlog >= CPF_TB_PRESSURE_1) return 2'd1;
    return 2'd0;
  endfunction
endclass
