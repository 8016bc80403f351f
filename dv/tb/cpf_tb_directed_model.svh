// detector timing pinned so that the reference model allows one count

localparam int unsigned BUSY_ROUNDS = 4;
localparam int unsigned BUSY_USES = 3;
localparam int unsigned BUSY_INSIDE = 5;
localparam int unsigned BUSY_SPACING = 20;
localparam int unsigned SPENT_SPACING = 3;
localparam int unsigned SPENT_BUSY = 2;
localparam int unsigned TREE_WINDOW = 128;
localparam int unsigned GATHER_RECORDS = 6;
localparam int unsigned PINNED_ROUNDS = 12;
localparam int unsigned PINNED_PERIOD = 3;
// pc bit 11 puts their entries in the other set of an 8-entry table
localparam logic [63:0] PC_SLOT_SECOND = CODE_BASE + 64'h82C;
localparam logic [63:0] PC_SLOT_THIRD = CODE_BASE + 64'h830;
localparam int unsigned FRIENDLY_STRIDE_MISSES = 8;
localparam int unsigned FRIENDLY_FILLS = 2;
localparam int unsigned SHADOW_SPACING = 200;
localparam int unsigned SHADOW_USE_WAIT = 180;
localparam int unsigned SHADOW_WINDOW = 16;
localparam logic [6:0] SHADOW_STATE_IDLE = 7'h7F;

// the model's range for a counter must be the single value the block counted
task automatic check_model_exact(input cpf_event_e code);
  /*verilator no_inline_task*/
  int unsigned value;
  longint low;
  longint high;
  read_event(code, value);
  if (u_refmodel.event_bounds(int'(code), low, high) == 0) begin
    fail($sformatf("the reference model does not compare %s", code.name()));
  end else begin
    check((low == high) && (low == longint'(value)), $sformatf(
          "reference model allows %s from %0d to %0d, the block counted %0d",
          code.name(),
          low,
          high,
          value
          ));
  end
endtask

// One round is a list load that roots a tree and five more inside its 128-record window, with
// nops between them. The window ends on a nop, or on a load of a PC that is no candidate when
// close_on_load is set.
task automatic list_round(inout logic [63:0] node, input logic close_on_load,
                          input int unsigned spacing = BUSY_SPACING);
  /*verilator no_inline_task*/
  int unsigned records;
  records = 0;
  for (int load = 0; load <= BUSY_INSIDE; load++) begin
    if (load > 0) begin
      commit_filler(spacing);
      records += spacing;
    end
    commit(PC_LIST_NEXT, insn_ld(A0, A0, 8), node + 64'h1040, node + 8);
    node += 64'h1040;
    records++;
  end
  if (close_on_load) begin
    commit_filler(TREE_WINDOW - records - 1);
    commit(PC_FILLER + 64'h80, insn_ld(T0, A0, 0), 64'h1, node);
  end else begin
    commit_filler(TREE_WINDOW - records);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
endtask

task automatic start_list_rounds(input int unsigned use_count, output logic [63:0] node);
  /*verilator no_inline_task*/
  logic [CPC_W-1:0] cpcs[$];
  cpf_outcome_e outcomes[$];
  setup(CTRL_CORR_ONLY);
  cpcs = '{hash_cpc(PC_LIST_NEXT)};
  outcomes = '{DEMAND_MISS};
  train_sample(cpcs, outcomes, use_count);
  snapshot_events();
  node = NODE_BASE;
  commit(PC_LIST_NEXT - 4, insn_lui(A0, node[31:12]), node, '0);
endtask

// The rounds are far apart, past the detector's idle bound, so the model knows every opening.
// A trigger needs a nonzero use count, and the loads after the root that spends the last use
// come after its decrement lands, so they are no triggers and the fourth round triggers nothing.
task automatic test_trigger_busy();
  /*verilator no_inline_task*/
  logic [63:0] node;
  int unsigned busy;
  int unsigned trees;
  start_list_rounds(BUSY_USES, node);
  for (int round = 0; round < BUSY_ROUNDS; round++) list_round(node, 1'b0);

  event_delta(EV_TRIGGER_BUSY, busy);
  event_delta(EV_TREE_RECORDED, trees);
  check(busy == (BUSY_USES - 1) * BUSY_INSIDE, $sformatf(
        "EV_TRIGGER_BUSY %0d for %0d triggers inside open trees",
        busy,
        (BUSY_USES - 1) * BUSY_INSIDE
        ));
  check(trees == BUSY_USES, $sformatf(
        "EV_TREE_RECORDED %0d for %0d opened trees", trees, BUSY_USES));
  check_model_exact(EV_TRIGGER_BUSY);
  check_model_exact(EV_TREE_RECORDED);
endtask

// The root spends the only use, and the next five loads follow it one commit cycle apart at
// four lanes a cycle. The decrement lands two cycles after the root, so the first two loads
// are still triggers and are counted busy, and the last three are no triggers.
task automatic test_trigger_spent();
  /*verilator no_inline_task*/
  logic [63:0] node;
  int unsigned busy;
  int unsigned trees;
  start_list_rounds(1, node);
  list_round(node, 1'b0, SPENT_SPACING);

  event_delta(EV_TRIGGER_BUSY, busy);
  event_delta(EV_TREE_RECORDED, trees);
  check(busy == SPENT_BUSY, $sformatf(
        "EV_TRIGGER_BUSY %0d for loads after the root that spent the last use, expected %0d",
        busy,
        SPENT_BUSY
        ));
  check(trees == 1, $sformatf("EV_TREE_RECORDED %0d for one opened tree", trees));
  check_model_exact(EV_TRIGGER_BUSY);
  check_model_exact(EV_TREE_RECORDED);
endtask

// Every load of a round after its root is a target child of the load before it, so each tree
// writes five edges, whether its window ends on a nop or on a load, and its entry then starts
// the walk from a demand beat.
task automatic test_tree_close_edges();
  /*verilator no_inline_task*/
  logic [63:0] node;
  logic [63:0] walk[$];
  int unsigned edges;
  int unsigned trees;
  start_list_rounds(15, node);

  list_round(node, 1'b0);
  list_round(node, 1'b0);
  event_delta(EV_TREE_RECORDED, trees);
  event_delta(EV_EDGE_WRITTEN, edges);
  check(trees == 2, $sformatf("EV_TREE_RECORDED %0d for two windows ending on a nop", trees));
  check(edges == 2 * BUSY_INSIDE, $sformatf(
        "EV_EDGE_WRITTEN %0d for two windows ending on a nop, each with %0d target children",
        edges,
        BUSY_INSIDE
        ));

  list_round(node, 1'b1);
  event_delta(EV_TREE_RECORDED, trees);
  event_delta(EV_EDGE_WRITTEN, edges);
  check(trees == 3, $sformatf("EV_TREE_RECORDED %0d after a third window ending on a load", trees));
  check(edges == 3 * BUSY_INSIDE, $sformatf(
        "EV_EDGE_WRITTEN %0d after a third window ending on a load", edges));
  print_events();

  trigger_list(3, list_region(1));
  walk = list_nodes;
  expect_request(u_dtlb.physical_line(walk[1]), "demand beat of a recorded list producer");
endtask

// The model must have predicted exactly every correlation request and drop so far.
task automatic check_model_tally(input longint requests, input longint drops);
  /*verilator no_inline_task*/
  longint request_exact;
  longint request_allowed;
  longint drop_exact;
  longint drop_allowed;
  u_refmodel.corr_tally(request_exact, request_allowed, drop_exact, drop_allowed);
  check((request_exact == requests) && (request_allowed == 0), $sformatf(
        "reference model predicted %0d correlation requests exactly and allowed %0d, expected %0d exact",
        request_exact,
        request_allowed,
        requests
        ));
  check((drop_exact == drops) && (drop_allowed == 0), $sformatf(
        "reference model predicted %0d correlation drops exactly and allowed %0d, expected %0d exact",
        drop_exact,
        drop_allowed,
        drops
        ));
endtask

task automatic check_model_counters_exact();
  /*verilator no_inline_task*/
  check_model_exact(EV_TLB_MISS);
  check_model_exact(EV_TLB_FAULT);
  check_model_exact(EV_LATE_HELD);
  check_model_exact(EV_HOP_ISSUED);
  check_model_exact(EV_TREE_RECORDED);
  check_model_exact(EV_TRIGGER_BUSY);
endtask

// One gather iteration per tree window, each past the detector's idle bound, so the model knows
// every tree and every entry it writes.
task automatic train_gather_pinned(input logic [63:0] base, input logic friendly = 1'b0);
  /*verilator no_inline_task*/
  logic [CPC_W-1:0] cpcs[$];
  cpf_outcome_e outcomes[$];
  cpcs = '{hash_cpc(PC_GATHER_ROOT), hash_cpc(PC_GATHER_TARGET)};
  outcomes = '{friendly ? DEMAND_PREFETCH_HIT : DEMAND_MISS, DEMAND_MISS};
  train_sample(cpcs, outcomes);
  set_gather_base(base);
  commit(PC_GATHER_SETUP + 4, insn_lui(A1, INDEX_BASE[31:12]), INDEX_BASE, '0);
  commit(PC_GATHER_SETUP + 8, insn_lui(A6, 20'hFFFFF), 64'hFFFF_FFFF_FFFF_F000, '0);
  for (int unsigned i = 0; i < PINNED_ROUNDS; i++) begin
    gather_iteration(i, 64'($urandom_range(8191, 512)), 1'b0);
    commit_filler(TREE_WINDOW - GATHER_RECORDS);
    u_core.drain();
    cycles(QUIET_CYCLES);
  end
  check_training();
  snapshot_events();
endtask

// a late drop in the probe cycle of the only candidate of its page
task automatic test_pinned_late_drop();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  int unsigned late;
  setup(CTRL_CORR_ONLY);
  train_gather_pinned(TARGET_BASE);

  trigger_gather_late(expected);
  cycles(2 * QUIET_CYCLES);
  check(find_transfer(expected, 0) < 0, "late candidate issued after its line was demanded");
  event_delta(EV_LATE, late);
  check(late == 1, $sformatf("EV_LATE %0d for one late candidate", late));
  check_model_tally(0, 1);

  trigger_gather(fresh_index(), expected);
  expect_request(expected, "trigger after one late drop");
  check_model_tally(1, 1);
  check_model_counters_exact();
endtask

// a presented request whose line is demanded, cancelled and then accepted
task automatic test_pinned_demanded_cancel();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] pline;
  logic [63:0] target;
  longint unsigned present_edge;
  longint unsigned sample_edge;
  int unsigned late;
  int unsigned issued;
  setup(CTRL_CORR_ONLY);
  train_gather_pinned(TARGET_BASE);

  u_l1.ready_mode = u_l1.READY_NEVER;
  queue_gather(target, pline);
  wait_presented(pline, REQUEST_TIMEOUT, present_edge);
  if (present_edge == 0) begin
    fail("request never presented");
    return;
  end
  cycles(DEMANDED_WAIT);
  demand_one(target, DEMAND_MISS, sample_edge);
  cycles(DEMANDED_WAIT);
  check(cpf_l1_req_valid_s12 && cpf_l1_req_cancel_s12 && (cpf_l1_req_s12.pline == pline),
        "the demanded request is not presented with cancel");
  release_port();
  event_delta(EV_LATE, late);
  event_delta(EV_ISSUED, issued);
  check(late == 1, $sformatf("EV_LATE %0d for one cancelled request", late));
  check(issued == 0, $sformatf("EV_ISSUED %0d for one cancelled request", issued));
  check_model_tally(0, 1);
  check_model_counters_exact();
endtask

// a DTLB fault of the only candidate of its page, then a trigger that issues
task automatic test_pinned_tlb_fault();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  logic [63:0] value;
  int unsigned faults;
  setup(CTRL_CORR_ONLY);
  train_gather_pinned(TARGET_BASE);

  value = fresh_index();
  u_dtlb.set_status(gather_base + (value << 3), TLB_FAULT);
  trigger_gather(value, expected);
  cycles(2 * QUIET_CYCLES);
  check(u_l1.issued_count() == 0, "request issued after a DTLB fault");
  event_delta(EV_TLB_FAULT, faults);
  check(faults == 1, $sformatf("EV_TLB_FAULT %0d, expected 1", faults));
  check_model_tally(0, 1);

  trigger_gather(fresh_index(), expected);
  expect_request(expected, "trigger after the fault");
  check_model_tally(1, 1);
  check_model_counters_exact();
endtask

// New entries start at zero confidence, and with probation_period 3 the fourth lookup is the
// turn. Only two lookups start chains, so no extractor job can find both line buffers busy.
task automatic test_pinned_probation_restore();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  logic [PLINE_W-1:0] probation_line;
  longint unsigned start_edge;
  int unsigned count;
  setup(CTRL_CORR_ONLY);
  reg_write(REG_CONF, 32'(PINNED_PERIOD) << 4);
  train_gather_pinned(TARGET_BASE);

  // lookups before the turn start nothing
  for (int i = 0; i < PINNED_PERIOD; i++) begin
    trigger_gather(fresh_index(), expected);
    cycles(2 * QUIET_CYCLES);
  end
  event_delta(EV_ZERO_CONFIDENCE, count);
  check(count == PINNED_PERIOD, $sformatf(
        "EV_ZERO_CONFIDENCE %0d for %0d lookups before the probation turn", count, PINNED_PERIOD));
  event_delta(EV_PROBATION, count);
  check(count == 0, $sformatf("EV_PROBATION %0d before the probation turn", count));
  check(u_l1.issued_count() == 0, "request issued at zero confidence");

  // the turn's candidate hits the dtlb, is dropped and restores confidence
  start_edge = edge_count;
  trigger_gather(fresh_index(), probation_line);
  cycles(2 * QUIET_CYCLES);
  event_delta(EV_PROBATION, count);
  check(count == 1, $sformatf("EV_PROBATION %0d for the probation turn", count));
  event_delta(EV_ZERO_CONFIDENCE, count);
  check(count == PINNED_PERIOD, $sformatf(
        "EV_ZERO_CONFIDENCE %0d after the probation turn", count));
  check(find_transfer(probation_line, start_edge) < 0, "probation line issued");
  check_model_tally(0, 1);

  trigger_gather(fresh_index(), expected);
  expect_request(expected, "trigger after the probation restore");
  cycles(QUIET_CYCLES);
  event_delta(EV_ZERO_CONFIDENCE, count);
  check(count == PINNED_PERIOD, $sformatf("EV_ZERO_CONFIDENCE %0d after the restore", count));
  check_model_tally(1, 1);
  check_model_counters_exact();
  check_model_exact(EV_PROBATION);
endtask

// A list node whose filter hash matches a node of another list, one issued and one translated
// and held at the port, each the only candidate of its page. Both become track-only entries,
// and the fill of the node continues its own list.
task automatic pinned_hop_twin(input int unsigned serial, input logic held);
  /*verilator no_inline_task*/
  logic [63:0] head_a;
  logic [63:0] head_b;
  logic [63:0] first_a;
  logic [63:0] first_b;
  logic [63:0] second_b;
  longint unsigned start_edge;
  int index;
  head_a   = list_region(serial);
  first_a  = head_a + 64'h1040;
  head_b   = list_region(serial + 1);
  first_b  = filter_twin(first_a);
  second_b = head_b + 64'h2080;
  link_list(head_a, first_a, head_a + 64'h2080);
  link_list(head_b, first_b, second_b);

  if (held) u_l1.ready_mode = u_l1.READY_NEVER;
  push_list_head(head_a);
  if (held) begin
    wait_presented(u_dtlb.physical_line(first_a), REQUEST_TIMEOUT, start_edge);
    check(start_edge != 0, "node of the first list never presented");
  end else begin
    expect_request(u_dtlb.physical_line(first_a), "node of the first list");
  end
  cycles(QUIET_CYCLES);
  push_list_head(head_b);
  cycles(QUIET_CYCLES);
  if (held) begin
    u_l1.ready_mode = u_l1.READY_ALWAYS;
    cycles(QUIET_CYCLES);
  end
  check(count_transfers(u_dtlb.physical_line(first_a), 0) == 1,
        "node of the first list not requested once");
  check(find_transfer(u_dtlb.physical_line(first_b), 0) < 0,
        "node with the first list's hash requested");

  start_edge = edge_count;
  u_l1.push_fill(u_l1.merged_beat(
                 u_dtlb.physical_line(first_b), 6'd8, hash_cpc(PC_LIST_NEXT), run_asid, run_priv), 0);
  expect_request(u_dtlb.physical_line(second_b), "hop from the track-only node's own line");
  index = find_transfer(u_dtlb.physical_line(second_b), start_edge);
  if (index >= 0) begin
    check(u_l1.transfers[index].requester == REQ_CORR_HOP, $sformatf(
          "list continued by requester %0d, not by its hop", u_l1.transfers[index].requester));
  end
  cycles(QUIET_CYCLES);
endtask

task automatic test_pinned_hop_hash_match();
  /*verilator no_inline_task*/
  logic [63:0] node;
  int unsigned count;
  start_list_rounds(15, node);
  list_round(node, 1'b0);
  list_round(node, 1'b0);
  u_l1.auto_fill = 1'b0;
  snapshot_events();

  // a recent issue in the recent-line filter at the node's probe
  pinned_hop_twin(1, 1'b0);
  event_delta(EV_DUP_FILTER, count);
  check(count == 1, $sformatf("EV_DUP_FILTER %0d for the node behind an issued twin", count));
  event_delta(EV_HOP_ISSUED, count);
  check(count == 2, $sformatf("EV_HOP_ISSUED %0d for two requests with continuations", count));
  check_model_tally(2, 1);
  check_model_exact(EV_HOP_ISSUED);
  stop_if_failed();

  // a translated entry in the queue when the node is inserted
  pinned_hop_twin(3, 1'b1);
  event_delta(EV_DUP_QUEUE, count);
  check(count == 1, $sformatf("EV_DUP_QUEUE %0d for the node beside a translated twin", count));
  event_delta(EV_HOP_ISSUED, count);
  check(count == 4, $sformatf("EV_HOP_ISSUED %0d for four requests with continuations", count));
  check_model_tally(4, 2);

  // six extractor jobs, and the model keeps no line buffer timing, so EV_TRIGGER_BUSY is a range
  check_model_exact(EV_TLB_MISS);
  check_model_exact(EV_TLB_FAULT);
  check_model_exact(EV_LATE_HELD);
  check_model_exact(EV_HOP_ISSUED);
  check_model_exact(EV_TREE_RECORDED);
endtask

// what the core does with the line of one inserted shadow candidate
typedef enum int {
  SHADOW_UNTOUCHED,
  SHADOW_MISS,
  SHADOW_HIT_THEN_MISS
} shadow_access_e;

// The model's tally must have grown by exactly these predictions, all of them exact.
task automatic check_model_tally_since(input longint start[4], input longint requests,
                                       input longint drops);
  /*verilator no_inline_task*/
  longint now[4];
  u_refmodel.corr_tally(now[0], now[1], now[2], now[3]);
  check((now[0] - start[0] == requests) && (now[1] == start[1]), $sformatf(
        "reference model predicted %0d correlation requests exactly and allowed %0d, expected %0d exact",
        now[0] - start[0],
        now[1] - start[1],
        requests
        ));
  check((now[2] - start[2] == drops) && (now[3] == start[3]), $sformatf(
        "reference model predicted %0d correlation drops exactly and allowed %0d, expected %0d exact",
        now[2] - start[2],
        now[3] - start[3],
        drops
        ));
endtask

// one step of a shadow sample state
function automatic logic [6:0] shadow_state_next(input logic [6:0] state);
  return {state[5:0], state[6] ^ state[5]};
endfunction

function automatic logic shadow_state_eligible(input logic [6:0] state);
  return &state[6:3];
endfunction

// candidates that reach the arbiter alone, in order, until the given insert from the idle state
function automatic int unsigned shadow_lone_candidates(input int unsigned inserts);
  logic [6:0] state;
  int unsigned count;
  int unsigned seen;
  state = SHADOW_STATE_IDLE;
  count = 0;
  seen  = 0;
  while (seen < inserts) begin
    if (shadow_state_eligible(state)) seen++;
    state = shadow_state_next(state);
    count++;
  end
  return count;
endfunction

// inserts among the given number of lone candidates from the idle state
function automatic int unsigned shadow_lone_inserts(input int unsigned candidates);
  logic [6:0] state;
  int unsigned inserts;
  state   = SHADOW_STATE_IDLE;
  inserts = 0;
  for (int unsigned k = 0; k < candidates; k++) begin
    if (shadow_state_eligible(state)) inserts++;
    state = shadow_state_next(state);
  end
  return inserts;
endfunction

// Candidates of the LOW demand requester, one every SHADOW_SPACING cycles so that each reaches
// the arbiter alone and past the match window of the one before. Each enters the filter when
// the sample state, all ones at the fall to LOW and stepped once per candidate, has bits 6:3
// set. The line of an inserted candidate is demanded SHADOW_USE_WAIT cycles after its trigger,
// past its match window plus the 33 cycles in which its fill count must reach 2.
task automatic shadow_candidates(inout int unsigned serial, input int unsigned count,
                                 input shadow_access_e accesses[$]);
  /*verilator no_inline_task*/
  logic [63:0] node;
  logic [6:0] state;
  int unsigned insert;
  state  = SHADOW_STATE_IDLE;
  insert = 0;
  for (int unsigned k = 0; k < count; k++) begin
    trigger_list(2, list_region(serial));
    serial++;
    node = list_nodes[1];
    cycles(SHADOW_USE_WAIT);
    if (shadow_state_eligible(state) && (insert < accesses.size())) begin
      if (accesses[insert] == SHADOW_HIT_THEN_MISS) begin
        u_core.demand(hash_cpc(PC_FILLER), node + 8, DEMAND_HIT);
        u_core.drain();
      end
      if (accesses[insert] != SHADOW_UNTOUCHED)
        u_core.demand(hash_cpc(PC_FILLER), node + 8, DEMAND_MISS);
      u_core.drain();
    end
    if (shadow_state_eligible(state)) insert++;
    state = shadow_state_next(state);
    cycles(SHADOW_SPACING - SHADOW_USE_WAIT);
  end
endtask

// Pinned list training, then 256 demand-beat requests without used feedback take
// REQ_CORR_DEMAND to LOW.
task automatic shadow_start(output int unsigned serial, output longint tally[4]);
  /*verilator no_inline_task*/
  logic [63:0] node;
  logic [63:0] walk[$];
  start_list_rounds(15, node);
  list_round(node, 1'b0);
  list_round(node, 1'b0);
  drive_demand_low(1'b0, walk);
  stop_if_failed();
  cycles(2 * QUIET_CYCLES);
  snapshot_events();
  u_refmodel.corr_tally(tally[0], tally[1], tally[2], tally[3]);
  serial = 400;
endtask

// the first candidate after the rise issues at MID, and the shadow counters are exact
task automatic shadow_rise_check(input int unsigned serial, input longint tally[4],
                                 input int unsigned candidates, input int unsigned uses);
  /*verilator no_inline_task*/
  int unsigned inserts;
  int unsigned count;
  inserts = shadow_lone_inserts(candidates);
  check(u_l1.issued_count() == 256, $sformatf(
        "%0d requests before the rise, only the 256 that took the requester to LOW",
        u_l1.issued_count()));
  event_delta(EV_SHADOW, count);
  check(count == inserts, $sformatf(
        "EV_SHADOW %0d for %0d candidates, expected %0d", count, candidates, inserts));
  event_delta(EV_THROTTLED, count);
  check(count == candidates - inserts, $sformatf(
        "EV_THROTTLED %0d for %0d candidates, expected %0d", count, candidates,
        candidates - inserts));
  event_delta(EV_SHADOW_USE, count);
  check(count == uses, $sformatf("EV_SHADOW_USE %0d, expected %0d", count, uses));
  stop_if_failed();

  trigger_list(2, list_region(serial));
  expect_request(u_dtlb.physical_line(list_nodes[1]), "first candidate after the rise");
  if (u_l1.transfers.size() != 0) begin
    check(u_l1.transfers[$].requester == REQ_CORR_DEMAND, $sformatf(
          "request after the rise carries requester %0d", u_l1.transfers[$].requester));
  end
  cycles(2 * QUIET_CYCLES);
  check_model_tally_since(tally, 1, candidates);
  check_model_exact(EV_SHADOW);
  check_model_exact(EV_SHADOW_USE);
endtask

// Ten of the first 15 inserts are used, and 10 x 16 >= accuracy_high (154), so the 16th insert,
// the 218th candidate, ends the window with a rise to MID.
task automatic test_pinned_shadow_rise();
  /*verilator no_inline_task*/
  int unsigned serial;
  longint tally[4];
  int unsigned candidates;
  shadow_access_e accesses[$];
  shadow_start(serial, tally);
  for (int i = 0; i < SHADOW_WINDOW; i++)
    accesses.push_back((i < 10) ? SHADOW_MISS : SHADOW_UNTOUCHED);
  candidates = shadow_lone_candidates(SHADOW_WINDOW);
  shadow_candidates(serial, candidates, accesses);
  shadow_rise_check(serial, tally, candidates, 10);
endtask

// The first window has nine uses and an entry taken by a hit before its miss, so it ends
// without a rise. The second window has ten uses and rises at its own 16th insert, the 472nd
// candidate, because the sample state runs on from the first window.
task automatic test_pinned_shadow_window();
  /*verilator no_inline_task*/
  int unsigned serial;
  longint tally[4];
  shadow_access_e accesses[$];
  shadow_start(serial, tally);
  for (int i = 0; i < SHADOW_WINDOW; i++) begin
    if (i < 9) accesses.push_back(SHADOW_MISS);
    else if (i == 9) accesses.push_back(SHADOW_HIT_THEN_MISS);
    else accesses.push_back(SHADOW_UNTOUCHED);
  end
  for (int i = 0; i < SHADOW_WINDOW; i++) begin
    accesses.push_back(((i >= 1) && (i <= 10)) ? SHADOW_MISS : SHADOW_UNTOUCHED);
  end
  shadow_candidates(serial, shadow_lone_candidates(2 * SHADOW_WINDOW), accesses);
  shadow_rise_check(serial, tally, shadow_lone_candidates(2 * SHADOW_WINDOW), 19);
endtask

// A friendly gather root, then stride misses of the root whose prefetches carry its trigger.
// Each stride line is filled alone, with its index word at offset 0, the only offset at which
// the root loaded, so each fill starts one chain.
task automatic test_pinned_friendly_trigger();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] stride_lines[$];
  logic [PLINE_W-1:0] expected;
  int unsigned count;
  int index;
  setup(CTRL_CORR_STRIDE);
  train_gather_pinned(TARGET_BASE, 1'b1);

  u_l1.auto_fill = 1'b0;
  for (int i = 0; i < FRIENDLY_STRIDE_MISSES; i++) begin
    u_core.demand(hash_cpc(PC_GATHER_ROOT), INDEX_BASE + 64'h0200_0000 + 64'(i) * 64, DEMAND_MISS);
    cycles(4);
  end
  u_core.drain();
  cycles(2 * QUIET_CYCLES);
  foreach (u_l1.transfers[i]) begin
    if (!u_l1.transfers[i].cancel && (u_l1.transfers[i].requester == REQ_STRIDE) &&
        (u_l1.transfers[i].level == LEVEL_L1) && (stride_lines.size() < FRIENDLY_FILLS)) begin
      stride_lines.push_back(u_l1.transfers[i].pline);
    end
  end
  if (stride_lines.size() < FRIENDLY_FILLS) begin
    fail($sformatf("test setup: %0d stride prefetches to carry friendly triggers, expected %0d",
                   stride_lines.size(), FRIENDLY_FILLS));
    return;
  end
  snapshot_events();

  for (int i = 0; i < FRIENDLY_FILLS; i++) begin
    friendly_fill(stride_lines[i], fresh_index(), expected);
    expect_request(expected, $sformatf("friendly fill %0d", i));
    index = find_transfer(expected, 0);
    if (index >= 0) begin
      check(u_l1.transfers[index].requester == REQ_CORR_FRIENDLY, $sformatf(
            "friendly request carries requester %0d", u_l1.transfers[index].requester));
    end
    cycles(2 * QUIET_CYCLES);
  end
  event_delta(EV_CHAIN_START, count);
  check(count == FRIENDLY_FILLS, $sformatf(
        "EV_CHAIN_START %0d for %0d friendly fills with one index word each", count,
        FRIENDLY_FILLS));
  check_model_tally(FRIENDLY_FILLS, 0);
  check_model_counters_exact();
endtask

// one gather iteration whose index is shifted by the given amount at the given PC
task automatic gather_shift_round(input int unsigned index, input logic [63:0] shift_pc,
                                  input int unsigned amount);
  /*verilator no_inline_task*/
  logic [63:0] pointer;
  logic [63:0] value;
  logic [63:0] target;
  pointer = INDEX_BASE + 64'(index) * 64;
  value   = 64'($urandom_range(8191, 512));
  target  = gather_base + (value << amount);
  commit(PC_GATHER_ROOT, insn_ld(A0, A1, 0), value, pointer);
  commit(shift_pc, insn_slli(A2, A0, 5'(amount)), value << amount, '0);
  commit(PC_GATHER_ADD, insn_add(A3, A2, A4), target, '0);
  commit(PC_GATHER_TARGET, insn_ld(A5, A3, 0), 64'($urandom), target);
  commit(PC_GATHER_STEP, insn_addi(A1, A1, 64), pointer + 64, '0);
  commit(PC_GATHER_BRANCH, insn_bne(A1, A6, -24), '0, '0);
  commit_filler(TREE_WINDOW - GATHER_RECORDS);
  u_core.drain();
  cycles(QUIET_CYCLES);
endtask

// The pinned gather fills slot 0 of the root entry with the shift by 3 at count 3. One tree
// through a shift by 4 at another PC takes the empty slot 1, and one through a shift by 5 at a
// third PC finds both slots held, takes both counts down (3 to 2 and 1 to 0) and replaces slot 1.
// A trigger then follows the shift by 3 and forks to the shift by 5.
task automatic test_pinned_slot_replaced();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  logic [63:0] value;
  longint unsigned start_edge;
  int unsigned count;
  setup(CTRL_CORR_ONLY);
  train_gather_pinned(TARGET_BASE);
  gather_shift_round(PINNED_ROUNDS, PC_SLOT_SECOND, 4);
  gather_shift_round(PINNED_ROUNDS + 1, PC_SLOT_THIRD, 5);
  event_delta(EV_TREE_RECORDED, count);
  check(count == 2, $sformatf("EV_TREE_RECORDED %0d for the two shift rounds", count));
  snapshot_events();

  start_edge = edge_count;
  value = fresh_index();
  trigger_gather(value, expected);
  expect_request(expected, "chain through slot 0, the shift by 3");
  expect_request(u_dtlb.physical_line(gather_base + (value << 5)),
                 "fork through the replaced slot 1, the shift by 5");
  cycles(2 * QUIET_CYCLES);
  check(find_transfer(u_dtlb.physical_line(gather_base + (value << 4)), start_edge) < 0,
        "request through the replaced successor, the shift by 4");
  check(issued_after(start_edge) == 2, $sformatf(
        "%0d requests from one trigger through two live slots", issued_after(start_edge)));
  check_model_tally(2, 0);
  check_model_counters_exact();
endtask

// The first tree allocates the source-predictor entry of the add's base register between its
// closing record and the idle bound, so it predicts the first base. The base changes only after
// that bound, so the next consumer takes the new base with confident clear and the one after it
// sets confident.
task automatic test_pinned_source_allocation();
  /*verilator no_inline_task*/
  logic [CPC_W-1:0] cpcs[$];
  cpf_outcome_e outcomes[$];
  logic [PLINE_W-1:0] expected;
  longint unsigned start_edge;
  int unsigned count;
  setup(CTRL_CORR_ONLY);
  cpcs = '{hash_cpc(PC_GATHER_ROOT), hash_cpc(PC_GATHER_TARGET)};
  outcomes = '{DEMAND_MISS, DEMAND_MISS};
  train_sample(cpcs, outcomes);
  set_gather_base(TARGET_BASE);
  commit(PC_GATHER_SETUP + 4, insn_lui(A1, INDEX_BASE[31:12]), INDEX_BASE, '0);
  commit(PC_GATHER_SETUP + 8, insn_lui(A6, 20'hFFFFF), 64'hFFFF_FFFF_FFFF_F000, '0);
  gather_shift_round(0, PC_GATHER_SHIFT, 3);
  event_delta(EV_TREE_RECORDED, count);
  check(count == 1, $sformatf("EV_TREE_RECORDED %0d after the first round", count));

  // one consumer of the new base leaves the entry unconfident
  set_gather_base(TARGET_BASE + 64'h0100_0000);
  gather_shift_round(1, PC_GATHER_SHIFT, 3);
  snapshot_events();
  start_edge = edge_count;
  trigger_gather(fresh_index(), expected);
  cycles(2 * QUIET_CYCLES);
  check(issued_after(start_edge) == 0, "request from a base predicted after one consumer");
  event_delta(EV_SOURCE_UNCONFIDENT, count);
  check(count == 1, $sformatf("EV_SOURCE_UNCONFIDENT %0d for one trigger", count));
  check_model_tally(0, 0);

  // the second consumer of the new base sets confident
  gather_shift_round(2, PC_GATHER_SHIFT, 3);
  trigger_gather(fresh_index(), expected);
  expect_request(expected, "trigger after the second consumer of the new base");
  cycles(QUIET_CYCLES);
  event_delta(EV_SOURCE_UNCONFIDENT, count);
  check(count == 1, $sformatf("EV_SOURCE_UNCONFIDENT %0d after confidence returned", count));
  check_model_tally(1, 0);
  check_model_counters_exact();
endtask

task automatic run_model_test(input string name, output logic found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "trigger_busy": test_trigger_busy();
    "tree_close_edges": test_tree_close_edges();
    "trigger_spent": test_trigger_spent();
    "pinned_late_drop": test_pinned_late_drop();
    "pinned_demanded_cancel": test_pinned_demanded_cancel();
    "pinned_tlb_fault": test_pinned_tlb_fault();
    "pinned_probation_restore": test_pinned_probation_restore();
    "pinned_hop_hash_match": test_pinned_hop_hash_match();
    "pinned_shadow_rise": test_pinned_shadow_rise();
    "pinned_shadow_window": test_pinned_shadow_window();
    "pinned_friendly_trigger": test_pinned_friendly_trigger();
    "pinned_slot_replaced": test_pinned_slot_replaced();
    "pinned_source_allocation": test_pinned_source_allocation();
    default: found = 1'b0;
  endcase
endtask
