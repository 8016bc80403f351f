// core model: 288-entry window, loads issued in dataflow order
localparam int CPF_TB_ROB = 288;
localparam int CPF_TB_DISPATCH = 5;
localparam int CPF_TB_LOAD_PORTS = 2;
localparam int CPF_TB_BIMODAL = 4096;
localparam longint CPF_TB_REDIRECT = 8;
localparam longint CPF_TB_UNKNOWN = 64'h7fff_ffff_ffff_ffff;

class cpf_tb_core;
  cpf_tb_trace trace;
  cpf_tb_hier hier;
  cpf_tb_rng rng;
  int commit_width;
  bit noise;
  int first;
  int last;

  int head;
  int tail;
  longint done[CPF_TB_ROB];
  longint ready[CPF_TB_ROB];
  longint dispatched[CPF_TB_ROB];
  longint eligible[CPF_TB_ROB];
  int pending[CPF_TB_ROB];
  int deps[CPF_TB_ROB][$];
  int producer[64];
  int ready_loads[$];
  int work_index[$];
  longint work_time[$];
  int src[3];
  bit [1:0] bimodal[CPF_TB_BIMODAL];
  int redirect = -1;

  cpf_commit_t commit_lane[$];
  cpf_demand_t demand_lane[$];

  int committed = 0;
  longint marker_cycle[4];
  int marker_commit[4];
  bit finished = 0;
  longint last_commit_cycle = 0;

  int branches = 0;
  int mispredicts = 0;
  int measured_loads = 0;
  int measured_misses = 0;
  int measured_prefetch_hits = 0;
  int target_misses = 0;
  int target_late = 0;
  int target_misses_pc[longint unsigned];

  function new(cpf_tb_trace trace, cpf_tb_hier hier, int commit_width, bit noise,
               longint unsigned seed);
    this.trace = trace;
    this.hier = hier;
    this.commit_width = commit_width;
    this.noise = noise;
    rng = new(seed ^ 64'h636f_7265);
    first = trace.marker[CPF_TB_MARK_WARMUP];
    last = trace.marker[CPF_TB_MARK_END];
    head = first;
    tail = first;
    foreach (producer[r]) producer[r] = -1;
    foreach (bimodal[b]) bimodal[b] = 2'b10;
    foreach (marker_cycle[m]) begin
      marker_cycle[m] = -1;
      marker_commit[m] = -1;
    end
    foreach (trace.target_pc[k]) target_misses_pc[trace.target_pc[k]] = 0;
  endfunction

  function int xreg(bit [4:0] index);
    return index == 0 ? -1 : int'(index);
  endfunction

  // source registers from the instruction word; 0-31 integer, 32-63 FP
  function void decode_sources(bit [31:0] insn);
    bit [4:0] rs1 = insn[19:15];
    bit [4:0] rs2 = insn[24:20];
    bit [4:0] rs3 = insn[31:27];
    src = '{-1, -1, -1};
    case (insn[6:0])
      7'h03, 7'h07, 7'h13, 7'h1b, 7'h67: src[0] = xreg(rs1);
      7'h23, 7'h33, 7'h3b, 7'h2f, 7'h63: begin
        src[0] = xreg(rs1);
        src[1] = xreg(rs2);
      end
      7'h27: begin
        src[0] = xreg(rs1);
        src[1] = 32 + int'(rs2);
      end
      7'h73: if (insn[13:12] != 2'b00 && !insn[14]) src[0] = xreg(rs1);
      7'h43, 7'h47, 7'h4b, 7'h4f: src = '{32 + int'(rs1), 32 + int'(rs2), 32 + int'(rs3)};
      7'h53: begin
        case (insn[31:27])
          5'h1a, 5'h1e: src[0] = xreg(rs1);
          5'h08, 5'h0b, 5'h18, 5'h1c: src[0] = 32 + int'(rs1);
          default: begin
            src[0] = 32 + int'(rs1);
            src[1] = 32 + int'(rs2);
          end
        endcase
      end
      default: ;
    endcase
  endfunction

  function int latency(bit [31:0] insn);
    if ((insn[6:0] == 7'h33 || insn[6:0] == 7'h3b) && insn[31:25] == 7'h01) return insn[14] ? 20 : 3;
    if (insn[6:0] == 7'h53) return (insn[31:27] == 5'h03 || insn[31:27] == 5'h0b) ? 20 : 4;
    if (insn[6:4] == 3'b100) return 4;
    return 1;
  endfunction

  // Conditional branches go through a bimodal predictor. A mispredicted one
  // holds dispatch until it resolves plus the redirect penalty, because the
  // trace has no wrong path and a perfect front end would let every consumer
  // in long before its producer's line arrives.
  function bit mispredicted(int index);
    cpf_tb_rec_t r = trace.rec[index];
    bit [31:0] insn = r.insn;
    longint unsigned offset;
    bit taken;
    bit predicted;
    int entry;
    if (insn[6:0] != 7'h63 || index + 1 >= trace.rec.size()) return 0;
    offset = longint'(signed'({insn[31], insn[7], insn[30:25], insn[11:8], 1'b0}));
    taken = trace.rec[index+1].pc == r.pc + offset;
    entry = int'((r.pc >> 1) % longint'(CPF_TB_BIMODAL));
    predicted = bimodal[entry][1];
    branches++;
    if (taken && bimodal[entry] != 2'b11) bimodal[entry] += 1;
    if (!taken && bimodal[entry] != 2'b00) bimodal[entry] -= 1;
    if (taken == predicted) return 0;
    mispredicts++;
    return 1;
  endfunction

  function bit front_end_blocked(longint cycle);
    int slot;
    if (redirect < 0) return 0;
    slot = redirect % CPF_TB_ROB;
    if (redirect >= head && (done[slot] == CPF_TB_UNKNOWN || done[slot] + CPF_TB_REDIRECT > cycle))
      return 1;
    redirect = -1;
    return 0;
  endfunction

  function void drain_work();
    while (work_index.size() > 0) begin
      int index = work_index.pop_front();
      longint when = work_time.pop_front();
      int slot = index % CPF_TB_ROB;
      done[slot] = when;
      foreach (deps[slot][k]) begin
        int dep = deps[slot][k];
        int dep_slot = dep % CPF_TB_ROB;
        if (ready[dep_slot] < when) ready[dep_slot] = when;
        pending[dep_slot]--;
        if (pending[dep_slot] == 0) schedule(dep);
      end
      deps[slot].delete();
    end
  endfunction

  function void schedule(int index);
    int slot = index % CPF_TB_ROB;
    longint start = ready[slot] > dispatched[slot] + 1 ? ready[slot] : dispatched[slot] + 1;
    if (trace.is_load(index)) begin
      int position = ready_loads.size();
      eligible[slot] = start;
      while (position > 0 && ready_loads[position-1] > index) position--;
      ready_loads.insert(position, index);
    end else begin
      work_index.push_back(index);
      work_time.push_back(start + longint'(latency(trace.rec[index].insn)));
    end
  endfunction

  function void dispatch(longint cycle);
    int index = tail;
    int slot = index % CPF_TB_ROB;
    done[slot] = CPF_TB_UNKNOWN;
    ready[slot] = 0;
    dispatched[slot] = cycle;
    pending[slot] = 0;
    deps[slot].delete();
    decode_sources(trace.rec[index].insn);
    foreach (src[k]) begin
      int from;
      if (src[k] < 0) continue;
      from = producer[src[k]];
      if (from < head) continue;
      if (done[from%CPF_TB_ROB] == CPF_TB_UNKNOWN) begin
        pending[slot]++;
        deps[from%CPF_TB_ROB].push_back(index);
      end else if (done[from%CPF_TB_ROB] > ready[slot]) begin
        ready[slot] = done[from%CPF_TB_ROB];
      end
    end
    if (trace.rec[index].dest >= 0) producer[trace.rec[index].dest] = index;
    if (mispredicted(index)) redirect = index;
    tail++;
    if (pending[slot] == 0) begin
      schedule(index);
      drain_work();
    end
  endfunction

  function bit in_measured(int index);
    return index > trace.marker[CPF_TB_MARK_MEASURE] && index < trace.marker[CPF_TB_MARK_END];
  endfunction

  function void issue(longint cycle);
    int ports = 0;
    int k = 0;
    while (k < ready_loads.size() && ports < CPF_TB_LOAD_PORTS) begin
      int index = ready_loads[k];
      cpf_tb_rec_t r = trace.rec[index];
      cpf_outcome_e outcome;
      bit late;
      cpf_demand_t lane;
      if (eligible[index%CPF_TB_ROB] > cycle ||
          hier.access(index, r.addr, r.pc, r.priv[PRIV_W-1:0], cycle, outcome, late) < 0) begin
        k++;
        continue;
      end
      ports++;
      ready_loads.delete(k);
      lane.cpc = cpf_tb_cpc(r.pc);
      lane.addr = r.addr;
      lane.outcome = outcome;
      demand_lane.push_back(lane);
      if (in_measured(index)) begin
        measured_loads++;
        if (outcome == DEMAND_PREFETCH_HIT) measured_prefetch_hits++;
        if (outcome == DEMAND_MISS) begin
          measured_misses++;
          if (target_misses_pc.exists(r.pc)) begin
            target_misses++;
            target_misses_pc[r.pc]++;
            if (late) target_late++;
          end
        end
      end
    end
  endfunction

  function cpf_commit_t record(int index);
    cpf_tb_rec_t r = trace.rec[index];
    cpf_commit_t c;
    c.kind = REC_INSN;
    c.pc = r.pc;
    c.insn = r.insn;
    c.rd = r.insn[11:7];
    c.rs1 = r.insn[19:15];
    c.rs2 = r.insn[24:20];
    c.value = r.dest >= 0 ? r.value : 64'h0;
    if (noise && trace.is_load(index)) c.value = rng.next();
    c.addr = (r.kind == "I" || r.kind == "R") ? 64'h0 : r.addr;
    c.priv = r.priv[PRIV_W-1:0];
    c.asid = '0;
    return c;
  endfunction

  function void retire(longint cycle);
    while (commit_lane.size() < commit_width && head < tail) begin
      int slot = head % CPF_TB_ROB;
      cpf_tb_rec_t r;
      if (done[slot] == CPF_TB_UNKNOWN || done[slot] > cycle) break;
      r = trace.rec[head];
      commit_lane.push_back(record(head));
      trace.commit(head);
      if (r.kind == "R" && r.value < 4) begin
        marker_cycle[r.value[1:0]] = cycle;
        marker_commit[r.value[1:0]] = committed;
      end
      if (r.dest >= 0 && producer[r.dest] == head) producer[r.dest] = -1;
      head++;
      committed++;
      last_commit_cycle = cycle;
    end
    if (head > last) finished = 1;
  endfunction

  function void step(longint cycle);
    commit_lane.delete();
    demand_lane.delete();
    while (hier.done_index.size() > 0) begin
      work_index.push_back(hier.done_index.pop_front());
      work_time.push_back(hier.done_cycle.pop_front());
    end
    drain_work();
    retire(cycle);
    issue(cycle);
    for (int n = 0; n < CPF_TB_DISPATCH && tail <= last && tail - head < CPF_TB_ROB; n++) begin
      if (front_end_blocked(cycle)) break;
      dispatch(cycle);
    end
  endfunction

  // the commit point is inside the measured region
  function bit measuring();
    return head > trace.marker[CPF_TB_MARK_MEASURE] && head <= trace.marker[CPF_TB_MARK_END];
  endfunction
endclass
