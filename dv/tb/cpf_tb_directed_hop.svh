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

// a hop that attaches to a demoted stride entry in the cycle its response passes

localparam logic [63:0] PC_ATTACH_STRIDE = CODE_BASE + 64'h740;
localparam logic [31:0] BASELINE_STRIDE_NEAR = 32'h0000_4211;
localparam logic [63:0] ATTACH_CALIBRATION_LINE = 64'h8040;
localparam int unsigned ATTACH_CALIBRATION_DELAY = 40;
localparam int unsigned ATTACH_SWEEP = 3;
localparam int unsigned ATTACH_WATCH = 40;
localparam int unsigned ATTACH_SETTLE = 30;

// edges that sample each event of one run, 0 when not seen
typedef struct {
  longint unsigned probe_edge;
  longint unsigned fill_edge;
  longint unsigned hop_probe_edge;
  longint unsigned response_edge;
  longint unsigned request_edge;
  int unsigned probes;
} attach_timing_t;

// four misses 64 bytes apart descending onto the target, so the fourth one
// triggers with stride -64 and offers the target's line alone
task automatic attach_stride(input logic [63:0] target, input int unsigned run);
  /*verilator no_inline_task*/
  for (int i = 4; i >= 1; i--) begin
    u_core.demand(hash_cpc(PC_ATTACH_STRIDE + 64'(4 * run)), target + 64'(i) * 64, DEMAND_MISS);
    cycles(2);
  end
endtask

task automatic attach_watch(input int unsigned span, input logic [PLINE_W-1:0] head_line,
                            input logic [VPN_W-1:0] hop_vpn, input logic [PLINE_W-1:0] target_line,
                            inout attach_timing_t timing);
  /*verilator no_inline_task*/
  for (int unsigned i = 0; i < span; i++) begin
    @(posedge clk);
    if (l1_cpf_fill_valid_s0 && (l1_cpf_fill_s0.pline == head_line) && (timing.fill_edge == 0)) begin
      timing.fill_edge = edge_count + 1;
    end
    if (cpf_dtlb_req_valid_s10 && dtlb_cpf_req_ready_s10) begin
      timing.probes++;
      if ((cpf_dtlb_req_s10.vpn == hop_vpn) && (timing.hop_probe_edge == 0)) begin
        timing.hop_probe_edge = edge_count + 1;
      end
    end
    if (dtlb_cpf_rsp_valid_s11 && (timing.response_edge == 0)) timing.response_edge = edge_count + 1;
    if (cpf_l1_req_valid_s12 && (cpf_l1_req_s12.pline == target_line) &&
        (timing.request_edge == 0)) begin
      timing.request_edge = edge_count + 1;
    end
  end
endtask

// The stride candidate is granted at pressure 3, so it is demoted and queued at
// L2, and the pressure falls to 0 before the list's candidate competes, so that
// one is granted at L1. Both requesters are HIGH after reset.
task automatic attach_run(input logic [63:0] target, input int unsigned delay,
                          input int unsigned run, output attach_timing_t timing);
  /*verilator no_inline_task*/
  timing = '{default: 0};
  u_dtlb.response_delay = delay;
  @(negedge clk);
  mem_cpf_pressure_s0 = 2'd3;
  cycles(4);
  attach_stride(target, run);
  for (int unsigned i = 0; (i < REQUEST_TIMEOUT) && (timing.probe_edge == 0); i++) begin
    @(posedge clk);
    if (cpf_dtlb_req_valid_s10 && dtlb_cpf_req_ready_s10 &&
        (cpf_dtlb_req_s10.vpn == target[SV48_VA_W-1:PAGE_OFF_W])) begin
      timing.probe_edge = edge_count + 1;
    end
  end
  @(negedge clk);
  mem_cpf_pressure_s0 = 2'd0;
  if (timing.probe_edge == 0) begin
    fail($sformatf("test setup: run %0d, the stride candidate sent no probe", run));
    return;
  end
  push_list_head(list_nodes[0]);
  attach_watch(delay + ATTACH_WATCH, u_dtlb.physical_line(list_nodes[0]),
               list_nodes[1][SV48_VA_W-1:PAGE_OFF_W], u_dtlb.physical_line(target), timing);
  u_dtlb.response_delay = 0;
endtask

function automatic logic attach_seen(input attach_timing_t timing, input logic with_hop_probe);
  return (timing.fill_edge != 0) && (timing.response_edge != 0) && (timing.request_edge != 0) &&
      (!with_hop_probe || (timing.hop_probe_edge != 0));
endfunction

// A candidate inserted into an empty queue is loaded into the probe register in
// its insertion cycle and presented in the next one, and an entry that passes
// its response checks with no other ready entry is loaded into the request
// register in that cycle and presented in the next one. The first run measures
// both offsets, and the sweep sets the DTLB delay so that the stride entry's
// response passes in the cycle in which the list's candidate for the same line
// is inserted, then one and two cycles later.
task automatic test_hop_attach_response_cycle();
  /*verilator no_inline_task*/
  attach_timing_t timing;
  logic [63:0] target;
  logic [PLINE_W-1:0] target_line;
  logic [PLINE_W-1:0] next_line;
  int unsigned hop_offset;
  int unsigned request_offset;
  int unsigned fill_offset;
  int unsigned serial;
  int unsigned collisions;
  int unsigned issued;
  int unsigned hops;
  int unsigned duplicates;
  int unsigned demoted;
  longint unsigned arrival;
  longint unsigned passing;
  int collide_delay;
  int index;
  logic raised;
  string level;
  setup(CTRL_CORR_ONLY);
  train_list(200, 1'b0);
  check_training();
  u_l1.auto_fill = 1'b0;
  reg_write(REG_CTRL, CTRL_CORR_STRIDE);
  reg_write(REG_BASELINE, BASELINE_STRIDE_NEAR);

  // calibration: the stride line lies away from the list
  serial = quiet_list_region(1, 2);
  build_list(2, list_region(serial));
  target = list_region(serial) + ATTACH_CALIBRATION_LINE;
  for (int i = 1; i <= 4; i++) begin
    check(demand_line_hash(target + 64'(i) * 64) != demand_line_hash(list_nodes[1]),
          "test setup: a stride access shares the line hash of node 1");
  end
  attach_run(target, ATTACH_CALIBRATION_DELAY, 0, timing);
  stop_if_failed();
  check(attach_seen(timing, 1'b1), $sformatf(
        "calibration: fill %0d, hop probe %0d, response %0d, request %0d, an event was not seen",
        timing.fill_edge,
        timing.hop_probe_edge,
        timing.response_edge,
        timing.request_edge
        ));
  check(timing.response_edge == timing.probe_edge + ATTACH_CALIBRATION_DELAY + 1,
        "test setup: the DTLB model did not answer after the set delay");
  stop_if_failed();
  fill_offset = int'(timing.fill_edge - timing.probe_edge);
  hop_offset = int'(timing.hop_probe_edge - timing.fill_edge);
  request_offset = int'(timing.request_edge - timing.response_edge);
  collide_delay = int'(fill_offset + hop_offset) - int'(request_offset) - 1;
  $display("%s measured fill %0d edges after the probe, hop probe %0d after the fill, %s %0d",
           test_name, fill_offset, hop_offset, "request after the response", request_offset);
  $display("%s measured collision at DTLB delay %0d", test_name, collide_delay);
  cycles(ATTACH_SETTLE);
  index = find_transfer(u_dtlb.physical_line(target), 0);
  if (index < 0) begin
    fail("calibration: the stride line was not requested");
  end else begin
    check(u_l1.transfers[index].level == LEVEL_L2,
          "calibration: a stride candidate granted at pressure 3 was not demoted");
  end
  index = find_transfer(u_dtlb.physical_line(list_nodes[1]), 0);
  if (index < 0) begin
    fail("calibration: node 1 was not requested");
  end else begin
    check(u_l1.transfers[index].level == LEVEL_L1,
          "calibration: node 1 granted at pressure 0 was demoted");
  end
  check(collide_delay >= 0, "test setup: the hop arrives before the stride probe is answered");
  stop_if_failed();

  collisions = 0;
  for (int unsigned run = 1; run <= ATTACH_SWEEP; run++) begin
    cycles(QUIET_CYCLES);
    serial = quiet_list_region(serial + 1, 2);
    build_list(2, list_region(serial));
    target = list_nodes[1];
    target_line = u_dtlb.physical_line(target);
    next_line = u_dtlb.physical_line(list_nodes[2]);
    for (int i = 1; i <= 4; i++) begin
      check(demand_line_hash(target + 64'(i) * 64) != demand_line_hash(list_nodes[2]),
            "test setup: a stride access shares the line hash of node 2");
    end
    snapshot_events();

    attach_run(target, collide_delay + run - 1, run, timing);
    if (!attach_seen(timing, 1'b0)) begin
      fail($sformatf(
           "run %0d: probe %0d, fill %0d, response %0d, request %0d, an event was not seen",
           run,
           timing.probe_edge,
           timing.fill_edge,
           timing.response_edge,
           timing.request_edge
           ));
      continue;
    end
    arrival = timing.fill_edge + hop_offset - 2;
    passing = timing.response_edge + request_offset - 2;
    index = find_transfer(target_line, 0);
    level = (index < 0) ? "none" : ((u_l1.transfers[index].level == LEVEL_L1) ? "L1" : "L2");
    $display("%s measured run %0d: delay %0d, hop in cycle %0d, response in cycle %0d, level %s",
             test_name, run, collide_delay + int'(run) - 1, arrival, passing, level);
    if (passing == arrival) collisions++;
    check(passing >= arrival, $sformatf(
          "run %0d: the response passed in cycle %0d, before the hop arrived in cycle %0d",
          run,
          passing,
          arrival
          ));
    check(timing.probes == 0, $sformatf(
          "run %0d: %0d probes after the stride entry's, the hop should have attached",
          run,
          timing.probes
          ));
    check(timing.request_edge == timing.response_edge + request_offset, $sformatf(
          "run %0d: request presented %0d edges after its response, expected %0d",
          run,
          timing.request_edge - timing.response_edge,
          request_offset
          ));

    // one request for the line, at l1, with the stride entry's requester
    check(count_any_transfers(target_line) == 1, $sformatf(
          "run %0d: %0d transfers of the line, expected one", run, count_any_transfers(target_line)));
    raised = 1'b0;
    if (index < 0) begin
      fail($sformatf("run %0d: the line was not requested", run));
    end else begin
      raised = u_l1.transfers[index].level == LEVEL_L1;
      check(raised, $sformatf(
            "run %0d: request at L2, the attached continuation must raise it to L1", run));
      check(u_l1.transfers[index].requester == REQ_STRIDE, $sformatf(
            "run %0d: request carries requester %0d", run, u_l1.transfers[index].requester));
    end
    cycles(ATTACH_SETTLE);
    event_delta(EV_ISSUED, issued);
    event_delta(EV_HOP_ISSUED, hops);
    event_delta(EV_DUP_QUEUE, duplicates);
    event_delta(EV_HOP_DEMOTED, demoted);
    $display("%s measured run %0d: EV_ISSUED %0d, EV_HOP_ISSUED %0d, EV_DUP_QUEUE %0d, %s %0d",
             test_name, run, issued, hops, duplicates, "EV_HOP_DEMOTED", demoted);
    check(issued == 1, $sformatf("run %0d: EV_ISSUED %0d, expected 1", run, issued));
    check(hops == 1, $sformatf("run %0d: EV_HOP_ISSUED %0d, expected 1", run, hops));
    check(duplicates == 1, $sformatf("run %0d: EV_DUP_QUEUE %0d, expected 1", run, duplicates));
    check(demoted == 0, $sformatf("run %0d: EV_HOP_DEMOTED %0d, expected 0", run, demoted));

    // the tracker holds the continuation, so the line's fill hops to node 2
    if (!raised) continue;
    u_l1.push_fill(u_l1.prefetch_beat(target_line, REQ_STRIDE), 0);
    expect_request(next_line, $sformatf("run %0d: hop from the attached line", run));
    index = find_transfer(next_line, 0);
    if (index >= 0) begin
      check(u_l1.transfers[index].requester == REQ_CORR_HOP, $sformatf(
            "run %0d: node 2 requested by requester %0d", run, u_l1.transfers[index].requester));
      check(u_l1.transfers[index].level == LEVEL_L1,
            $sformatf("run %0d: node 2 requested at L2", run));
    end
    cycles(ATTACH_SETTLE);
    event_delta(EV_ISSUED, issued);
    event_delta(EV_HOP_ISSUED, hops);
    check(issued == 2, $sformatf("run %0d: EV_ISSUED %0d after the hop, expected 2", run, issued));
    check(hops == 2, $sformatf("run %0d: EV_HOP_ISSUED %0d after the hop, expected 2", run, hops));
  end
  check(collisions != 0, "no run met the hop in the response cycle of the stride entry");
endtask

task automatic run_hop_test(input string name, output logic found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "hop_two_continuations": test_hop_two_continuations();
    "hop_attach_response_cycle": test_hop_attach_response_cycle();
    default: found = 1'b0;
  endcase
endtask
