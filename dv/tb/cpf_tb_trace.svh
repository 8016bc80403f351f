// compressed PC, as the interface specification defines it
function automatic bit [CPC_W-1:0] cpf_tb_cpc(longint unsigned pc);
  bit [63:0] p = pc;
  return p[10:1] ^ p[20:11] ^ p[30:21] ^ p[40:31] ^ {3'b000, p[47:41]};
endfunction

typedef struct {
  byte unsigned kind;
  longint unsigned pc;
  int unsigned insn;
  byte unsigned priv;
  int dest;
  longint unsigned value;
  longint unsigned addr;
  longint unsigned data;
  byte unsigned size;
} cpf_tb_rec_t;

localparam int CPF_TB_MARK_WARMUP = 1;
localparam int CPF_TB_MARK_MEASURE = 2;
localparam int CPF_TB_MARK_END = 3;

// target selection: a prefetch-free model of the reference L1
localparam int CPF_TB_SEL_SETS = 256;
localparam int CPF_TB_SEL_WAYS = 4;
localparam int CPF_TB_MAX_TARGETS = 4;

// record indices of the loads of each line, consumed in order
class cpf_tb_line_index;
  int pos[longint unsigned][$];

  function void add(longint unsigned vline, int index);
    pos[vline].push_back(index);
  endfunction

  // a load of this line commits at or after record 'from' and before
  // 'from + window'; 'from' never decreases between calls
  function bit ahead(longint unsigned vline, int from, int window);
    if (!pos.exists(vline)) return 0;
    while (pos[vline].size() > 0 && pos[vline][0] < from) void'(pos[vline].pop_front());
    return pos[vline].size() > 0 && pos[vline][0] < from + window;
  endfunction
endclass

// how a byte of the image is being learnt while the trace is read
typedef enum int {
  LEARN_WRITE,
  LEARN_FIRST_LOAD,
  LEARN_LATER_STORE
} cpf_tb_learn_e;

class cpf_tb_trace;
  cpf_tb_rec_t rec[$];
  int marker[4];
  longint unsigned seed;

  // memory image, 8-byte words with a mask of the bytes that are known
  bit [63:0] word[longint unsigned];
  bit [7:0] known[longint unsigned];
  bit [7:0] stored_later[longint unsigned];

  longint unsigned target_pc[$];
  int target_misses_model[$];
  cpf_tb_line_index target_lines = new();
  cpf_tb_line_index load_lines = new();

  function new(longint unsigned seed);
    this.seed = seed;
    foreach (marker[m]) marker[m] = -1;
  endfunction

  function bit is_load(int index);
    return rec[index].kind == "L" || rec[index].kind == "A";
  endfunction

  function bit is_store(int index);
    return rec[index].kind == "S" || rec[index].kind == "A";
  endfunction

  function void learn(longint unsigned addr, int size, longint unsigned value, cpf_tb_learn_e how);
    for (int b = 0; b < size; b++) begin
      longint unsigned byte_addr = addr + longint'(b);
      longint unsigned word_addr = byte_addr >> 3;
      int lane = int'(byte_addr & 7);
      bit [7:0] mask = known.exists(word_addr) ? known[word_addr] : 8'h00;
      bit [7:0] later = stored_later.exists(word_addr) ? stored_later[word_addr] : 8'h00;
      bit [63:0] current = word.exists(word_addr) ? word[word_addr] : 64'h0;
      bit [7:0] value_byte = value[8*b+:8];
      case (how)
        LEARN_WRITE: begin
          current[8*lane+:8] = value_byte;
          mask[lane] = 1'b1;
        end
        LEARN_FIRST_LOAD: begin
          if (!mask[lane] && !later[lane]) begin
            current[8*lane+:8] = value_byte;
            mask[lane] = 1'b1;
          end
        end
        default: begin
          if (!mask[lane]) later[lane] = 1'b1;
          stored_later[word_addr] = later;
        end
      endcase
      word[word_addr] = current;
      known[word_addr] = mask;
    end
  endfunction

  // the image at the warm-up marker: writes before it, and after it the
  // first load of every byte that no store reached first
  function void load(string path);
    int fd;
    string line;
    string kind;
    string dest;
    string value;
    string addr;
    string data;
    string size;
    cpf_tb_rec_t r;
    int fields;
    int priv;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open trace %s", path);
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      fields = $sscanf(line, "%s %h %h %d %s %s %s %s %s", kind, r.pc, r.insn, priv, dest, value,
                       addr, data, size);
      if (fields != 9) $fatal(1, "malformed trace line %0d: %s", rec.size(), line);
      r.kind = kind[0];
      r.priv = byte'(priv);
      r.dest = -1;
      if (dest != "-") begin
        r.dest = dest.substr(1, dest.len() - 1).atoi();
        if (dest[0] == "f") r.dest += 32;
        else if (r.dest == 0) r.dest = -1;
      end
      r.value = 0;
      r.addr = 0;
      r.data = 0;
      r.size = 0;
      if (value != "-") void'($sscanf(value, "%h", r.value));
      if (addr != "-") void'($sscanf(addr, "%h", r.addr));
      if (data != "-") void'($sscanf(data, "%h", r.data));
      if (size != "-") r.size = byte'(size.atoi());
      if (r.kind == "R" && r.value < 4) marker[r.value[1:0]] = rec.size();
      rec.push_back(r);

      if (r.kind == "L" || r.kind == "A") begin
        learn(r.addr, int'(r.size), r.value,
              marker[CPF_TB_MARK_WARMUP] < 0 ? LEARN_WRITE : LEARN_FIRST_LOAD);
      end
      if (r.kind == "S" || r.kind == "A") begin
        learn(r.addr, int'(r.size), r.data,
              marker[CPF_TB_MARK_WARMUP] < 0 ? LEARN_WRITE : LEARN_LATER_STORE);
      end
    end
    $fclose(fd);
    stored_later.delete();
    if (marker[CPF_TB_MARK_WARMUP] < 0 || marker[CPF_TB_MARK_MEASURE] < 0 ||
        marker[CPF_TB_MARK_END] < 0) begin
      $fatal(1, "trace %s lacks a region marker (warm-up %0d, measure %0d, end %0d)", path,
             marker[CPF_TB_MARK_WARMUP], marker[CPF_TB_MARK_MEASURE], marker[CPF_TB_MARK_END]);
    end
  endfunction

  // committed loads and stores keep the image at the commit point
  function void commit(int index);
    if (is_load(index)) learn(rec[index].addr, int'(rec[index].size), rec[index].value, LEARN_WRITE);
    if (is_store(index)) learn(rec[index].addr, int'(rec[index].size), rec[index].data, LEARN_WRITE);
  endfunction

  function bit [63:0] read_word(longint unsigned word_addr);
    bit [63:0] value = word.exists(word_addr) ? word[word_addr] : 64'h0;
    bit [7:0] mask = known.exists(word_addr) ? known[word_addr] : 8'h00;
    bit [63:0] filler;
    if (mask == 8'hff) return value;
    filler = cpf_tb_mix(word_addr ^ seed);
    for (int lane = 0; lane < 8; lane++) if (!mask[lane]) value[8*lane+:8] = filler[8*lane+:8];
    return value;
  endfunction

  function bit [LINE_W-1:0] line_data(longint unsigned vline);
    bit [LINE_W-1:0] data;
    for (int w = 0; w < WORDS_PER_LINE; w++) data[64*w+:64] = read_word(vline * 8 + longint'(w));
    return data;
  endfunction

  // Target loads: over the measured region, the load PCs with the most misses
  // in a prefetch-free LRU model of the reference L1 (warmed from the warm-up
  // marker), leaving out strided PCs (at least 3/4 of their instances repeat
  // the previous address delta), each with at least a tenth of the misses
  // of all non-strided PCs, at most four.
  function void select_targets();
    longint unsigned tag[CPF_TB_SEL_SETS*CPF_TB_SEL_WAYS];
    int unsigned age[CPF_TB_SEL_SETS*CPF_TB_SEL_WAYS];
    int unsigned tick = 0;
    int misses[longint unsigned];
    int instances[longint unsigned];
    int repeats[longint unsigned];
    longint unsigned last_addr[longint unsigned];
    longint unsigned last_delta[longint unsigned];
    longint unsigned order[$];
    int total = 0;

    foreach (tag[slot]) begin
      tag[slot] = 0;
      age[slot] = 0;
    end

    for (int i = marker[CPF_TB_MARK_WARMUP] + 1; i < marker[CPF_TB_MARK_END]; i++) begin
      longint unsigned pc;
      longint unsigned vline;
      int set;
      int victim;
      bit hit = 0;
      if (!is_load(i)) continue;
      pc = rec[i].pc;
      vline = rec[i].addr >> LINE_OFF_W;
      set = int'(vline % longint'(CPF_TB_SEL_SETS));
      victim = set * CPF_TB_SEL_WAYS;
      tick++;
      for (int way = 0; way < CPF_TB_SEL_WAYS; way++) begin
        int slot = set * CPF_TB_SEL_WAYS + way;
        if (tag[slot] == vline + 1) begin
          hit = 1;
          age[slot] = tick;
        end
        if (age[slot] < age[victim]) victim = slot;
      end
      if (!hit) begin
        tag[victim] = vline + 1;
        age[victim] = tick;
      end

      if (i < marker[CPF_TB_MARK_MEASURE]) continue;
      if (!instances.exists(pc)) begin
        instances[pc] = 0;
        misses[pc] = 0;
        repeats[pc] = 0;
        last_delta[pc] = 0;
      end else begin
        longint unsigned delta = rec[i].addr - last_addr[pc];
        if (instances[pc] >= 2 && delta == last_delta[pc]) repeats[pc]++;
        last_delta[pc] = delta;
      end
      last_addr[pc] = rec[i].addr;
      instances[pc]++;
      if (!hit) misses[pc]++;
    end

    foreach (instances[pc]) begin
      int pairs = instances[pc] - 2;
      if (pairs > 0 && repeats[pc] * 4 >= pairs * 3) continue;
      order.push_back(pc);
      total += misses[pc];
    end
    order.rsort(pc) with (misses[pc]);

    target_pc.delete();
    target_misses_model.delete();
    foreach (order[k]) begin
      if (target_pc.size() == CPF_TB_MAX_TARGETS) break;
      if (misses[order[k]] == 0 || misses[order[k]] * 10 < total) break;
      target_pc.push_back(order[k]);
      target_misses_model.push_back(misses[order[k]]);
    end

    // future lines of the target loads and of every load, for scoring requests
    for (int i = marker[CPF_TB_MARK_WARMUP] + 1; i < marker[CPF_TB_MARK_END]; i++) begin
      if (!is_load(i)) continue;
      load_lines.add(rec[i].addr >> LINE_OFF_W, i);
      if (is_target_pc(rec[i].pc)) target_lines.add(rec[i].addr >> LINE_OFF_W, i);
    end
  endfunction

  function bit is_target_pc(longint unsigned pc);
    foreach (target_pc[k]) if (target_pc[k] == pc) return 1;
    return 0;
  endfunction
endclass
