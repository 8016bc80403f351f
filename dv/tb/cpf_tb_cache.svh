// tag array with LRU; a slot remembers the prefetch that filled it until used
class cpf_tb_cache;
  int sets;
  int ways;
  longint unsigned tag[];
  int unsigned age[];
  int pf[];
  int unsigned tick = 0;

  function new(int sets, int ways);
    this.sets = sets;
    this.ways = ways;
    tag = new[sets * ways];
    age = new[sets * ways];
    pf = new[sets * ways];
    foreach (tag[slot]) begin
      tag[slot] = 0;
      age[slot] = 0;
      pf[slot] = -1;
    end
  endfunction

  function int find(longint unsigned pline);
    int base = int'(pline % longint'(sets)) * ways;
    for (int way = 0; way < ways; way++) if (tag[base+way] == pline + 1) return base + way;
    return -1;
  endfunction

  function void touch(int slot);
    tick++;
    age[slot] = tick;
  endfunction

  // an invalid way first, else the least recently used
  function int victim(longint unsigned pline);
    int base = int'(pline % longint'(sets)) * ways;
    int best = base;
    for (int way = 0; way < ways; way++) begin
      if (tag[base+way] == 0) return base + way;
      if (age[base+way] < age[best]) best = base + way;
    end
    return best;
  endfunction

  function bit valid(int slot);
    return tag[slot] != 0;
  endfunction

  function longint unsigned line_of(int slot);
    return tag[slot] - 1;
  endfunction

  function void fill(int slot, longint unsigned pline, int pf_id);
    tag[slot] = pline + 1;
    pf[slot] = pf_id;
    touch(slot);
  endfunction

  function void invalidate(int slot);
    tag[slot] = 0;
    pf[slot] = -1;
    age[slot] = 0;
  endfunction
endclass
