// early counter across owners, phases and the shadow filter

localparam int unsigned OWNER_SWITCHES = 8;
localparam logic [ASID_W-1:0] OWNER_ASID_BASE = 16'h0100;
localparam int unsigned PHASE_LOOKUPS = 30;
localparam int unsigned PHASE_UNUSED_EVERY = 10;
localparam int unsigned PHASE_AGAIN = 20;
localparam int unsigned ACCURACY_WINDOW = 256;
localparam int unsigned EXPIRY_CANDIDATES = 32;
localparam int unsigned EXPIRY_MISSES = 1000;
localparam int unsigned EXPIRY_WAIT = 60;
localparam logic [63:0] EXPIRY_MISS_REGION = 64'h0000_0000_6000_0000;
localparam int unsigned COLLISION_DELAY = 5;
localparam logic [63:0] COLLISION_STRIDE_REGION = INDEX_BASE + 64'h0400_0000;

// A friendly request of the gather root with the root index, at either level
task automatic early_expect_root(input string what, input int index, input logic [PLINE_W-1:0] line,
                                 input int unsigned root, output cpf_level_e level);
  /*verilator no_inline_task*/
  level = LEVEL_L1;
  if (index < 0) begin
    fail($sformatf("%s: no request for line 0x%013h", what, line));
    return;
  end
  level = u_l1.transfers[index].level;
  check(u_l1.transfers[index].requester == REQ_CORR_FRIENDLY, $sformatf(
        "%s: requester %0d", what, u_l1.transfers[index].requester));
  check(int'(u_l1.transfers[index].load_id) == int'(root), $sformatf(
        "%s: load ID %0d, expected the root entry index %0d",
        what,
        u_l1.transfers[index].load_id,
        root
        ));
endtask

task automatic early_lead_start();
  /*verilator no_inline_task*/
  u_l1.auto_fill = 1'b0;
  early_stride_lines.delete();
  early_stride_misses = 0;
  early_stride_seen   = u_l1.transfers.size();
endtask

// Process A's gather root P takes way 0 of its set and makes three friendly requests at L1,
// whose lines stay in the L1. Eight context switches take A's context tag for process B, whose
// gather root Q takes the same way. The three lines of P are then evicted unused, which takes
// Q's early counter to 3 before Q has made a friendly request.
task automatic test_early_owner_inherited();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] old_lines[$];
  logic [PLINE_W-1:0] expected;
  cpf_level_e level;
  int unsigned root;
  int unsigned l2_starts;
  int unsigned first_l1;
  int index;
  setup(CTRL_CORR_STRIDE);
  train_friendly_pinned(TARGET_BASE);
  root = table_set(PC_GATHER_ROOT) * CT_WAYS;
  early_lead_start();

  // the old owner's lines, not yet reported
  for (int unsigned i = 0; i < EARLY_EVICTIONS; i++) begin
    early_friendly_fill(index, expected);
    early_expect($sformatf("old owner request %0d", i), index, expected, LEVEL_L1, root);
    old_lines.push_back(expected);
  end
  stop_if_failed();

  // one switch a commit cycle, so each misses the map on its own
  for (int unsigned i = 1; i <= OWNER_SWITCHES; i++) begin
    start_context(OWNER_ASID_BASE + ASID_W'(i), PRIV_U);
    u_core.drain();
  end
  cycles(QUIET_CYCLES);
  train_friendly_pinned(TARGET_BASE);
  early_stride_lines.delete();
  early_stride_seen = u_l1.transfers.size();

  foreach (old_lines[i]) begin
    feedback_queue[0].push_back(u_l1.feedback_event(old_lines[i], FEEDBACK_UNUSED_EVICT));
  end
  cycles(4);

  l2_starts = 0;
  first_l1  = EARLY_TURNS;
  for (int unsigned i = 0; i < EARLY_TURNS; i++) begin
    early_friendly_fill(index, expected);
    early_expect_root($sformatf("new owner lookup %0d", i), index, expected, root, level);
    if (level == LEVEL_L2) l2_starts++;
    else if (first_l1 == EARLY_TURNS) first_l1 = i;
  end
  stop_if_failed();
  print_events();
  $display(
      "%s measured %0d of the new owner's first %0d friendly lookups at L2, first L1 start at lookup %0d",
      test_name, l2_starts, EARLY_TURNS, first_l1);
  check_model_tally(longint'(EARLY_EVICTIONS + EARLY_TURNS), 0);

  // the outcome of the allocation bit in the load ID
  check(l2_starts == 0, $sformatf(
        "%0d of the new owner's first %0d friendly lookups at L2, expected none",
        l2_starts,
        EARLY_TURNS
        ));
endtask

// A phase of 30 friendly lookups, each an L1 request, with nine lines in ten reported used
// during the phase and the other three evicted unused after it. In the phase that follows, the
// L1 lines are used as they arrive.
task automatic test_early_phase_evictions();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] unused_lines[$];
  logic [PLINE_W-1:0] expected;
  cpf_level_e level;
  int unsigned root;
  int unsigned l2_starts;
  int unsigned first_l1;
  int index;
  setup(CTRL_CORR_STRIDE);
  train_friendly_pinned(TARGET_BASE);
  root = table_set(PC_GATHER_ROOT) * CT_WAYS;
  early_lead_start();

  for (int unsigned i = 0; i < PHASE_LOOKUPS; i++) begin
    early_friendly_fill(index, expected);
    early_expect($sformatf("first phase lookup %0d", i), index, expected, LEVEL_L1, root);
    if (index < 0) break;
    if (i % PHASE_UNUSED_EVERY == PHASE_UNUSED_EVERY - 1) unused_lines.push_back(expected);
    else feedback_queue[0].push_back(u_l1.feedback_event(expected, FEEDBACK_USED));
  end
  stop_if_failed();

  // the unused lines of the phase leave the L1 after it has ended
  cycles(QUIET_CYCLES);
  foreach (unused_lines[i]) begin
    feedback_queue[0].push_back(u_l1.feedback_event(unused_lines[i], FEEDBACK_UNUSED_EVICT));
  end
  cycles(4);

  l2_starts = 0;
  first_l1  = PHASE_AGAIN;
  for (int unsigned i = 0; i < PHASE_AGAIN; i++) begin
    early_friendly_fill(index, expected);
    early_expect_root($sformatf("second phase lookup %0d", i), index, expected, root, level);
    if (level == LEVEL_L2) begin
      l2_starts++;
    end else begin
      if (first_l1 == PHASE_AGAIN) first_l1 = i;

      // the used event waits behind those of the stride lines, and must reach the table
      // before the next lookup
      feedback_queue[0].push_back(u_l1.feedback_event(expected, FEEDBACK_USED));
      while (feedback_queue[0].size() != 0) @(posedge clk);
      cycles(4);
    end
  end
  stop_if_failed();
  print_events();
  $display(
      "%s measured first phase %0d of %0d L1 lines used, second phase %0d of %0d friendly lookups at L2, first L1 start at lookup %0d",
      test_name, PHASE_LOOKUPS - unused_lines.size(), PHASE_LOOKUPS, l2_starts, PHASE_AGAIN,
      first_l1);
  check_model_tally(longint'(PHASE_LOOKUPS + PHASE_AGAIN), 0);

  // the outcome of charging each issue and crediting each used line
  check(
      l2_starts == 0, $sformatf(
      "%0d of %0d friendly lookups of the second phase at L2, expected none", l2_starts, PHASE_AGAIN
      ));
endtask

// A friendly fill whose chain makes no request; returns the candidate's virtual address
task automatic expiry_fill(output logic [63:0] target, output int index);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  logic [63:0] value;
  for (int attempt = 0; (attempt < 4) && (early_stride_lines.size() == 0); attempt++) begin
    early_stride_batch();
  end
  index  = -1;
  target = '0;
  if (early_stride_lines.size() == 0) begin
    fail("test setup: no stride prefetch left to carry the friendly trigger");
    return;
  end
  value  = fresh_gather_value();
  target = gather_base + (value << 3);
  friendly_fill(early_stride_lines.pop_front(), value, expected);

  // A shorter wait than for a request keeps the stride lines of a batch inside their tracker
  // life, which the fills of LOW candidates would otherwise outlast.
  for (int unsigned i = 0; (i < EXPIRY_WAIT) && (index < 0); i++) begin
    @(posedge clk);
    index = find_transfer(expected, 0);
  end
  cycles(EARLY_FILL_GAP);
endtask

function automatic logic expiry_hash_taken(input logic [63:0] address,
                                           input logic [63:0] targets[$]);
  foreach (targets[i]) begin
    if (demand_line_hash(targets[i]) == demand_line_hash(address)) return 1'b1;
  end
  return 1'b0;
endfunction

// Three friendly requests evicted unused make the entry early, and no line of the requester's
// first issue window is used, so REQ_CORR_FRIENDLY falls to LOW at its 256th issue. The next
// 32 friendly candidates are shadow candidates, mostly L2 starts. The core then misses on 1,000
// other lines whose hashes none of them shares, and last on every candidate's line.
task automatic test_early_shadow_expiry();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  logic [63:0] targets[$];
  logic [63:0] target;
  logic [63:0] address;
  cpf_level_e level;
  int unsigned root;
  int unsigned issued;
  int unsigned l2_issued;
  int unsigned inserts;
  int unsigned uses;
  int unsigned throttled;
  int unsigned starts;
  int index;
  setup(CTRL_CORR_STRIDE);
  train_friendly_pinned(TARGET_BASE);
  root = table_set(PC_GATHER_ROOT) * CT_WAYS;
  early_lead_start();

  for (int unsigned i = 0; i < EARLY_EVICTIONS; i++) begin
    early_friendly_fill(index, expected);
    early_expect($sformatf("friendly request %0d", i), index, expected, LEVEL_L1, root);
    if (index >= 0) begin
      feedback_queue[0].push_back(u_l1.feedback_event(expected, FEEDBACK_UNUSED_EVICT));
    end
  end
  cycles(4);
  stop_if_failed();

  // the rest of the first issue window, no line reported used
  issued = EARLY_EVICTIONS;
  l2_issued = 0;
  while (issued < ACCURACY_WINDOW) begin
    early_friendly_fill(index, expected);
    early_expect_root($sformatf("friendly request %0d of the issue window", issued), index,
                      expected, root, level);
    if (index < 0) break;
    if (level == LEVEL_L2) l2_issued++;
    issued++;
  end
  stop_if_failed();

  snapshot_events();
  for (int unsigned i = 0; i < EXPIRY_CANDIDATES; i++) begin
    expiry_fill(target, index);
    check(index < 0, $sformatf(
          "friendly lookup %0d after the requester's %0dth issue made a request", i, ACCURACY_WINDOW
          ));
    targets.push_back(target);
  end
  stop_if_failed();
  event_delta(EV_SHADOW, inserts);
  event_delta(EV_THROTTLED, throttled);
  event_delta(EV_CHAIN_START, starts);
  check(starts == EXPIRY_CANDIDATES, $sformatf(
        "test setup: %0d of %0d friendly fills after the fall to LOW started a chain",
        starts,
        EXPIRY_CANDIDATES
        ));
  check(inserts + throttled == starts, $sformatf(
        "EV_SHADOW %0d and EV_THROTTLED %0d for %0d LOW candidates", inserts, throttled, starts));
  check(inserts != 0, $sformatf(
        "test setup: none of %0d LOW candidates entered the shadow filter", starts));
  stop_if_failed();

  // misses of other lines, then of every candidate's line
  for (int unsigned i = 0; i < EXPIRY_MISSES; i++) begin
    do
    address = EXPIRY_MISS_REGION + (64'($urandom_range(1 << 22)) << 6);
    while (expiry_hash_taken(
        address, targets
    ));
    u_core.demand(hash_cpc(PC_FILLER), address, DEMAND_MISS);
  end
  u_core.drain();
  foreach (targets[i]) u_core.demand(hash_cpc(PC_FILLER), targets[i], DEMAND_MISS);
  u_core.drain();
  cycles(QUIET_CYCLES);
  event_delta(EV_SHADOW_USE, uses);
  print_events();
  $display(
      "%s measured %0d friendly issues before LOW, %0d of them at L2, %0d of %0d LOW candidates entered the shadow filter, EV_SHADOW_USE %0d after %0d demand misses",
      test_name, issued, l2_issued, inserts, starts, uses, EXPIRY_MISSES);

  // the outcome of aging an entry of an L2 start at one tick in 8
  check(uses != 0, $sformatf(
        "EV_SHADOW_USE 0 after %0d demand misses, expected a use of every L2 candidate that entered the shadow filter (%0d entered)",
        EXPIRY_MISSES,
        inserts
        ));
endtask

// stride misses of the collision root, each of its stride lines reported used
task automatic collision_stride_batch();
  /*verilator no_inline_task*/
  for (int unsigned i = 0; i < EARLY_STRIDE_BATCH; i++) begin
    u_core.demand(hash_cpc(PC_LOCKOUT_ROOT),
                  COLLISION_STRIDE_REGION + 64'(early_stride_misses) * 64, DEMAND_MISS);
    early_stride_misses++;
    cycles(4);
  end
  cycles(QUIET_CYCLES / 2);
  while (early_stride_seen < u_l1.transfers.size()) begin
    if (!u_l1.transfers[early_stride_seen].cancel &&
        (u_l1.transfers[early_stride_seen].requester == REQ_STRIDE) &&
        (u_l1.transfers[early_stride_seen].level == LEVEL_L1)) begin
      early_stride_lines.push_back(u_l1.transfers[early_stride_seen].pline);
      feedback_queue[0].push_back(u_l1.feedback_event(
                                  u_l1.transfers[early_stride_seen].pline, FEEDBACK_USED));
    end
    early_stride_seen++;
  end
endtask

task automatic collision_bounds(input string what, input int unsigned index, input int low_expected,
                                input int high_expected);
  /*verilator no_inline_task*/
  int low;
  int high;
  if (u_refmodel.early_bounds(int'(index), low, high) == 0) begin
    fail($sformatf("the reference model keeps no early counter for index %0d", index));
    return;
  end
  $display("%s: %s, the model allows early counter %0d to %0d for entry %0d", test_name, what, low,
           high, index);
  check((low == low_expected) && (high == high_expected), $sformatf(
        "%s: the model allows early counter %0d to %0d, expected %0d to %0d",
        what,
        low,
        high,
        low_expected,
        high_expected
        ));
endtask

// The set of table_dead_set_lockout with a friendly gather root. The second recording gives
// the root's key way 0 over the first producer, and an L1 unused eviction of REQ_CORR_FRIENDLY
// naming way 0 is sampled five edges after the closing record, before the detector's idle
// bound. The event is lost with the old owner or counted for the new one, so after two more
// such events the root's counter is 2 or 3 and its next friendly lookup starts at L1 or L2.
task automatic test_early_event_allocation();
  /*verilator no_inline_task*/
  logic [CPC_W-1:0] cpcs[$];
  cpf_outcome_e outcomes[$];
  logic [PLINE_W-1:0] expected;
  logic [63:0] value;
  cpf_feedback_t unused;
  cpf_level_e level;
  longint unsigned close_edge;
  longint unsigned event_edge;
  longint request_exact;
  longint request_allowed;
  longint drop_exact;
  longint drop_allowed;
  int unsigned set;
  int unsigned root;
  int index;
  setup(CTRL_CORR_STRIDE);
  u_l1.auto_fill = 1'b0;
  late_region = 1000;
  set = table_set(PC_LOCKOUT_ROOT);
  root = set * CT_WAYS;
  check(table_set(PC_LOCKOUT_ADD) == set, "test setup: the add is not in the set of the root");
  for (int unsigned k = 1; k <= LOCKOUT_PRODUCERS; k++) begin
    check(table_set(set_producer_pc(k)) == set, $sformatf(
          "test setup: producer %0d is not in the set of the root", k));
  end
  stop_if_failed();

  for (int unsigned k = 1; k <= LOCKOUT_PRODUCERS; k++) begin
    cpcs.push_back(hash_cpc(set_producer_pc(k)));
    outcomes.push_back(DEMAND_MISS);
  end
  cpcs.push_back(hash_cpc(PC_LOCKOUT_ROOT));
  outcomes.push_back(DEMAND_PREFETCH_HIT);
  cpcs.push_back(hash_cpc(PC_LOCKOUT_TARGET));
  outcomes.push_back(DEMAND_MISS);
  train_sample(cpcs, outcomes);
  for (int unsigned k = 1; k <= LOCKOUT_PRODUCERS; k++) begin
    table_producer_train(k, NODE_BASE + 64'(k) * 64'h0100_0000);
  end
  check_training();
  for (int unsigned k = 1; k <= LOCKOUT_PRODUCERS; k++) begin
    for (int i = 0; i < 2; i++) table_producer_beat(k, 1'b1, "producer before the gather");
  end
  stop_if_failed();

  // the root takes way 3 and its add takes it over
  lockout_record(0);

  // the closing record is the last one pushed, so it is sampled at the edge after its pop
  value = TARGET_BASE + 64'h0080_0000 + 64'h1000;
  commit(PC_LOCKOUT_ROOT, insn_ld(A0, A1, 0), value, LOCKOUT_INDEX_REGION + 64);
  commit(PC_LOCKOUT_ADD, insn_addi(A3, A0, LOCKOUT_IMM), value + 64'(LOCKOUT_IMM), '0);
  commit(PC_LOCKOUT_TARGET, insn_ld(A5, A3, 0), 64'($urandom), value + 64'(LOCKOUT_IMM));
  commit_filler(TREE_WINDOW - 3);
  while (u_core.commit_queue.size() != 0) @(negedge clk);
  close_edge = edge_count + 1;
  unused.kind = FEEDBACK_UNUSED_EVICT;
  unused.requester = REQ_CORR_FRIENDLY;
  unused.load_id = REQUEST_ID_W'(root);
  repeat (COLLISION_DELAY - 1) @(negedge clk);
  feedback_queue[0].push_back(unused);
  event_edge = 0;
  for (int unsigned i = 0; (i < 8) && (event_edge == 0); i++) begin
    @(posedge clk);
    if (l1_cpf_feedback_valid_s0) event_edge = edge_count + 1;
  end
  check(event_edge == close_edge + COLLISION_DELAY, $sformatf(
        "test setup: the event was sampled %0d edges after the closing record, expected %0d",
        event_edge - close_edge,
        COLLISION_DELAY
        ));
  cycles(QUIET_CYCLES);
  collision_bounds("event 5 edges after the closing record", root, 0, 1);

  // two events past the settle window count for the new owner
  feedback_queue[0].push_back(unused);
  feedback_queue[0].push_back(unused);
  cycles(4);
  collision_bounds("two events later", root, 2, 3);
  stop_if_failed();

  // stride prefetches of the root carry its friendly trigger
  early_stride_lines.delete();
  early_stride_misses = 0;
  early_stride_seen   = u_l1.transfers.size();
  for (int attempt = 0; (attempt < 4) && (early_stride_lines.size() == 0); attempt++) begin
    collision_stride_batch();
  end
  if (early_stride_lines.size() == 0) begin
    fail("test setup: no stride prefetch of the root to carry its friendly trigger");
    finish_test();
  end
  value = fresh_lockout_value();
  u_l1.write_word({early_stride_lines[0], 6'd0}, value);
  u_l1.push_fill(u_l1.prefetch_beat(early_stride_lines.pop_front(), REQ_STRIDE), 0);
  expected = u_dtlb.physical_line(value + 64'(LOCKOUT_IMM));
  index = -1;
  for (int unsigned i = 0; (i < REQUEST_TIMEOUT) && (index < 0); i++) begin
    @(posedge clk);
    index = find_transfer(expected, 0);
  end
  early_expect_root("friendly lookup after the events", index, expected, root, level);
  cycles(QUIET_CYCLES);

  // the root took the first producer's way, the other two stay
  table_producer_beat(1, 1'b0, "first producer after the gather");
  table_producer_beat(2, 1'b1, "second producer after the gather");
  table_producer_beat(3, 1'b1, "third producer after the gather");
  print_events();
  u_refmodel.corr_tally(request_exact, request_allowed, drop_exact, drop_allowed);
  $display(
      "%s measured the event sampled %0d edges after the closing record, the friendly lookup at L%0d, model requests %0d exact and %0d allowed",
      test_name, event_edge - close_edge, (level == LEVEL_L1) ? 1 : 2, request_exact,
      request_allowed);

  // the producer requests are sure, and the friendly request is allowed at either level
  check((request_exact == 2 * LOCKOUT_PRODUCERS + 2) && (request_allowed == 1), $sformatf(
        "reference model predicted %0d correlation requests exactly and allowed %0d, expected %0d and 1",
        request_exact,
        request_allowed,
        2 * LOCKOUT_PRODUCERS + 2
        ));
endtask

task automatic run_early_test(input string name, output logic found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "early_owner_inherited": test_early_owner_inherited();
    "early_phase_evictions": test_early_phase_evictions();
    "early_shadow_expiry": test_early_shadow_expiry();
    "early_event_allocation": test_early_event_allocation();
    default: found = 1'b0;
  endcase
endtask
