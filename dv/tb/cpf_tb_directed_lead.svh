// lead of friendly-producer chains

localparam int unsigned EARLY_EVICTIONS = 3;
localparam int unsigned EARLY_TURNS = 16;
localparam int unsigned EARLY_STRIDE_BATCH = 8;
localparam int unsigned EARLY_FILL_GAP = 20;
localparam logic [63:0] EARLY_STRIDE_REGION = INDEX_BASE + 64'h0200_0000;

logic [PLINE_W-1:0] early_stride_lines[$];
int unsigned early_stride_misses;
int unsigned early_stride_seen;

// One gather iteration per tree window, as in the pinned tests, with the root a friendly producer
task automatic train_friendly_pinned(input logic [63:0] base);
  /*verilator no_inline_task*/
  logic [CPC_W-1:0] cpcs[$];
  cpf_outcome_e outcomes[$];
  cpcs = '{hash_cpc(PC_GATHER_ROOT), hash_cpc(PC_GATHER_TARGET)};
  outcomes = '{DEMAND_PREFETCH_HIT, DEMAND_MISS};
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
endtask

// Stride misses of the friendly root continue one run, so each batch brings stride prefetches
// that carry the root's trigger into the tracker. Their lines are reported used to keep the
// load's usefulness counter above zero.
task automatic early_stride_batch();
  /*verilator no_inline_task*/
  for (int unsigned i = 0; i < EARLY_STRIDE_BATCH; i++) begin
    u_core.demand(hash_cpc(PC_GATHER_ROOT), EARLY_STRIDE_REGION + 64'(early_stride_misses) * 64,
                  DEMAND_MISS);
    early_stride_misses++;
    cycles(4);
  end
  cycles(QUIET_CYCLES / 2);
  while (early_stride_seen < u_l1.transfers.size()) begin
    if (!u_l1.transfers[early_stride_seen].cancel &&
        (u_l1.transfers[early_stride_seen].requester == REQ_STRIDE) &&
        (u_l1.transfers[early_stride_seen].level == LEVEL_L1)) begin
      early_stride_lines.push_back(u_l1.transfers[early_stride_seen].pline);
      feedback_queue[0].push_back(
          u_l1.feedback_event(u_l1.transfers[early_stride_seen].pline, FEEDBACK_USED));
    end
    early_stride_seen++;
  end
endtask

// The fill of the next stride line, whose index word makes a new gather target that shares no
// line hash with a recent demand access. Returns the transfer of the friendly request, or -1.
task automatic early_friendly_fill(output int index, output logic [PLINE_W-1:0] expected);
  /*verilator no_inline_task*/
  logic [63:0] value;
  for (int attempt = 0; (attempt < 4) && (early_stride_lines.size() == 0); attempt++) begin
    early_stride_batch();
  end
  index = -1;
  expected = '0;
  if (early_stride_lines.size() == 0) begin
    fail("test setup: no stride prefetch left to carry the friendly trigger");
    return;
  end
  value = fresh_gather_value();
  friendly_fill(early_stride_lines.pop_front(), value, expected);
  for (int unsigned i = 0; (i < REQUEST_TIMEOUT) && (index < 0); i++) begin
    @(posedge clk);
    index = find_transfer(expected, 0);
  end
  cycles(EARLY_FILL_GAP);
endtask

// A friendly request of the gather root at the level that the early rule gives
task automatic early_expect(input string what, input int index, input logic [PLINE_W-1:0] line,
                            input cpf_level_e level, input int unsigned root);
  /*verilator no_inline_task*/
  if (index < 0) begin
    fail($sformatf("%s: no request for line 0x%013h", what, line));
    return;
  end
  check(u_l1.transfers[index].requester == REQ_CORR_FRIENDLY, $sformatf(
        "%s: requester %0d", what, u_l1.transfers[index].requester));
  check(u_l1.transfers[index].level == level, $sformatf(
        "%s: request at level %0d, expected %0d", what, u_l1.transfers[index].level, level));
  check(int'(u_l1.transfers[index].load_id) == int'(root), $sformatf(
        "%s: load ID %0d, expected the root entry index %0d", what,
        u_l1.transfers[index].load_id, root));
endtask

// The root entry is the first entry of its set, so its index is set x 4. Three friendly requests
// evicted unused take its early counter to 3. Of the next 17 friendly lookups the first 15 start
// at L2, the 16th (early-turn count 15) at L1 and the 17th at L2 again. A used L1 line brings the
// counter to 2, and an L2 unused eviction of a friendly line, an L1 one of a demand-beat request
// of the root and an L1 one that names the root's index plus CT_ENTRIES leave it there, so the
// next two lookups start at L1 and leave the turn count at 1. One more friendly L1 unused
// eviction takes the counter back to 3, and the turn comes again at the 15th lookup after it.
// Then the beat of the edge that samples an unused eviction still sees the counter at 2, and
// the beat of the next edge sees 3. Last, a poisoned friendly beat starts nothing and leaves the
// turn count, so the turn comes at the 15th lookup after it.
task automatic test_friendly_lead_pulled();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  logic [PLINE_W-1:0] turn_line;
  logic [PLINE_W-1:0] l2_line;
  logic [PLINE_W-1:0] below_line;
  logic [PLINE_W-1:0] same_edge;
  logic [PLINE_W-1:0] next_edge;
  cpf_feedback_t other;
  int unsigned root;
  int index;
  cpf_level_e level;
  setup(CTRL_CORR_STRIDE);
  train_friendly_pinned(TARGET_BASE);
  root = (int'(hash_cpc(PC_GATHER_ROOT)) % (CT_ENTRIES / 4)) * 4;
  u_l1.auto_fill = 1'b0;
  early_stride_lines.delete();
  early_stride_misses = 0;
  early_stride_seen = u_l1.transfers.size();

  // friendly requests at L1, each evicted unused
  for (int unsigned i = 0; i < EARLY_EVICTIONS; i++) begin
    early_friendly_fill(index, expected);
    early_expect($sformatf("friendly request %0d before the counter saturates", i), index,
                 expected, LEVEL_L1, root);
    if (index >= 0) begin
      feedback_queue[0].push_back(u_l1.feedback_event(expected, FEEDBACK_UNUSED_EVICT));
    end
  end
  cycles(4);
  stop_if_failed();

  // early lookups at L2 except the one at early-turn count 15
  turn_line = '0;
  l2_line = '0;
  for (int unsigned i = 0; i <= EARLY_TURNS; i++) begin
    level = (i == EARLY_TURNS - 1) ? LEVEL_L1 : LEVEL_L2;
    early_friendly_fill(index, expected);
    early_expect($sformatf("early lookup %0d", i), index, expected, level, root);
    if (level == LEVEL_L1) turn_line = expected;
    else l2_line = expected;
  end
  stop_if_failed();

  // the turn's line is used, and neither the L2 port nor another requester moves the counter
  feedback_queue[0].push_back(u_l1.feedback_event(turn_line, FEEDBACK_USED));
  feedback_queue[1].push_back(u_l1.feedback_event(l2_line, FEEDBACK_UNUSED_EVICT));
  other.kind = FEEDBACK_UNUSED_EVICT;
  other.requester = REQ_CORR_DEMAND;
  other.load_id = REQUEST_ID_W'(root);
  feedback_queue[0].push_back(other);

  // an index past the table that aliases the root in its low bits names no entry
  if (root + CT_ENTRIES < (1 << REQUEST_ID_W)) begin
    other.requester = REQ_CORR_FRIENDLY;
    other.load_id = REQUEST_ID_W'(root + CT_ENTRIES);
    feedback_queue[0].push_back(other);
  end
  cycles(4);
  for (int unsigned i = 0; i < 2; i++) begin
    early_friendly_fill(index, expected);
    early_expect($sformatf("lookup %0d after a used line", i), index, expected, LEVEL_L1, root);
    if (i == 0) below_line = expected;
  end
  if (index >= 0) begin
    feedback_queue[0].push_back(u_l1.feedback_event(expected, FEEDBACK_UNUSED_EVICT));
  end
  cycles(4);
  stop_if_failed();

  // the lookups below 3 left the turn count at 1
  for (int unsigned i = 1; i < EARLY_TURNS; i++) begin
    level = (i == EARLY_TURNS - 1) ? LEVEL_L1 : LEVEL_L2;
    early_friendly_fill(index, expected);
    early_expect($sformatf("early lookup at turn count %0d after the return", i), index, expected,
                 level, root);
  end
  stop_if_failed();

  // An unused eviction sampled at the edge of one beat and before the beat of the next edge.
  // The stride batch queues used events of its own, so the eviction waits until they have left.
  while (early_stride_lines.size() < 2) early_stride_batch();
  feedback_queue[0].push_back(u_l1.feedback_event(expected, FEEDBACK_USED));
  while (feedback_queue[0].size() != 0) @(posedge clk);
  cycles(4);
  feedback_queue[0].push_back(u_l1.feedback_event(below_line, FEEDBACK_UNUSED_EVICT));
  friendly_fill(early_stride_lines.pop_front(), fresh_gather_value(), same_edge);
  friendly_fill(early_stride_lines.pop_front(), fresh_gather_value(), next_edge);
  cycles(REQUEST_TIMEOUT);
  check(u_l1.fill_edges[$] == u_l1.fill_edges[$-1] + 1,
        "the two beats are not on consecutive edges");
  early_expect("beat of the event's edge", find_transfer(same_edge, 0), same_edge, LEVEL_L1, root);
  early_expect("beat of the edge after the event", find_transfer(next_edge, 0), next_edge, LEVEL_L2,
               root);
  stop_if_failed();

  // a poisoned friendly beat starts nothing, so it is no early lookup and leaves the count at 1
  while (early_stride_lines.size() < 1) early_stride_batch();
  begin
    cpf_fill_t beat;
    beat = u_l1.prefetch_beat(early_stride_lines.pop_front(), REQ_STRIDE);
    beat.poison = 1'b1;
    u_l1.push_fill(beat, 0);
  end
  cycles(QUIET_CYCLES);
  for (int unsigned i = 1; i < EARLY_TURNS; i++) begin
    level = (i == EARLY_TURNS - 1) ? LEVEL_L1 : LEVEL_L2;
    early_friendly_fill(index, expected);
    early_expect($sformatf("early lookup at turn count %0d after a poisoned beat", i), index,
                 expected, level, root);
  end
  print_events();

  // every tree is sure, so the model predicts each friendly request exactly
  check_model_tally(longint'(EARLY_EVICTIONS + 3 * EARLY_TURNS + 3), 0);
endtask

task automatic run_lead_test(input string name, output logic found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "friendly_lead_pulled": test_friendly_lead_pulled();
    default: found = 1'b0;
  endcase
endtask
