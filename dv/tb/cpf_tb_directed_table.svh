// correlation table replacement and turn counts

localparam int unsigned LOCKOUT_PRODUCERS = 3;
localparam int unsigned LOCKOUT_ROUNDS = 4;
localparam logic [63:0] PC_LOCKOUT_ROOT = PC_COVER + 64'hA00;
localparam logic [63:0] PC_LOCKOUT_ADD = PC_COVER + 64'hA40;
localparam logic [63:0] PC_LOCKOUT_TARGET = PC_COVER + 64'hA84;
localparam logic [63:0] LOCKOUT_INDEX_REGION = INDEX_BASE + 64'h0300_0000;
localparam logic [11:0] LOCKOUT_IMM = 12'h040;
localparam int unsigned LATE_TURNS = 16;
localparam int unsigned PRODUCER_ROUNDS = 2;

int unsigned late_region;

function automatic int unsigned table_set(input logic [63:0] pc);
  return int'(hash_cpc(pc)) % (CT_ENTRIES / CT_WAYS);
endfunction

// Two loads of list producer k, alone in each tree window, so the model knows every tree
task automatic table_producer_train(input int unsigned k, input logic [63:0] region);
  /*verilator no_inline_task*/
  logic [63:0] pc;
  pc = set_producer_pc(k);
  build_list(2 * PRODUCER_ROUNDS, region);
  for (int unsigned round = 0; round < PRODUCER_ROUNDS; round++) begin
    commit(pc - 4, insn_lui(A0, list_nodes[2*round][31:12]), list_nodes[2*round], '0);
    for (int unsigned i = 2 * round; i < 2 * round + 2; i++) begin
      commit(pc, insn_ld(A0, A0, 8), list_nodes[i+1], list_nodes[i] + 8);
      commit(pc + 4, insn_bne(A0, X0, -4), '0, '0);
    end
    commit_filler(TREE_WINDOW - 4);
    u_core.drain();
    cycles(QUIET_CYCLES);
  end
endtask

// ld a0,0(a1); addi a3,a0,64; ld a5,0(a3), alone in its tree window
task automatic lockout_record(input int unsigned round);
  /*verilator no_inline_task*/
  logic [63:0] value;
  value = TARGET_BASE + 64'h0080_0000 + 64'(round) * 64'h1000;
  commit(PC_LOCKOUT_ROOT, insn_ld(A0, A1, 0), value, LOCKOUT_INDEX_REGION + 64'(round) * 64);
  commit(PC_LOCKOUT_ADD, insn_addi(A3, A0, LOCKOUT_IMM), value + 64'(LOCKOUT_IMM), '0);
  commit(PC_LOCKOUT_TARGET, insn_ld(A5, A3, 0), 64'($urandom), value + 64'(LOCKOUT_IMM));
  commit_filler(TREE_WINDOW - 3);
  u_core.drain();
  cycles(QUIET_CYCLES);
endtask

// an index word whose target line shares no line hash with a recent demand access
function automatic logic [63:0] fresh_lockout_value();
  logic [63:0] value;
  logic [63:0] target;
  for (int attempt = 0; attempt < 64; attempt++) begin
    value  = TARGET_BASE + 64'h0100_0000 + (fresh_index() << 6);
    target = value + 64'(LOCKOUT_IMM);
    if (!recently_demanded(target)) break;
  end
  return value;
endfunction

// a demand beat of the gather root; returns the line that its chain requests
task automatic lockout_beat(output logic [PLINE_W-1:0] expected,
                            output longint unsigned start_edge);
  /*verilator no_inline_task*/
  logic [63:0] pointer;
  logic [63:0] value;
  logic [PLINE_W-1:0] pline;
  trigger_serial++;
  pointer = LOCKOUT_INDEX_REGION + 64'h0010_0000 + 64'(trigger_serial) * 64;
  value   = fresh_lockout_value();
  pline   = u_dtlb.physical_line(pointer);
  u_l1.write_word({pline, 6'd0}, value);
  start_edge = edge_count;
  u_l1.push_fill(u_l1.demand_beat(pline, '0, hash_cpc(PC_LOCKOUT_ROOT), run_asid, run_priv), 0);
  expected = u_dtlb.physical_line(value + 64'(LOCKOUT_IMM));
  cycles(QUIET_CYCLES);
endtask

// Three list producers at confidence 3 fill three ways of one set and their code stops. The
// gather root takes the fourth way, and its add finds every way recent, so it replaces the root
// (lowest confidence) and clears the recent bits of the three producers. The second recording
// finds the root's key missing again and gives it the oldest of the three stale ways, way 0, so
// from then on both entries stay and every beat of the root issues.
task automatic test_table_dead_set_lockout();
  /*verilator no_inline_task*/
  logic [CPC_W-1:0] cpcs[$];
  cpf_outcome_e outcomes[$];
  logic [PLINE_W-1:0] expected;
  longint unsigned start_edge;
  int unsigned set;
  int unsigned trees;
  int unsigned edges;
  int unsigned issued;
  int index;
  setup(CTRL_CORR_ONLY);
  u_l1.auto_fill = 1'b0;
  late_region = 1000;
  set = table_set(PC_LOCKOUT_ROOT);
  check(table_set(PC_LOCKOUT_ADD) == set, "test setup: the add is not in the set of the root");
  for (int unsigned k = 1; k <= LOCKOUT_PRODUCERS; k++) begin
    check(table_set(set_producer_pc(k)) == set, $sformatf(
          "test setup: producer %0d is not in the set of the root", k));
  end
  stop_if_failed();

  // every producer and the gather loads are L1 targets of one epoch
  for (int unsigned k = 1; k <= LOCKOUT_PRODUCERS; k++) begin
    cpcs.push_back(hash_cpc(set_producer_pc(k)));
    outcomes.push_back(DEMAND_MISS);
  end
  cpcs.push_back(hash_cpc(PC_LOCKOUT_ROOT));
  outcomes.push_back(DEMAND_MISS);
  cpcs.push_back(hash_cpc(PC_LOCKOUT_TARGET));
  outcomes.push_back(DEMAND_MISS);
  train_sample(cpcs, outcomes);

  // ways 0 to 2, each raised to confidence 3 by its issues
  for (int unsigned k = 1; k <= LOCKOUT_PRODUCERS; k++) begin
    table_producer_train(k, NODE_BASE + 64'(k) * 64'h0100_0000);
  end
  check_training();
  for (int unsigned k = 1; k <= LOCKOUT_PRODUCERS; k++) begin
    for (int i = 0; i < 2; i++) table_producer_beat(k, 1'b1, "producer before the gather");
  end
  stop_if_failed();

  for (int unsigned round = 0; round < LOCKOUT_ROUNDS; round++) begin
    snapshot_events();
    lockout_record(round);
    event_delta(EV_TREE_RECORDED, trees);
    event_delta(EV_EDGE_WRITTEN, edges);
    check(trees == 1, $sformatf("recording %0d: EV_TREE_RECORDED %0d, expected 1", round, trees));
    check(edges == 2, $sformatf("recording %0d: EV_EDGE_WRITTEN %0d, expected 2", round, edges));

    lockout_beat(expected, start_edge);
    event_delta(EV_ISSUED, issued);
    if (round == 0) begin
      check(issued_after(start_edge) == 0, $sformatf(
            "beat after recording 0 gave %0d requests, the add has replaced the root",
            issued_after(
                start_edge
            )
            ));
      check(issued == 0, $sformatf("EV_ISSUED %0d after recording 0, expected 0", issued));
    end else begin
      index = find_transfer(expected, start_edge);
      check(issued == 1, $sformatf("EV_ISSUED %0d after recording %0d, expected 1", issued, round));
      check(
          issued_after(start_edge) == 1, $sformatf(
          "beat after recording %0d gave %0d requests, expected 1", round, issued_after(start_edge)
          ));
      if (index < 0) begin
        fail($sformatf("beat after recording %0d: no request for line 0x%013h", round, expected));
      end else begin
        check(u_l1.transfers[index].requester == REQ_CORR_DEMAND, $sformatf(
              "beat after recording %0d: requester %0d", round, u_l1.transfers[index].requester));
        check(u_l1.transfers[index].level == LEVEL_L1, $sformatf(
              "beat after recording %0d: level %0d", round, u_l1.transfers[index].level));
        check(int'(u_l1.transfers[index].load_id) == int'(set * CT_WAYS), $sformatf(
              "beat after recording %0d: load ID %0d, expected way 0 of set %0d (index %0d)",
              round,
              u_l1.transfers[index].load_id,
              set,
              set * CT_WAYS
              ));
      end
    end
  end
  stop_if_failed();

  // the root took the first producer's way, the other two stay
  table_producer_beat(1, 1'b0, "first producer after the gather");
  table_producer_beat(2, 1'b1, "second producer after the gather");
  table_producer_beat(3, 1'b1, "third producer after the gather");
  print_events();

  // six producer requests, three of the root and two producer requests at the end
  check_model_tally(longint'(2 * LOCKOUT_PRODUCERS + LOCKOUT_ROUNDS - 1 + 2), 0);
  check_model_exact(EV_TREE_RECORDED);
  check_model_exact(EV_LATE_HELD);
endtask

// late turn of each entry

// a demand beat of list producer k at a fresh list, optionally with its first node demanded
// ahead so that the candidate is late; returns the line of the first node
task automatic late_list_beat(input int unsigned k, input logic late,
                              output logic [PLINE_W-1:0] expected,
                              output longint unsigned start_edge);
  /*verilator no_inline_task*/
  late_region = quiet_list_region(late_region + 1, 1);
  build_list(2, list_region(late_region));
  expected = u_dtlb.physical_line(list_nodes[1]);
  if (late) begin
    u_core.demand(hash_cpc(PC_FILLER), list_nodes[1], DEMAND_MISS);
    u_core.drain();
    cycles(4);
  end
  start_edge = edge_count;
  u_l1.push_fill(
      u_l1.demand_beat(
      u_dtlb.physical_line(list_nodes[0]), 6'd8, hash_cpc(set_producer_pc(k)), run_asid, run_priv),
      0);
  cycles(QUIET_CYCLES / 2);
endtask

// A beat of list producer k at a fresh list whose first node shares no line hash with a recent
// demand access, with one request for that node or none
task automatic table_producer_beat(input int unsigned k, input logic expect_issue,
                                   input string what);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  longint unsigned start_edge;
  late_list_beat(k, 1'b0, expected, start_edge);
  if (expect_issue) begin
    check(find_transfer(expected, start_edge) >= 0, $sformatf(
          "%s: producer %0d gave no request", what, k));
  end else begin
    check(issued_after(start_edge) == 0, $sformatf(
          "%s: producer %0d gave %0d requests, expected none", what, k, issued_after(start_edge)));
  end
endtask

// Producers 1 and 2 of the set test, each at late counter 3 after three late drops
task automatic late_turn_setup();
  /*verilator no_inline_task*/
  logic [CPC_W-1:0] cpcs[$];
  cpf_outcome_e outcomes[$];
  logic [PLINE_W-1:0] expected;
  longint unsigned start_edge;
  int unsigned late;
  setup(CTRL_CORR_ONLY);
  u_l1.auto_fill = 1'b0;
  late_region = 1000;
  cpcs = '{hash_cpc(set_producer_pc(1)), hash_cpc(set_producer_pc(2))};
  outcomes = '{DEMAND_MISS, DEMAND_MISS};
  train_sample(cpcs, outcomes);
  for (int unsigned k = 1; k <= 2; k++) table_producer_train(k, NODE_BASE + 64'(k) * 64'h0100_0000);
  check_training();
  for (int unsigned k = 1; k <= 2; k++) table_producer_beat(k, 1'b1, "producer on time");
  stop_if_failed();

  snapshot_events();
  for (int unsigned k = 1; k <= 2; k++) begin
    for (int i = 0; i < 3; i++) begin
      late_list_beat(k, 1'b1, expected, start_edge);
      check(find_transfer(expected, start_edge) < 0, $sformatf(
            "late candidate %0d of producer %0d issued", i, k));
    end
  end
  event_delta(EV_LATE, late);
  check(late == 6, $sformatf("EV_LATE %0d for three late drops of each producer", late));
  stop_if_failed();
endtask

// Beats of the producers in the given order, every chain on time. Each beat is checked against
// the late counter and the late-turn count of its own entry: at counter 3 it runs only at turn
// count 15, and a run issues and its verdict takes the counter down by one.
task automatic late_turn_sequence(input int unsigned order[$], input string what);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  longint unsigned start_edge;
  int unsigned counter[2];
  int unsigned turn[2];
  int unsigned runs[2];
  int unsigned held_expected;
  int unsigned held;
  int unsigned issued;
  int unsigned count[2];
  logic runs_now;
  int index;
  counter = '{3, 3};
  turn = '{0, 0};
  runs = '{0, 0};
  count = '{0, 0};
  held_expected = 0;
  snapshot_events();
  foreach (order[i]) begin
    int unsigned e;
    e = order[i] - 1;
    count[e]++;
    if (counter[e] == 3) begin
      runs_now = (turn[e] == LATE_TURNS - 1);
      turn[e]  = runs_now ? 0 : turn[e] + 1;
    end else begin
      runs_now = 1'b1;
    end
    if (runs_now) begin
      runs[e]++;
      if (counter[e] != 0) counter[e]--;
    end else begin
      held_expected++;
    end

    late_list_beat(order[i], 1'b0, expected, start_edge);
    if (runs_now) begin
      index = find_transfer(expected, start_edge);
      if (index < 0) begin
        fail($sformatf(
             "%s: beat %0d of producer %0d (its beat %0d) gave no request",
             what,
             i,
             order[i],
             count[e]
             ));
      end else begin
        check(u_l1.transfers[index].requester == REQ_CORR_DEMAND, $sformatf(
              "%s: beat %0d requester %0d", what, i, u_l1.transfers[index].requester));
        check(u_l1.transfers[index].level == LEVEL_L1, $sformatf(
              "%s: beat %0d level %0d", what, i, u_l1.transfers[index].level));
      end
    end else begin
      check(issued_after(start_edge) == 0, $sformatf(
            "%s: beat %0d of producer %0d (its beat %0d, turn count %0d) issued, expected held",
            what,
            i,
            order[i],
            count[e],
            turn[e] - 1
            ));
    end
    if (fail_reason != "") break;
  end
  event_delta(EV_LATE_HELD, held);
  event_delta(EV_ISSUED, issued);
  check(held == held_expected, $sformatf(
        "%s: EV_LATE_HELD %0d, expected %0d", what, held, held_expected));
  check(issued == runs[0] + runs[1], $sformatf(
        "%s: EV_ISSUED %0d, expected %0d", what, issued, runs[0] + runs[1]));
  $display("%s: %s runs %0d and %0d, held %0d", test_name, what, runs[0], runs[1], held);

  // two requests on time and six late drops before the sequence
  check_model_tally(longint'(2 + runs[0] + runs[1]), 6);
  check_model_exact(EV_TREE_RECORDED);
  check_model_exact(EV_LATE_HELD);
endtask

// fifteen beats of producer 1 then one of producer 2, six times, then ten more of producer 2
task automatic test_late_turn_per_entry();
  /*verilator no_inline_task*/
  int unsigned order[$];
  late_turn_setup();
  for (int round = 0; round < 6; round++) begin
    for (int i = 0; i < LATE_TURNS - 1; i++) order.push_back(1);
    order.push_back(2);
  end
  for (int i = 0; i < 10; i++) order.push_back(2);
  late_turn_sequence(order, "fifteen to one");
endtask

task automatic test_late_turn_alternate();
  /*verilator no_inline_task*/
  int unsigned order[$];
  late_turn_setup();
  for (int i = 0; i < LATE_TURNS + 4; i++) begin
    order.push_back(1);
    order.push_back(2);
  end
  late_turn_sequence(order, "alternating");
endtask

// early turn of each entry

// The second gather's code sits 0x404 above the first, so its root has other cPC bits 3:0 and
// its own stride usefulness counter and load ID.
localparam logic [63:0] EARLY_SECOND_OFFSET = 64'h404;
localparam int unsigned EARLY_BATCH = 6;

logic [63:0] early_offset[2];
logic [63:0] early_region[2];
logic [PLINE_W-1:0] early_lines[2][$];
int unsigned early_misses[2];
int unsigned early_seen;

function automatic logic [63:0] early_root_pc(input int unsigned producer);
  return PC_GATHER_ROOT + early_offset[producer];
endfunction

function automatic logic [3:0] early_load_bits(input int unsigned producer);
  logic [CPC_W-1:0] cpc;
  cpc = hash_cpc(early_root_pc(producer));
  return cpc[3:0];
endfunction

// the gather iteration of one producer, with every pc moved by its offset
task automatic early_gather_iteration(input int unsigned producer, input int unsigned index,
                                      input logic [63:0] value);
  /*verilator no_inline_task*/
  logic [63:0] offset;
  logic [63:0] pointer;
  logic [63:0] target;
  offset  = early_offset[producer];
  pointer = INDEX_BASE + 64'(index) * 64;
  target  = gather_base + (value << 3);
  commit(PC_GATHER_ROOT + offset, insn_ld(A0, A1, 0), value, pointer);
  commit(PC_GATHER_SHIFT + offset, insn_slli(A2, A0, 3), value << 3, '0);
  commit(PC_GATHER_ADD + offset, insn_add(A3, A2, A4), target, '0);
  commit(PC_GATHER_TARGET + offset, insn_ld(A5, A3, 0), 64'($urandom), target);
  commit(PC_GATHER_STEP + offset, insn_addi(A1, A1, 64), pointer + 64, '0);
  commit(PC_GATHER_BRANCH + offset, insn_bne(A1, A6, -24), '0, '0);
endtask

// Stride misses of one root continue its own run. Its stride requests carry the root's cPC
// bits 3:0 in their load ID, and each is reported used to keep the load's usefulness up.
task automatic early_batch(input int unsigned producer);
  /*verilator no_inline_task*/
  for (int unsigned i = 0; i < EARLY_BATCH; i++) begin
    u_core.demand(hash_cpc(early_root_pc(producer)),
                  early_region[producer] + 64'(early_misses[producer]) * 64, DEMAND_MISS);
    early_misses[producer]++;
    cycles(4);
  end
  cycles(QUIET_CYCLES / 2);
  while (early_seen < u_l1.transfers.size()) begin
    if (!u_l1.transfers[early_seen].cancel &&
        (u_l1.transfers[early_seen].requester == REQ_STRIDE) &&
        (u_l1.transfers[early_seen].level == LEVEL_L1)) begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (u_l1.transfers[early_seen].load_id[3:0] == early_load_bits(p)) begin
          early_lines[p].push_back(u_l1.transfers[early_seen].pline);
        end
      end
      feedback_queue[0].push_back(u_l1.feedback_event(
                                  u_l1.transfers[early_seen].pline, FEEDBACK_USED));
    end
    early_seen++;
  end
endtask

// the fill of the producer's next stride line, and the transfer of its friendly request or -1
task automatic early_fill(input int unsigned producer, output int index,
                          output logic [PLINE_W-1:0] expected);
  /*verilator no_inline_task*/
  for (int attempt = 0; (attempt < 4) && (early_lines[producer].size() == 0); attempt++) begin
    early_batch(producer);
  end
  index = -1;
  expected = '0;
  if (early_lines[producer].size() == 0) begin
    fail($sformatf(
         "test setup: no stride prefetch of producer %0d left to carry its trigger", producer));
    return;
  end
  friendly_fill(early_lines[producer].pop_front(), fresh_gather_value(), expected);
  for (int unsigned i = 0; (i < REQUEST_TIMEOUT) && (index < 0); i++) begin
    @(posedge clk);
    index = find_transfer(expected, 0);
  end
  cycles(EARLY_FILL_GAP);
endtask

// Two friendly gathers, each root alone in its set, so their indices are set x 4. Three friendly
// requests of each evicted unused take both early counters to 3. Their lookups then alternate,
// and each entry's own 16th early lookup starts at L1, every other one at L2.
task automatic test_early_turn_per_entry();
  /*verilator no_inline_task*/
  logic [CPC_W-1:0] cpcs[$];
  cpf_outcome_e outcomes[$];
  logic [63:0] producer_pcs[$];
  logic [PLINE_W-1:0] expected;
  int unsigned root[2];
  int index;
  cpf_level_e level;
  setup(CTRL_CORR_STRIDE);
  early_offset = '{64'h0, EARLY_SECOND_OFFSET};
  early_region = '{INDEX_BASE + 64'h0200_0000, INDEX_BASE + 64'h0280_0000};
  for (int unsigned p = 0; p < 2; p++) begin
    root[p] = table_set(early_root_pc(p)) * CT_WAYS;
    producer_pcs.push_back(PC_GATHER_ROOT + early_offset[p]);
    producer_pcs.push_back(PC_GATHER_SHIFT + early_offset[p]);
    producer_pcs.push_back(PC_GATHER_ADD + early_offset[p]);
  end
  check(early_load_bits(0) != early_load_bits(1), "test setup: the roots share cPC bits 3:0");
  foreach (producer_pcs[i]) begin
    for (int unsigned p = 0; p < 2; p++) begin
      check((producer_pcs[i] == early_root_pc(p)) || (table_set(producer_pcs[i]) != table_set(
            early_root_pc(p))), $sformatf(
            "test setup: producer pc 0x%0h is in the set of root %0d", producer_pcs[i], p));
    end
  end
  stop_if_failed();

  // both roots friendly producers of one epoch, one gather iteration per tree window
  for (int unsigned p = 0; p < 2; p++) begin
    cpcs.push_back(hash_cpc(early_root_pc(p)));
    outcomes.push_back(DEMAND_PREFETCH_HIT);
    cpcs.push_back(hash_cpc(PC_GATHER_TARGET + early_offset[p]));
    outcomes.push_back(DEMAND_MISS);
  end
  train_sample(cpcs, outcomes);
  set_gather_base(TARGET_BASE);
  commit(PC_GATHER_SETUP + 4, insn_lui(A1, INDEX_BASE[31:12]), INDEX_BASE, '0);
  commit(PC_GATHER_SETUP + 8, insn_lui(A6, 20'hFFFFF), 64'hFFFF_FFFF_FFFF_F000, '0);
  for (int unsigned p = 0; p < 2; p++) begin
    for (int unsigned i = 0; i < PINNED_ROUNDS; i++) begin
      early_gather_iteration(p, i, 64'($urandom_range(8191, 512)));
      commit_filler(TREE_WINDOW - GATHER_RECORDS);
      u_core.drain();
      cycles(QUIET_CYCLES);
    end
  end
  check_training();

  u_l1.auto_fill = 1'b0;
  early_misses = '{0, 0};
  early_seen = u_l1.transfers.size();
  for (int unsigned p = 0; p < 2; p++) early_lines[p].delete();

  // friendly requests at L1, each evicted unused
  for (int unsigned p = 0; p < 2; p++) begin
    for (int unsigned i = 0; i < EARLY_EVICTIONS; i++) begin
      early_fill(p, index, expected);
      early_expect($sformatf("producer %0d friendly request %0d before the counter saturates", p, i
                   ), index, expected, LEVEL_L1, root[p]);
      if (index >= 0) begin
        feedback_queue[0].push_back(u_l1.feedback_event(expected, FEEDBACK_UNUSED_EVICT));
      end
    end
  end
  cycles(4);
  stop_if_failed();

  // alternating early lookups, each entry at L1 only at its own turn count 15
  for (int unsigned i = 0; i <= EARLY_TURNS; i++) begin
    level = (i == EARLY_TURNS - 1) ? LEVEL_L1 : LEVEL_L2;
    for (int unsigned p = 0; p < 2; p++) begin
      early_fill(p, index, expected);
      early_expect($sformatf("producer %0d early lookup %0d", p, i), index, expected, level,
                   root[p]);
    end
    stop_if_failed();
  end
  print_events();
  check_model_tally(longint'(2 * (EARLY_EVICTIONS + EARLY_TURNS + 1)), 0);
endtask

task automatic run_table_test(input string name, output logic found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "table_dead_set_lockout": test_table_dead_set_lockout();
    "late_turn_per_entry": test_late_turn_per_entry();
    "late_turn_alternate": test_late_turn_alternate();
    "early_turn_per_entry": test_early_turn_per_entry();
    default: found = 1'b0;
  endcase
endtask
