// two continuations for one line

localparam logic [63:0] PC_NODE_PTR = CODE_BASE + 64'h700;
localparam logic [63:0] PC_NODE_PAYLOAD = CODE_BASE + 64'h704;
localparam logic [63:0] PC_NODE_NEXT = CODE_BASE + 64'h708;
localparam logic [63:0] PC_NODE_BRANCH = CODE_BASE + 64'h70C;
localparam logic [63:0] PAYLOAD_BASE = 64'h0000_0000_6800_0000;
localparam int unsigned PAYLOAD_ROUND_ITERATIONS = 4;
localparam int unsigned PAYLOAD_ROUND_FILLER = 128;
localparam int unsigned PAYLOAD_ROUNDS = 6;

logic [63:0] payloads[$];

function automatic logic [63:0] payload_address(input logic [63:0] region, input int unsigned i);
  return PAYLOAD_BASE + (region - NODE_BASE) + 64'(i) * 64'h2080;
endfunction

// every node holds a payload pointer at offset 0 and the next node at offset 8
task automatic build_payload_list(input int unsigned length, input logic [63:0] region);
  /*verilator no_inline_task*/
  build_list(length, region);
  payloads.delete();
  for (int unsigned i = 0; i <= length; i++) begin
    payloads.push_back(payload_address(region, i));
    u_l1.write_word({u_dtlb.physical_line(list_nodes[i]), 6'd0}, payloads[i]);
  end
endtask

// ld a5,0(a0); ld a6,0(a5); ld a0,8(a0); bne a0,zero
// Each round of four iterations is closed by filler and a quiet gap, so every
// tree ends inside its round and the detector is idle at the next root. The
// payload load roots the first two trees and the next load the last two.
task automatic train_payload_list(input int unsigned rounds);
  /*verilator no_inline_task*/
  logic [CPC_W-1:0] cpcs[$];
  cpf_outcome_e outcomes[$];
  int unsigned i;
  cpcs = '{hash_cpc(PC_NODE_NEXT), hash_cpc(PC_NODE_PAYLOAD)};
  outcomes = '{DEMAND_MISS, DEMAND_MISS};
  train_sample(cpcs, outcomes, 2);
  build_payload_list(rounds * PAYLOAD_ROUND_ITERATIONS, NODE_BASE);
  commit(PC_NODE_PTR - 4, insn_lui(A0, list_nodes[0][31:12]), list_nodes[0], '0);
  i = 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    for (int unsigned step = 0; step < PAYLOAD_ROUND_ITERATIONS; step++) begin
      commit(PC_NODE_PTR, insn_ld(A5, A0, 0), payloads[i], list_nodes[i]);
      commit(PC_NODE_PAYLOAD, insn_ld(A6, A5, 0), 64'(i), payloads[i]);
      commit(PC_NODE_NEXT, insn_ld(A0, A0, 8), list_nodes[i+1], list_nodes[i] + 8);
      commit(PC_NODE_BRANCH, insn_bne(A0, X0, -12), '0, '0);
      i++;
    end
    commit_filler(PAYLOAD_ROUND_FILLER);
    u_core.drain();
    cycles(QUIET_CYCLES);
  end
  cycles(QUIET_CYCLES);
endtask

// The chain from the next pointer reaches the next node's line through both the
// payload pointer and the next pointer, so two candidates of one line carry
// different continuations, and the queue keeps the one that arrives first.
task automatic test_hop_two_continuations();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] pline;
  int node_line;
  int payload_hops;
  int node_hops;
  setup(CTRL_CORR_ONLY);
  train_payload_list(PAYLOAD_ROUNDS);
  check_training();
  u_l1.auto_fill = 1'b1;
  build_payload_list(4, list_region(1));
  pline = u_dtlb.physical_line(list_nodes[0]);
  u_l1.push_fill(u_l1.demand_beat(pline, 6'd8, hash_cpc(PC_NODE_NEXT), run_asid, run_priv), 0);
  cycles(30 * CHAIN_BUDGET);

  node_line = count_transfers(u_dtlb.physical_line(list_nodes[1]), 0);
  payload_hops = count_transfers(u_dtlb.physical_line(payloads[1]), 0);
  node_hops = count_transfers(u_dtlb.physical_line(list_nodes[2]), 0);
  $display("%s measured node line %0d, payload hop %0d, next-node hop %0d", test_name, node_line,
           payload_hops, node_hops);
  check(node_line == 1, $sformatf("line of node 1 requested %0d times", node_line));
  check(payload_hops + node_hops == 1, $sformatf(
        "%0d payload and %0d next-node hops from one line, expected one continuation",
        payload_hops,
        node_hops
        ));
endtask

task automatic run_hop_test(input string name, output logic found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "hop_two_continuations": test_hop_two_continuations();
    default: found = 1'b0;
  endcase
endtask
