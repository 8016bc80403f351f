// demanded correlation entries

localparam logic [31:0] CTRL_CORR_STRIDE_STREAM = 32'h0000_000F;
localparam logic [63:0] DEMANDED_OTHER_BASE = 64'h0000_0000_3000_0000;
localparam logic [63:0] DEMANDED_BASELINE_PAGE = STRIDE_BASE + 64'h0010_0000;
localparam int unsigned DEMANDED_WAIT = 30;
localparam int unsigned DEMANDED_CANCEL_DELAY = 3;
localparam int unsigned DEMANDED_STRIDE_LINES[4] = '{15, 16, 17, 18};
localparam int unsigned DEMANDED_STREAM_LINES[5] = '{6, 7, 8, 9, 10};

// the poll of test_demanded_one_per_cycle runs in its own process
logic poll_running = 1'b0;
int unsigned poll_samples[$];

task automatic poll_late_counter();
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic slverr;
  while (poll_running) begin
    u_apb.read(reg_event(EV_LATE), data, slverr);
    poll_samples.push_back(data);
  end
endtask

// line hashes of the last demand accesses, a superset of what the demand-line filter holds
logic [11:0] recent_demand_hashes[$];

function automatic logic [11:0] demand_line_hash(input logic [63:0] address);
  logic [41:0] line;
  line = address[47:6];
  return line[11:0] ^ line[23:12] ^ line[35:24] ^ {6'd0, line[41:36]};
endfunction

always @(posedge clk) begin
  for (int lane = 0; lane < 2; lane++) begin
    if (l1_cpf_demand_valid_s0[lane]) begin
      recent_demand_hashes.push_back(demand_line_hash(l1_cpf_demand_s0[lane].addr));
    end
  end
  while (recent_demand_hashes.size() > 64) void'(recent_demand_hashes.pop_front());
end

function automatic logic recently_demanded(input logic [63:0] address);
  foreach (recent_demand_hashes[i]) begin
    if (recent_demand_hashes[i] == demand_line_hash(address)) return 1'b1;
  end
  return 1'b0;
endfunction

// An index word whose target line shares no line hash with a recent demand access, so that the
// entry is not dropped late in its probe cycle.
function automatic logic [63:0] fresh_gather_value();
  logic [63:0] value;
  value = fresh_index();
  while (recently_demanded(gather_base + (value << 3))) value = fresh_index();
  return value;
endfunction

// the first list region from serial whose first nodes share no line hash with a recent access
function automatic int unsigned quiet_list_region(input int unsigned serial,
                                                  input int unsigned nodes);
  logic quiet;
  for (int unsigned candidate = serial; candidate < serial + 64; candidate++) begin
    quiet = 1'b1;
    for (int unsigned i = 1; i <= nodes; i++) begin
      if (recently_demanded(list_region(candidate) + 64'(i) * 64'h1040)) quiet = 1'b0;
    end
    if (quiet) return candidate;
  end
  return serial;
endfunction

// a gather trigger; returns the virtual address and the physical line of its target
task automatic queue_gather(output logic [63:0] target, output logic [PLINE_W-1:0] pline);
  /*verilator no_inline_task*/
  logic [63:0] value;
  value  = fresh_gather_value();
  target = gather_base + (value << 3);
  trigger_gather(value, pline);
endtask

// a gather request presented and held with ready low, so later entries wait behind it
task automatic hold_port(output logic [PLINE_W-1:0] held_line);
  /*verilator no_inline_task*/
  logic [63:0] target;
  longint unsigned present_edge;
  u_l1.ready_mode = u_l1.READY_NEVER;
  queue_gather(target, held_line);
  wait_presented(held_line, REQUEST_TIMEOUT, present_edge);
  if (present_edge == 0) fail("test setup: the request that holds the port was never presented");
  stop_if_failed();
endtask

function automatic logic [63:0] other_line(input int unsigned serial);
  return DEMANDED_OTHER_BASE + 64'(serial) * 64'h1040;
endfunction

// One or two demand accesses driven in one cycle, lane 0 first. Returns the edge that samples
// them, found at the port so that the cancel timing is counted from the right edge.
task automatic demand_pair(input logic [63:0] first, input cpf_outcome_e first_outcome,
                           input logic with_second, input logic [63:0] second,
                           input cpf_outcome_e second_outcome, output longint unsigned sample_edge);
  /*verilator no_inline_task*/
  u_core.drain();
  @(negedge clk);
  u_core.demand(hash_cpc(PC_FILLER), first, first_outcome);
  if (with_second) u_core.demand(hash_cpc(PC_FILLER), second, second_outcome);
  sample_edge = 0;
  for (int i = 0; (i < 8) && (sample_edge == 0); i++) begin
    @(posedge clk);
    if (l1_cpf_demand_valid_s0[0] && (l1_cpf_demand_s0[0].addr == first)) begin
      sample_edge = edge_count + 1;
    end
  end
  check(sample_edge != 0, "test setup: demand access not seen at the port");
endtask

task automatic demand_one(input logic [63:0] address, input cpf_outcome_e outcome,
                          output longint unsigned sample_edge);
  /*verilator no_inline_task*/
  demand_pair(address, outcome, 1'b0, '0, DEMAND_HIT, sample_edge);
endtask

function automatic int count_any_transfers(input logic [PLINE_W-1:0] pline);
  int count;
  count = 0;
  foreach (u_l1.transfers[i]) if (u_l1.transfers[i].pline == pline) count++;
  return count;
endfunction

function automatic logic line_filled(input logic [PLINE_W-1:0] pline);
  foreach (u_l1.fill_log[i]) if (u_l1.fill_log[i].pline == pline) return 1'b1;
  return 1'b0;
endfunction

// a saturated late counter holds the next demand trigger back
task automatic expect_trigger_held(input string what);
  /*verilator no_inline_task*/
  logic [63:0] target;
  logic [PLINE_W-1:0] pline;
  int unsigned held_before;
  int unsigned held_after;
  read_event(EV_LATE_HELD, held_before);
  queue_gather(target, pline);
  cycles(QUIET_CYCLES / 2);
  read_event(EV_LATE_HELD, held_after);
  check(held_after - held_before == 1, $sformatf(
        "%s: EV_LATE_HELD rose by %0d for one trigger, the late counter is not saturated",
        what,
        held_after - held_before
        ));
endtask

task automatic check_held_request(input logic [PLINE_W-1:0] held_line, input string what);
  /*verilator no_inline_task*/
  check(cpf_l1_req_valid_s12 && (cpf_l1_req_s12.pline == held_line) && !cpf_l1_req_cancel_s12,
        $sformatf("%s: the request holding the port changed or was cancelled", what));
endtask

task automatic release_port();
  /*verilator no_inline_task*/
  u_l1.ready_mode = u_l1.READY_ALWAYS;
  cycles(2 * QUIET_CYCLES);
endtask

task automatic test_demanded_entry_dropped();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] held_line;
  logic [PLINE_W-1:0] lines[3];
  logic [63:0] targets[3];
  longint unsigned sample_edge;
  int unsigned late;
  int unsigned issued;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  snapshot_events();
  hold_port(held_line);

  // three ready entries, each demanded with another lane and outcome
  for (int i = 0; i < 3; i++) begin
    queue_gather(targets[i], lines[i]);
    cycles(DEMANDED_WAIT);
    case (i)
      0: demand_one(targets[i], DEMAND_MISS, sample_edge);
      1:
      demand_pair(other_line(i), DEMAND_MISS, 1'b1, targets[i] ^ 64'h38, DEMAND_HIT, sample_edge);
      default: demand_one(targets[i] | 64'h3F, DEMAND_PREFETCH_HIT, sample_edge);
    endcase
    cycles(DEMANDED_WAIT);
    event_delta(EV_LATE, late);
    check(late == i + 1, $sformatf("EV_LATE %0d after %0d demanded entries", late, i + 1));
    check_held_request(held_line, $sformatf("demanded entry %0d", i));
  end

  // three late verdicts saturate the root entry's late counter
  expect_trigger_held("after three demanded drops");

  release_port();
  check(count_transfers(held_line, 0) == 1, "the request holding the port did not issue once");
  foreach (lines[i]) begin
    check(count_any_transfers(lines[i]) == 0, $sformatf(
          "demanded entry %0d was presented after its line was demanded", i));
  end
  event_delta(EV_LATE, late);
  event_delta(EV_ISSUED, issued);
  check(late == 3, $sformatf("EV_LATE %0d for three demanded entries", late));
  check(issued == 1, $sformatf("EV_ISSUED %0d, only the held request issues", issued));
endtask

task automatic test_demanded_friendly_dropped();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] held_line;
  logic [PLINE_W-1:0] stride_lines[$];
  logic [PLINE_W-1:0] friendly_lines[2];
  logic [63:0] friendly_targets[2];
  logic [63:0] value;
  longint unsigned sample_edge;
  int unsigned late;
  int index;
  setup(CTRL_CORR_STRIDE);
  train_gather(TARGET_BASE, 300, 1'b1, 1'b0);
  check_training();

  // stride prefetches of the friendly root carry its trigger into the tracker
  u_l1.auto_fill = 1'b0;
  for (int i = 0; i < 16; i++) begin
    u_core.demand(hash_cpc(PC_GATHER_ROOT), INDEX_BASE + 64'h0200_0000 + 64'(i) * 64, DEMAND_MISS);
    cycles(4);
  end
  cycles(QUIET_CYCLES);
  foreach (u_l1.transfers[i]) begin
    if (!u_l1.transfers[i].cancel && (u_l1.transfers[i].requester == REQ_STRIDE) &&
        (u_l1.transfers[i].level == LEVEL_L1) && (stride_lines.size() < 2)) begin
      stride_lines.push_back(u_l1.transfers[i].pline);
    end
  end
  if (stride_lines.size() < 2) begin
    fail("test setup: fewer than two stride prefetches to carry friendly triggers");
    return;
  end
  snapshot_events();
  hold_port(held_line);

  // two friendly candidates wait, the core demands the first one's line
  foreach (friendly_targets[i]) begin
    value = fresh_gather_value();
    u_l1.write_word({stride_lines[i], 6'd0}, value);
    friendly_targets[i] = gather_base + (value << 3);
    friendly_lines[i]   = u_dtlb.physical_line(friendly_targets[i]);
    u_l1.push_fill(u_l1.prefetch_beat(stride_lines[i], REQ_STRIDE), 0);
    cycles(DEMANDED_WAIT);
  end
  demand_pair(friendly_targets[0], DEMAND_MISS, 1'b1, other_line(1), DEMAND_MISS, sample_edge);
  cycles(DEMANDED_WAIT);
  event_delta(EV_LATE, late);
  check(late == 1, $sformatf("EV_LATE %0d for one demanded friendly entry", late));
  check_held_request(held_line, "demanded friendly entry");

  release_port();
  check(count_transfers(held_line, 0) == 1, "the request holding the port did not issue once");
  check(count_any_transfers(friendly_lines[0]) == 0,
        "demanded friendly entry was presented after its line was demanded");
  index = find_transfer(friendly_lines[1], 0);
  if (index < 0) begin
    fail("friendly entry whose line was not demanded did not issue");
  end else begin
    check(u_l1.transfers[index].requester == REQ_CORR_FRIENDLY, $sformatf(
          "friendly request carries requester %0d", u_l1.transfers[index].requester));
  end
  event_delta(EV_LATE, late);
  check(late == 1, $sformatf("EV_LATE %0d after the release", late));
endtask

// list requests carry hop continuations, which keep them from being demanded
task automatic test_demanded_hop_kept();
  /*verilator no_inline_task*/
  logic [63:0] walk[$];
  logic [PLINE_W-1:0] held_line;
  logic [PLINE_W-1:0] hop_line;
  logic [PLINE_W-1:0] next_line;
  longint unsigned present_edge;
  longint unsigned sample_edge;
  longint unsigned start_edge;
  int unsigned late;
  int unsigned serial;
  int index;
  setup(CTRL_CORR_ONLY);
  train_list(200, 1'b0);
  check_training();
  u_l1.auto_fill = 1'b0;

  // node 1 of a walk issued with its continuation
  serial = quiet_list_region(1, 3);
  trigger_list(4, list_region(serial));
  walk = list_nodes;
  expect_request(u_dtlb.physical_line(walk[1]), "first node of the walk");
  stop_if_failed();
  snapshot_events();
  start_edge = edge_count;

  // another walk's first node holds the port, the hop to node 2 waits behind it
  u_l1.ready_mode = u_l1.READY_NEVER;
  serial = quiet_list_region(serial + 1, 1);
  trigger_list(2, list_region(serial));
  held_line = u_dtlb.physical_line(list_nodes[1]);
  wait_presented(held_line, REQUEST_TIMEOUT, present_edge);
  if (present_edge == 0) begin
    fail("test setup: the request that holds the port was never presented");
    return;
  end
  hop_line  = u_dtlb.physical_line(walk[2]);
  next_line = u_dtlb.physical_line(walk[3]);
  u_l1.push_fill(u_l1.prefetch_beat(u_dtlb.physical_line(walk[1]), REQ_CORR_DEMAND), 0);
  cycles(DEMANDED_WAIT);

  // the core demands both lines
  demand_pair(list_nodes[1] + 8, DEMAND_MISS, 1'b1, walk[2] + 8, DEMAND_MISS, sample_edge);
  cycles(DEMANDED_WAIT);
  event_delta(EV_LATE, late);
  check(late == 0, $sformatf("EV_LATE %0d for two entries that hold continuations", late));
  check_held_request(held_line, "demanded request with a continuation");

  release_port();
  check(count_any_transfers(held_line) == 1, "the request holding the port did not transfer once");
  check(count_transfers(held_line, 0) == 1, "the request holding the port was cancelled");
  index = find_transfer(hop_line, start_edge);
  check(count_any_transfers(hop_line) == 1, $sformatf(
        "%0d transfers of the hop line, expected one issue", count_any_transfers(hop_line)));
  if (index >= 0) begin
    check(u_l1.transfers[index].requester == REQ_CORR_HOP, $sformatf(
          "hop line issued by requester %0d", u_l1.transfers[index].requester));
  end
  stop_if_failed();

  // the hop kept its continuation, so its line's fill continues the walk
  u_l1.push_fill(u_l1.prefetch_beat(hop_line, REQ_CORR_HOP), 0);
  expect_request(next_line, "hop from the demanded node's line");
  event_delta(EV_LATE, late);
  check(late == 0, $sformatf("EV_LATE %0d after the walk went on", late));
endtask

// a demanded gather entry on a list node's line takes the node's continuation
task automatic test_demanded_attach_kept();
  /*verilator no_inline_task*/
  logic [63:0] walk[$];
  logic [PLINE_W-1:0] node_line;
  logic [PLINE_W-1:0] next_line;
  logic [PLINE_W-1:0] expected;
  longint unsigned sample_edge;
  longint unsigned start_edge;
  int unsigned late;
  int unsigned duplicates;
  int unsigned serial;
  int index;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  train_list(200, 1'b0);
  check_training();
  u_l1.auto_fill = 1'b0;

  // node 1 of a walk issued with its continuation
  serial = quiet_list_region(1, 3);
  trigger_list(4, list_region(serial));
  walk = list_nodes;
  expect_request(u_dtlb.physical_line(walk[1]), "first node of the walk");
  stop_if_failed();
  node_line = u_dtlb.physical_line(walk[2]);
  next_line = u_dtlb.physical_line(walk[3]);
  snapshot_events();
  start_edge = edge_count;

  // a gather entry for node 2's line, demanded while its probe waits
  u_dtlb.response_delay = 40;
  trigger_gather((walk[2] - gather_base) >> 3, expected);
  check(expected == node_line, "test setup: gather target misplaced");
  for (int i = 0; (i < REQUEST_TIMEOUT) && (u_dtlb.pending.size() == 0); i++) @(posedge clk);
  check(u_dtlb.pending.size() != 0, "test setup: the gather entry sent no probe");
  demand_one(walk[2] + 8, DEMAND_MISS, sample_edge);

  // the hop to node 2 hands its continuation to the untranslated entry
  u_l1.push_fill(u_l1.prefetch_beat(u_dtlb.physical_line(walk[1]), REQ_CORR_DEMAND), 0);
  cycles(QUIET_CYCLES);
  u_dtlb.response_delay = 0;
  cycles(QUIET_CYCLES);
  event_delta(EV_DUP_QUEUE, duplicates);
  event_delta(EV_LATE, late);
  check(duplicates == 1, $sformatf("EV_DUP_QUEUE %0d for the hop onto the gather entry", duplicates
        ));
  check(late == 0, $sformatf("EV_LATE %0d for an entry that took a continuation", late));
  index = find_transfer(node_line, start_edge);
  check(count_any_transfers(node_line) == 1, $sformatf(
        "%0d transfers of node 2's line, expected one issue", count_any_transfers(node_line)));
  if (index >= 0) begin
    check(u_l1.transfers[index].requester == REQ_CORR_DEMAND, $sformatf(
          "node 2's line issued by requester %0d, the gather entry's is %0d",
          u_l1.transfers[index].requester,
          REQ_CORR_DEMAND
          ));
  end
  stop_if_failed();

  // the continuation went with the request
  u_l1.push_fill(u_l1.prefetch_beat(node_line, REQ_CORR_DEMAND), 0);
  expect_request(next_line, "hop from node 2's line");
endtask

task automatic test_demanded_request_cancel();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] pline;
  logic [63:0] target;
  longint unsigned present_edge;
  longint unsigned sample_edge;
  longint unsigned edge_index;
  int unsigned late;
  int unsigned issued;
  int index;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  snapshot_events();

  for (int round = 0; round < 3; round++) begin
    u_l1.ready_mode = u_l1.READY_NEVER;
    queue_gather(target, pline);
    wait_presented(pline, REQUEST_TIMEOUT, present_edge);
    if (present_edge == 0) begin
      fail($sformatf("round %0d: request never presented", round));
      return;
    end

    // another line leaves it alone
    if (round == 0) begin
      demand_one(other_line(round), DEMAND_MISS, sample_edge);
      cycles(DEMANDED_WAIT);
      check_held_request(pline, "demand access of another line");
    end

    // cancel visible in cycle t+2 of a demand sampled at edge t, held until accepted
    case (round)
      0: demand_one(target, DEMAND_MISS, sample_edge);
      1: demand_pair(other_line(round), DEMAND_HIT, 1'b1, target, DEMAND_HIT, sample_edge);
      default: demand_one(target, DEMAND_PREFETCH_HIT, sample_edge);
    endcase
    for (int i = 0; i < DEMANDED_CANCEL_DELAY + 8; i++) begin
      @(posedge clk);
      edge_index = edge_count + 1;
      check(cpf_l1_req_valid_s12 && (cpf_l1_req_s12.pline == pline), $sformatf(
            "round %0d: the demanded request was withdrawn at edge %0d", round, edge_index));
      if (edge_index < sample_edge + DEMANDED_CANCEL_DELAY) begin
        check(!cpf_l1_req_cancel_s12, $sformatf(
              "round %0d: cancel sampled at edge %0d, before edge %0d of a demand sampled at %0d",
              round,
              edge_index,
              sample_edge + DEMANDED_CANCEL_DELAY,
              sample_edge
              ));
      end else begin
        check(cpf_l1_req_cancel_s12, $sformatf(
              "round %0d: cancel low at edge %0d, demand sampled at edge %0d",
              round,
              edge_index,
              sample_edge
              ));
      end
    end
    cycles(DEMANDED_WAIT);
    check(cpf_l1_req_valid_s12 && cpf_l1_req_cancel_s12, $sformatf(
          "round %0d: cancel dropped before the handshake", round));

    u_l1.ready_mode = u_l1.READY_ALWAYS;
    cycles(DEMANDED_WAIT);
    index = -1;
    foreach (u_l1.transfers[i]) if (u_l1.transfers[i].pline == pline) index = i;
    check(count_any_transfers(pline) == 1, $sformatf(
          "round %0d: %0d transfers of the demanded line", round, count_any_transfers(pline)));
    if (index >= 0) begin
      check(u_l1.transfers[index].cancel, $sformatf(
            "round %0d: demanded request accepted with cancel low", round));
    end
    check(!u_l1.line_requester.exists(pline) && !line_filled(pline), $sformatf(
          "round %0d: the L1 model used the cancelled request", round));
    event_delta(EV_LATE, late);
    event_delta(EV_ISSUED, issued);
    check(late == round + 1, $sformatf(
          "EV_LATE %0d after %0d cancelled demanded requests", late, round + 1));
    check(issued == 0, $sformatf("EV_ISSUED %0d for cancelled demanded requests", issued));
    stop_if_failed();
  end

  // each cancelled request sent a late verdict
  expect_trigger_held("after three cancelled demanded requests");
endtask

// the cancelled request keeps its queue entry until it is accepted
task automatic test_demanded_cancel_entry_held();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] pline;
  logic [PLINE_W-1:0] lines[QUEUE_ENTRIES];
  logic [63:0] target;
  longint unsigned present_edge;
  longint unsigned sample_edge;
  int unsigned full;
  int unsigned late;
  int unsigned issued;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  snapshot_events();

  u_l1.ready_mode = u_l1.READY_NEVER;
  queue_gather(target, pline);
  wait_presented(pline, REQUEST_TIMEOUT, present_edge);
  if (present_edge == 0) begin
    fail("request never presented");
    return;
  end
  demand_one(target, DEMAND_MISS, sample_edge);
  cycles(DEMANDED_CANCEL_DELAY + 2);
  check(cpf_l1_req_valid_s12 && cpf_l1_req_cancel_s12, "demanded request not cancelled");

  // fifteen more entries fill the queue, the sixteenth finds it full
  for (int i = 0; i < QUEUE_ENTRIES; i++) begin
    queue_gather(target, lines[i]);
    cycles(8);
  end
  cycles(DEMANDED_WAIT);
  event_delta(EV_QUEUE_FULL, full);
  check(full == 1, $sformatf(
        "EV_QUEUE_FULL %0d for %0d candidates behind a cancelled request", full, QUEUE_ENTRIES));

  release_port();
  check(count_any_transfers(pline) == 1, "the cancelled request did not transfer once");
  check(count_transfers(pline, 0) == 0, "the cancelled request issued");
  for (int i = 0; i < QUEUE_ENTRIES - 1; i++) begin
    check(count_transfers(lines[i], 0) == 1, $sformatf("queued line %0d not issued once", i));
  end
  check(count_any_transfers(lines[QUEUE_ENTRIES-1]) == 0,
        "the candidate that found the queue full issued");
  event_delta(EV_LATE, late);
  event_delta(EV_ISSUED, issued);
  check(late == 1, $sformatf("EV_LATE %0d for one cancelled demanded request", late));
  check(issued == QUEUE_ENTRIES - 1, $sformatf(
        "EV_ISSUED %0d, expected %0d", issued, QUEUE_ENTRIES - 1));
endtask

// Demanded entries still waiting when a held window write completes are skipped by the recheck.
// Six entries are demanded over three cycles and the write completes two cycles later, so at
// most three of them are dropped before it and the rest wait through the recheck.
task automatic test_demanded_recheck_skipped();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] held_line;
  logic [PLINE_W-1:0] lines[10];
  logic [63:0] targets[10];
  logic slverr;
  longint unsigned sample_edge;
  int unsigned late;
  int unsigned window_drops;
  int unsigned issued;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  snapshot_events();
  hold_port(held_line);
  foreach (targets[i]) begin
    queue_gather(targets[i], lines[i]);
    cycles(8);
  end
  cycles(DEMANDED_WAIT);

  // window 0 disabled while the held request waits
  fork
    u_apb.write(reg_window(0, REG_WIN_LIMIT_HI), 32'h0000_0000, slverr);
  join_none
  cycles(10);
  check(u_apb.busy, "window write completed while the held request was presented");

  // the six oldest demanded, then the held request accepted
  @(negedge clk);
  for (int i = 0; i < 6; i++) u_core.demand(hash_cpc(PC_FILLER), targets[i], DEMAND_MISS);
  sample_edge = edge_count + 2;
  cycles(4);
  @(negedge clk);
  u_l1.ready_mode = u_l1.READY_ALWAYS;
  while (u_apb.busy) @(posedge clk);
  check(!slverr, "PSLVERR on the held window write");
  $display("%s measured demands sampled from edge %0d, held write completed at edge %0d",
           test_name, sample_edge, u_apb.complete_edge);
  check(u_apb.complete_edge <= sample_edge + 6,
        "test setup: the write completed after every demanded entry could have been dropped");
  cycles(2 * QUIET_CYCLES);

  foreach (lines[i]) begin
    check(count_any_transfers(lines[i]) == 0, $sformatf("queued line %0d presented", i));
  end
  event_delta(EV_LATE, late);
  event_delta(EV_WINDOW, window_drops);
  event_delta(EV_ISSUED, issued);
  check(late == 6, $sformatf("EV_LATE %0d for six demanded entries", late));
  check(window_drops == 4, $sformatf(
        "EV_WINDOW %0d, expected 4 for the entries that were not demanded", window_drops));
  check(issued <= 1, $sformatf("EV_ISSUED %0d, only the held request can issue", issued));
endtask

task automatic test_demanded_baseline_kept();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] gather_line;
  logic [PLINE_W-1:0] pline;
  logic [63:0] target;
  longint unsigned start_edge;
  int unsigned late;
  int index;
  setup(CTRL_CORR_STRIDE_STREAM);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  u_l1.auto_fill = 1'b0;
  snapshot_events();
  start_edge = edge_count;

  // six misses one line apart give stride lines 15 to 18 and stream lines 6 to 10 of the page
  u_l1.ready_mode = u_l1.READY_NEVER;
  for (int i = 0; i < 6; i++) begin
    u_core.demand(hash_cpc(PC_STRIDE_LOAD), DEMANDED_BASELINE_PAGE + 64'(i) * 64, DEMAND_MISS);
    cycles(2);
  end
  u_core.drain();
  cycles(DEMANDED_WAIT);
  queue_gather(target, gather_line);
  cycles(DEMANDED_WAIT);

  // the core hits every queued line, so the baseline engines learn nothing from it
  foreach (DEMANDED_STRIDE_LINES[i]) begin
    u_core.demand(hash_cpc(PC_FILLER),
                  DEMANDED_BASELINE_PAGE + 64'(DEMANDED_STRIDE_LINES[i]) * 64 + 8, DEMAND_HIT);
  end
  foreach (DEMANDED_STREAM_LINES[i]) begin
    u_core.demand(hash_cpc(PC_FILLER),
                  DEMANDED_BASELINE_PAGE + 64'(DEMANDED_STREAM_LINES[i]) * 64 + 8, DEMAND_HIT);
  end
  u_core.demand(hash_cpc(PC_FILLER), target, DEMAND_HIT);
  u_core.drain();
  cycles(DEMANDED_WAIT);
  event_delta(EV_LATE, late);
  check(late == 1, $sformatf("EV_LATE %0d, only the gather entry is demanded", late));

  release_port();
  foreach (DEMANDED_STRIDE_LINES[i]) begin
    pline = u_dtlb.physical_line(DEMANDED_BASELINE_PAGE + 64'(DEMANDED_STRIDE_LINES[i]) * 64);
    index = find_transfer(pline, start_edge);
    check(count_transfers(pline, start_edge) == 1, $sformatf(
          "stride line %0d issued %0d times after the core hit it",
          DEMANDED_STRIDE_LINES[i],
          count_transfers(
              pline, start_edge
          )
          ));
    if (index >= 0) begin
      check(u_l1.transfers[index].requester == REQ_STRIDE, $sformatf(
            "stride line %0d issued by requester %0d",
            DEMANDED_STRIDE_LINES[i],
            u_l1.transfers[index].requester
            ));
    end
  end
  foreach (DEMANDED_STREAM_LINES[i]) begin
    pline = u_dtlb.physical_line(DEMANDED_BASELINE_PAGE + 64'(DEMANDED_STREAM_LINES[i]) * 64);
    index = find_transfer(pline, start_edge);
    check(count_transfers(pline, start_edge) == 1, $sformatf(
          "stream line %0d issued %0d times after the core hit it",
          DEMANDED_STREAM_LINES[i],
          count_transfers(
              pline, start_edge
          )
          ));
    if (index >= 0) begin
      check(u_l1.transfers[index].requester == REQ_STREAM, $sformatf(
            "stream line %0d issued by requester %0d",
            DEMANDED_STREAM_LINES[i],
            u_l1.transfers[index].requester
            ));
    end
  end
  foreach (u_l1.transfers[i]) begin
    check(!u_l1.transfers[i].cancel, $sformatf(
          "request for line 0x%013h cancelled", u_l1.transfers[i].pline));
  end
  check(count_any_transfers(gather_line) == 0, "demanded gather entry was presented");
endtask

task automatic test_demanded_probation_kept();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] pline;
  logic [63:0] target;
  longint unsigned sample_edge;
  int unsigned probation;
  int unsigned late;
  setup(CTRL_CORR_ONLY);

  // entries start at zero confidence and every lookup of one is a probation turn
  reg_write(REG_CONF, 32'h0000_0000);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  snapshot_events();

  // the probation entry is demanded while its probe waits for the response
  u_dtlb.response_delay = 20;
  queue_gather(target, pline);
  for (int i = 0; (i < REQUEST_TIMEOUT) && (u_dtlb.pending.size() == 0); i++) @(posedge clk);
  check(u_dtlb.pending.size() != 0, "test setup: the probation entry sent no probe");
  demand_one(target, DEMAND_MISS, sample_edge);
  cycles(DEMANDED_WAIT);
  event_delta(EV_PROBATION, probation);
  event_delta(EV_LATE, late);
  check(probation == 1, $sformatf("EV_PROBATION %0d for one demanded probation entry", probation));
  check(late == 0, $sformatf("EV_LATE %0d for a demanded probation entry", late));
  check(count_any_transfers(pline) == 0, "probation entry presented");
  stop_if_failed();

  // the restore leaves an ordinary entry, dropped once translated
  queue_gather(target, pline);
  for (int i = 0; (i < REQUEST_TIMEOUT) && (u_dtlb.pending.size() == 0); i++) @(posedge clk);
  check(u_dtlb.pending.size() != 0, "test setup: the restored entry sent no probe");
  demand_one(target, DEMAND_MISS, sample_edge);
  cycles(DEMANDED_WAIT);
  event_delta(EV_PROBATION, probation);
  event_delta(EV_LATE, late);
  check(probation == 1, $sformatf("EV_PROBATION %0d after the restore", probation));
  check(late == 1, $sformatf("EV_LATE %0d for an untranslated demanded entry", late));
  check(count_any_transfers(pline) == 0, "untranslated demanded entry presented");

  // neither drop took the confidence back to zero
  u_dtlb.response_delay = 0;
  queue_gather(target, pline);
  expect_request(pline, "trigger after the probation and demanded drops");
endtask

// Two entries demanded in one cycle are dropped in two cycles. The counter is polled over APB
// every three cycles, so each round starts one cycle later in the poll and a single drop shows
// between the two in at least one of them. Each round ends with two issues, whose verdicts take
// the root entry's late counter back down, so that its triggers are never held.
task automatic test_demanded_one_per_cycle();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] held_line;
  logic [PLINE_W-1:0] lines[$];
  logic [PLINE_W-1:0] pline;
  logic [63:0] first;
  logic [63:0] second;
  longint unsigned sample_edge;
  longint unsigned last_complete;
  int unsigned samples[$];
  int unsigned base;
  int unsigned late;
  int unsigned single_rounds;
  logic single;
  string seen;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  snapshot_events();
  single_rounds = 0;

  for (int round = 0; round < 3; round++) begin
    hold_port(held_line);
    queue_gather(first, pline);
    lines.push_back(pline);
    queue_gather(second, pline);
    lines.push_back(pline);
    cycles(DEMANDED_WAIT);
    read_event(EV_LATE, base);

    // poll while both lanes demand the two waiting lines
    poll_samples.delete();
    poll_running = 1'b1;
    fork
      poll_late_counter();
    join_none
    last_complete = u_apb.complete_edge;
    while (u_apb.complete_edge == last_complete) @(posedge clk);
    cycles(round);
    demand_pair(first, DEMAND_MISS, 1'b1, second, DEMAND_MISS, sample_edge);
    cycles(DEMANDED_WAIT);
    poll_running = 1'b0;
    while (u_apb.busy) @(posedge clk);
    samples = poll_samples;

    single  = 1'b0;
    foreach (samples[i]) begin
      if (samples[i] - base == 1) single = 1'b1;
      check(samples[i] - base <= 2, $sformatf(
            "round %0d: EV_LATE rose by %0d for two demanded entries", round, samples[i] - base));
    end
    check(samples[$] - base == 2, $sformatf(
          "round %0d: EV_LATE rose by %0d for two demanded entries", round, samples[$] - base));
    seen = single ? "seen" : "not seen";
    $display("%s measured round %0d: EV_LATE polled %0d times from %0d, single drop %s", test_name,
             round, samples.size(), base, seen);
    if (single) single_rounds++;
    check_held_request(held_line, $sformatf("round %0d", round));
    stop_if_failed();

    // the held request and one more issue
    release_port();
    check(count_transfers(held_line, 0) == 1, $sformatf(
          "round %0d: the request holding the port did not issue once", round));
    queue_gather(first, pline);
    expect_request(pline, $sformatf("round %0d: trigger after the release", round));
    stop_if_failed();
  end
  check(single_rounds != 0,
        "EV_LATE never showed one of two entries demanded in one cycle, so both dropped at once");
  foreach (lines[i]) begin
    check(count_any_transfers(lines[i]) == 0, $sformatf("demanded entry %0d was presented", i));
  end
  event_delta(EV_LATE, late);
  check(late == 6, $sformatf("EV_LATE %0d for six demanded entries", late));
endtask

task automatic test_demanded_cancel_flush();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] pline;
  logic [PLINE_W-1:0] expected;
  logic [63:0] target;
  longint unsigned present_edge;
  longint unsigned sample_edge;
  int unsigned late;
  int unsigned flushed;
  int unsigned issued;
  int index;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();

  // two late drops leave the entry's late counter at 2
  for (int i = 0; i < 2; i++) trigger_gather_late(expected);
  snapshot_events();

  u_l1.ready_mode = u_l1.READY_NEVER;
  queue_gather(target, pline);
  wait_presented(pline, REQUEST_TIMEOUT, present_edge);
  if (present_edge == 0) begin
    fail("request never presented");
    return;
  end
  demand_one(target, DEMAND_MISS, sample_edge);
  cycles(DEMANDED_CANCEL_DELAY + 2);
  check(cpf_l1_req_valid_s12 && cpf_l1_req_cancel_s12, "demanded request not cancelled");

  // a flush reaches the cancelled request before it is accepted
  u_core.event_record(REC_FLUSH, run_asid, run_priv);
  u_core.drain();
  cycles(DEMANDED_WAIT);
  check(cpf_l1_req_valid_s12 && cpf_l1_req_cancel_s12, "cancel dropped after the flush");
  release_port();
  index = -1;
  foreach (u_l1.transfers[i]) if (u_l1.transfers[i].pline == pline) index = i;
  check(count_any_transfers(pline) == 1, $sformatf(
        "%0d transfers of the demanded and flushed line", count_any_transfers(pline)));
  if (index >= 0) check(u_l1.transfers[index].cancel, "flushed request accepted with cancel low");
  event_delta(EV_FLUSHED, flushed);
  event_delta(EV_LATE, late);
  event_delta(EV_ISSUED, issued);
  check(flushed == 1, $sformatf("EV_FLUSHED %0d for the flushed request", flushed));
  check(late == 0, $sformatf("EV_LATE %0d for a demanded request that a flush cancelled", late));
  check(issued == 0, $sformatf("EV_ISSUED %0d for a cancelled request", issued));

  // no late verdict, so the counter is still below saturation
  queue_gather(target, pline);
  expect_request(pline, "trigger after the flushed demanded request");
endtask

task automatic run_demanded_test(input string name, output logic found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "demanded_entry_dropped": test_demanded_entry_dropped();
    "demanded_friendly_dropped": test_demanded_friendly_dropped();
    "demanded_hop_kept": test_demanded_hop_kept();
    "demanded_attach_kept": test_demanded_attach_kept();
    "demanded_request_cancel": test_demanded_request_cancel();
    "demanded_cancel_entry_held": test_demanded_cancel_entry_held();
    "demanded_recheck_skipped": test_demanded_recheck_skipped();
    "demanded_baseline_kept": test_demanded_baseline_kept();
    "demanded_probation_kept": test_demanded_probation_kept();
    "demanded_one_per_cycle": test_demanded_one_per_cycle();
    "demanded_cancel_flush": test_demanded_cancel_flush();
    default: found = 1'b0;
  endcase
endtask
