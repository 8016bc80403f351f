// bare-metal addresses: one mapped range, everything else faults
localparam longint unsigned CPF_TB_MAPPED_LO_VPN = 64'h80000;
localparam longint unsigned CPF_TB_MAPPED_HI_VPN = 64'h8ffff;
localparam longint unsigned CPF_TB_OFFSET_PAGES = 64'h4_0000;

class cpf_tb_dtlb;
  bit offset_mode = 1;
  int miss_permille = 0;
  int fault_permille = 0;
  int ready_permille = 1000;
  bit alias_enable = 0;
  longint unsigned alias_vpn;
  longint unsigned alias_target_vpn;
  cpf_tb_rng rng;

  cpf_tlb_rsp_t pending[$];
  longint pending_due[$];
  bit hit_ppn[longint unsigned];

  int probes = 0;
  int hits = 0;
  int misses = 0;
  int faults = 0;

  function new(longint unsigned seed);
    rng = new(seed ^ 64'h746c_6200);
  endfunction

  function bit mapped(longint unsigned vpn);
    return vpn >= CPF_TB_MAPPED_LO_VPN && vpn <= CPF_TB_MAPPED_HI_VPN;
  endfunction

  function longint unsigned ppn_of(longint unsigned vpn);
    if (alias_enable && vpn == alias_vpn) vpn = alias_target_vpn;
    return offset_mode ? vpn + CPF_TB_OFFSET_PAGES : vpn;
  endfunction

  // inverse of the plain mapping; an aliased page reads as its target
  function longint unsigned vpn_of(longint unsigned ppn);
    return offset_mode ? ppn - CPF_TB_OFFSET_PAGES : ppn;
  endfunction

  function bit ready();
    return ready_permille >= 1000 || rng.below(1000) < ready_permille;
  endfunction

  // one-cycle hit: the response is driven in the cycle after acceptance
  function void probe(cpf_tlb_req_t req, longint cycle);
    cpf_tlb_rsp_t rsp;
    longint unsigned vpn = longint'(req.vpn);
    probes++;
    rsp.ppn = '0;
    if (!mapped(vpn) || (fault_permille > 0 && rng.below(1000) < fault_permille)) begin
      rsp.status = TLB_FAULT;
      faults++;
    end else if (miss_permille > 0 && rng.below(1000) < miss_permille) begin
      rsp.status = TLB_MISS;
      misses++;
    end else begin
      rsp.status = TLB_HIT;
      rsp.ppn = PPN_W'(ppn_of(vpn));
      hit_ppn[longint'(rsp.ppn)] = 1;
      hits++;
    end
    pending.push_back(rsp);
    pending_due.push_back(cycle + 1);
  endfunction

  function bit response(longint cycle, output cpf_tlb_rsp_t rsp);
    rsp = '0;
    if (pending.size() == 0 || pending_due[0] > cycle) return 0;
    rsp = pending.pop_front();
    void'(pending_due.pop_front());
    return 1;
  endfunction
endclass
