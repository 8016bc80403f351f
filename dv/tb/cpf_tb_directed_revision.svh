// late drop and late counter

// a demand access to the target's line ahead of the trigger, so the candidate is late
task automatic trigger_gather_late(output logic [PLINE_W-1:0] expected);
  /*verilator no_inline_task*/
  logic [63:0] value;
  value = fresh_index();
  u_core.demand(hash_cpc(PC_FILLER), gather_base + (value << 3), DEMAND_MISS);
  u_core.drain();
  cycles(4);
  trigger_gather(value, expected);
  cycles(QUIET_CYCLES / 2);
endtask

task automatic test_late_drop();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  int unsigned late;
  int unsigned issued;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  snapshot_events();

  trigger_gather_late(expected);
  check(find_transfer(expected, 0) < 0, "late candidate issued after its line was demanded");
  event_delta(EV_LATE, late);
  event_delta(EV_ISSUED, issued);
  check(late == 1, $sformatf("EV_LATE %0d for one late candidate", late));
  check(issued == 0, $sformatf("EV_ISSUED %0d for one late candidate", issued));

  // one late verdict leaves the counter below saturation
  trigger_gather(fresh_index(), expected);
  expect_request(expected, "trigger after one late drop");
endtask

task automatic test_late_held();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  longint unsigned start_edge;
  int unsigned late;
  int unsigned held;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  snapshot_events();

  // three late drops saturate the counter
  for (int i = 0; i < 3; i++) trigger_gather_late(expected);
  event_delta(EV_LATE, late);
  check(late == 3, $sformatf("EV_LATE %0d for three late candidates", late));
  stop_if_failed();

  // fifteen triggers are held back, the sixteenth runs
  for (int i = 0; i < 16; i++) begin
    start_edge = edge_count;
    trigger_gather(fresh_index(), expected);
    cycles(QUIET_CYCLES / 2);
    if (i < 15) begin
      check(issued_after(start_edge) == 0, $sformatf(
            "trigger %0d of a saturated entry issued, only the sixteenth runs", i + 1));
    end else begin
      check(find_transfer(expected, start_edge) >= 0,
            "sixteenth trigger of a saturated entry did not issue");
    end
  end
  event_delta(EV_LATE_HELD, held);
  check(held == 15, $sformatf("EV_LATE_HELD %0d for fifteen held triggers", held));

  // its issue took the counter down, so the next trigger runs
  trigger_gather(fresh_index(), expected);
  expect_request(expected, "trigger after the one-in-16 issue");
endtask

// requester IDs and per-requester accuracy

task automatic test_requester_ids();
  /*verilator no_inline_task*/
  logic [63:0] walk[$];
  logic [PLINE_W-1:0] pline;
  cpf_fill_t beat;
  int index;
  setup(CTRL_CORR_ONLY);
  train_list(200, 1'b0);
  check_training();
  u_l1.auto_fill = 1'b1;

  // a demand-beat request, then hops brought by the l1 model's own fills
  trigger_list(5, list_region(1));
  walk = list_nodes;
  cycles(30 * 5);
  for (int i = 1; i <= 4; i++) begin
    index = find_transfer(u_dtlb.physical_line(walk[i]), 0);
    if (index < 0) begin
      fail($sformatf("no request for node %0d of the walk", i));
    end else begin
      check(u_l1.transfers[index].requester == ((i == 1) ? REQ_CORR_DEMAND : REQ_CORR_HOP),
            $sformatf("node %0d requested by requester %0d", i, u_l1.transfers[index].requester));
    end
  end
  stop_if_failed();

  // every prefetch beat returns the requester of its request
  foreach (u_l1.fill_log[i]) begin
    beat = u_l1.fill_log[i];
    if (beat.prefetched) begin
      check(u_l1.line_requester.exists(beat.pline
            ) && (beat.requester == u_l1.line_requester[beat.pline]), $sformatf(
            "fill beat of line 0x%013h carries requester %0d", beat.pline, beat.requester));
    end
  end

  // a demand target merged into the prefetch of node 1
  pline = u_dtlb.physical_line(walk[1]);
  beat  = u_l1.merged_beat(pline, 6'd0, hash_cpc(PC_FILLER), run_asid, run_priv);
  check(beat.prefetched && (beat.requester == REQ_CORR_DEMAND),
        "merged demand beat does not carry the prefetch's requester");
  u_l1.push_fill(beat, 0);

  // used and unused feedback on both levels with the requester of each line
  foreach (u_l1.transfers[i]) begin
    feedback_queue[0].push_back(u_l1.feedback_event(u_l1.transfers[i].pline, FEEDBACK_USED));
    feedback_queue[1].push_back(u_l1.feedback_event(u_l1.transfers[i].pline, FEEDBACK_UNUSED_EVICT
                                ));
  end
  cycles(QUIET_CYCLES);
endtask

// 256 demand-beat requests with no used feedback take REQ_CORR_DEMAND to LOW. With keep_walk
// the last one leaves a node that stays tracked, so its fill can still hop. The tracker age is
// only raised while entries are live, because the tracker checker expects a lowered age to
// bound every live entry at once. A node line whose hash matches an earlier demand access in the
// demand-line filter is dropped late and is not counted by the window, so triggers go on until
// 256 requests have issued, and every trigger that gave none must be counted EV_LATE.
task automatic drive_demand_low(input logic keep_walk, output logic [63:0] walk[$]);
  /*verilator no_inline_task*/
  int unsigned issued_before;
  int unsigned late_before;
  int unsigned late_after;
  int unsigned triggers;
  int unsigned serial;
  int unsigned missing;
  u_l1.auto_fill = 1'b0;
  issued_before  = u_l1.issued_count();
  read_event(EV_LATE, late_before);
  triggers = 0;

  // short tracker ages keep the tracker from filling
  reg_write(REG_TRACKER, 32'd16);
  serial  = 1;
  missing = 255;
  while ((missing != 0) && (serial < 300)) begin
    for (int unsigned i = 0; (i < missing) && (serial < 300); i++) begin
      trigger_list(2, list_region(serial));
      serial++;
      triggers++;
      cycles(4);
    end
    cycles(QUIET_CYCLES);
    missing = 255 - (u_l1.issued_count() - issued_before);
  end

  if (keep_walk) reg_write(REG_TRACKER, 32'd1024);
  serial = 300;
  while ((u_l1.issued_count() - issued_before < 256) && (serial < 310)) begin
    trigger_list(3, list_region(serial));
    serial++;
    triggers++;
    walk = list_nodes;
    cycles(QUIET_CYCLES);
  end
  read_event(EV_LATE, late_after);
  check(u_l1.issued_count() == issued_before + 256, $sformatf(
        "%0d requests for 256 demand triggers", u_l1.issued_count() - issued_before));
  check(
      late_after - late_before == triggers - 256, $sformatf(
      "EV_LATE %0d for %0d triggers that gave no request", late_after - late_before, triggers - 256
      ));
  foreach (u_l1.transfers[i]) begin
    check(u_l1.transfers[i].requester == REQ_CORR_DEMAND, $sformatf(
          "demand-beat request carries requester %0d", u_l1.transfers[i].requester));
  end
endtask

task automatic test_requester_throttle();
  /*verilator no_inline_task*/
  logic [63:0] walk[$];
  longint unsigned start_edge;
  int unsigned shadow;
  int unsigned throttled;
  int index;
  setup(CTRL_CORR_ONLY);
  train_list(200, 1'b0);
  check_training();
  drive_demand_low(1'b1, walk);
  stop_if_failed();
  snapshot_events();

  // a demand-beat candidate of the LOW requester issues nothing
  start_edge = edge_count;
  trigger_list(2, list_region(400));
  cycles(QUIET_CYCLES);
  check(issued_after(start_edge) == 0, "demand-beat requester at LOW issued a request");
  event_delta(EV_SHADOW, shadow);
  event_delta(EV_THROTTLED, throttled);
  check(shadow + throttled == 1, $sformatf(
        "EV_SHADOW %0d and EV_THROTTLED %0d for one LOW candidate", shadow, throttled));

  // a hop of the same engine still issues
  u_l1.push_fill(u_l1.prefetch_beat(u_dtlb.physical_line(walk[1]), REQ_CORR_DEMAND), 0);
  expect_request(u_dtlb.physical_line(walk[2]), "hop while the demand-beat requester is LOW");
  index = find_transfer(u_dtlb.physical_line(walk[2]), start_edge);
  if (index >= 0) begin
    check(u_l1.transfers[index].requester == REQ_CORR_HOP, $sformatf(
          "hop request carries requester %0d", u_l1.transfers[index].requester));
  end
endtask

task automatic test_shadow_recover();
  /*verilator no_inline_task*/
  logic [63:0] walk[$];
  logic [63:0] batch[$];
  longint unsigned start_edge;
  int unsigned shadow;
  int unsigned uses;
  int unsigned serial;
  logic recovered;
  setup(CTRL_CORR_ONLY);
  train_list(200, 1'b0);
  check_training();
  drive_demand_low(1'b0, walk);
  stop_if_failed();
  snapshot_events();

  // batches of sixteen LOW candidates, each line then used by the core
  start_edge = edge_count;
  recovered = 1'b0;
  serial = 500;
  for (int b = 0; (b < 18) && !recovered; b++) begin
    batch.delete();
    for (int i = 0; i < 16; i++) begin
      trigger_list(2, list_region(serial));
      serial++;
      batch.push_back(list_nodes[1]);
      cycles(4);
    end
    cycles(40);
    recovered = issued_after(start_edge) != 0;
    event_delta(EV_SHADOW, shadow);
    if (!recovered) begin
      check(shadow == shadow_lone_inserts(16 * (b + 1)), $sformatf(
            "EV_SHADOW %0d after %0d LOW candidates, expected %0d",
            shadow,
            16 * (b + 1),
            shadow_lone_inserts(16 * (b + 1))
            ));
    end
    foreach (batch[i]) u_core.demand(hash_cpc(PC_FILLER), batch[i] + 8, DEMAND_MISS);
    u_core.drain();
    cycles(10);
  end
  event_delta(EV_SHADOW, shadow);
  event_delta(EV_SHADOW_USE, uses);
  $display("%s measured %0d shadow inserts and %0d shadow uses before the rise", test_name, shadow,
           uses);
  check(recovered, "the LOW requester did not rise after sixteen shadow inserts with uses");
  check(shadow == 16, $sformatf("rise after %0d shadow inserts, expected the sixteenth", shadow));
  check(uses >= 4, $sformatf("EV_SHADOW_USE %0d for fifteen used shadow lines", uses));
  foreach (u_l1.transfers[i]) begin
    if (!u_l1.transfers[i].cancel && (u_l1.transfers[i].accept_edge > start_edge)) begin
      check(u_l1.transfers[i].requester == REQ_CORR_DEMAND, $sformatf(
            "request of requester %0d after the rise", u_l1.transfers[i].requester));
    end
  end
endtask

// extractor back-pressure

// one demand beat a cycle, each of a fresh root line
task automatic gather_burst(input int unsigned count, output logic [PLINE_W-1:0] lines[$]);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  lines.delete();
  for (int unsigned i = 0; i < count; i++) begin
    trigger_gather(fresh_index(), expected);
    lines.push_back(expected);
  end
  cycles(2 * QUIET_CYCLES);
endtask

task automatic test_extractor_backpressure();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] lines[$];
  int unsigned start_full;
  int unsigned busy;
  int unsigned starts;
  int unsigned full;
  int unsigned issued;
  int position;
  int previous;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  snapshot_events();
  gather_burst(32, lines);
  event_delta(EV_START_FULL, start_full);
  event_delta(EV_TRIGGER_BUSY, busy);
  event_delta(EV_CHAIN_START, starts);
  event_delta(EV_QUEUE_FULL, full);
  issued = u_l1.issued_count();
  $display("%s measured %0d issued, %0d busy, %0d start-full of 32 beats", test_name, issued, busy,
           start_full);
  check(start_full == 0, $sformatf("EV_START_FULL %0d, a start of a taken line was lost", start_full
        ));
  check(issued + busy + full == 32, $sformatf(
        "%0d issued + %0d busy + %0d queue-full differs from 32 beats", issued, busy, full));
  check(starts == issued + full, $sformatf(
        "EV_CHAIN_START %0d for %0d issued and %0d queue-full", starts, issued, full));
  foreach (lines[i]) begin
    check(count_transfers(lines[i], 0) <= 1, $sformatf("line 0x%013h issued twice", lines[i]));
  end

  // starts leave in beat order
  previous = -1;
  foreach (u_l1.transfers[i]) begin
    position = -1;
    foreach (lines[j]) if ((position < 0) && (lines[j] == u_l1.transfers[i].pline)) position = j;
    check(position > previous, $sformatf(
          "request %0d is the target of beat %0d, after beat %0d", i, position, previous));
    if (position > previous) previous = position;
  end
endtask

// filter hash collisions

// a two-node list whose first node is given
task automatic link_list(input logic [63:0] head, input logic [63:0] first,
                         input logic [63:0] second);
  /*verilator no_inline_task*/
  u_l1.write_word({u_dtlb.physical_line(head), 6'd8}, first);
  u_l1.write_word({u_dtlb.physical_line(first), 6'd8}, second);
  u_l1.write_word({u_dtlb.physical_line(second), 6'd8}, 64'h0);
endtask

task automatic push_list_head(input logic [63:0] head);
  /*verilator no_inline_task*/
  u_l1.push_fill(u_l1.demand_beat(
                 u_dtlb.physical_line(head), 6'd8, hash_cpc(PC_LIST_NEXT), run_asid, run_priv), 0);
endtask

// flipping va bits 6 and 22 keeps the recent-line filter hash
function automatic logic [63:0] filter_twin(input logic [63:0] address);
  return address ^ 64'h0000_0000_0040_0040;
endfunction

task automatic test_hop_hash_collision();
  /*verilator no_inline_task*/
  logic [63:0] head_a;
  logic [63:0] head_b;
  logic [63:0] first_a;
  logic [63:0] first_b;
  logic [63:0] second_a;
  logic [63:0] second_b;
  longint unsigned start_edge;
  int unsigned duplicates;
  int index;
  setup(CTRL_CORR_ONLY);
  train_list(200, 1'b0);
  check_training();
  u_l1.auto_fill = 1'b0;
  head_a = list_region(1);
  first_a = head_a + 64'h1040;
  second_a = head_a + 64'h2080;
  head_b = list_region(2);
  first_b = filter_twin(first_a);
  second_b = head_b + 64'h2080;
  check(cpf_filter_hash(first_a[SV48_VA_W-1:LINE_OFF_W], '0) == cpf_filter_hash(
        first_b[SV48_VA_W-1:LINE_OFF_W], '0), "test setup: the two nodes do not share a hash");
  link_list(head_a, first_a, second_a);
  link_list(head_b, first_b, second_b);
  snapshot_events();

  // a's node is translated and waits at the port when b's node arrives with its hash
  u_l1.ready_mode = u_l1.READY_NEVER;
  push_list_head(head_a);
  cycles(30);
  push_list_head(head_b);
  cycles(QUIET_CYCLES);
  u_l1.ready_mode = u_l1.READY_ALWAYS;
  cycles(QUIET_CYCLES);
  event_delta(EV_DUP_QUEUE, duplicates);
  check(count_transfers(u_dtlb.physical_line(first_a), 0) == 1, "node of list a not requested once"
        );
  check(duplicates == 1, $sformatf("EV_DUP_QUEUE %0d for the node with a's hash", duplicates));
  stop_if_failed();

  // a's fill continues list a only
  start_edge = edge_count;
  u_l1.push_fill(u_l1.prefetch_beat(u_dtlb.physical_line(first_a), REQ_CORR_DEMAND), 0);
  expect_request(u_dtlb.physical_line(second_a), "hop of list a from its own line");
  cycles(QUIET_CYCLES / 2);
  check(find_transfer(u_dtlb.physical_line(second_b), start_edge) < 0,
        "fill of list a's node continued list b");

  // b's continuation waits on b's own line
  u_l1.push_fill(u_l1.merged_beat(
                 u_dtlb.physical_line(first_b), 6'd8, hash_cpc(PC_LIST_NEXT), run_asid, run_priv), 0);
  expect_request(u_dtlb.physical_line(second_b), "hop of list b from its own line");
  index = find_transfer(u_dtlb.physical_line(second_b), start_edge);
  if (index >= 0) begin
    check(u_l1.transfers[index].requester == REQ_CORR_HOP, $sformatf(
          "list b continued by requester %0d, not by its hop", u_l1.transfers[index].requester));
  end
endtask

// a gather request brings the line of a list node before the list's chain reaches it
task automatic issue_gather_line(input logic [63:0] address);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  trigger_gather((address - gather_base) >> 3, expected);
  check(expected == u_dtlb.physical_line(address), "test setup: gather target misplaced");
  expect_request(expected, "gather request of the sibling line");
endtask

task automatic hop_after_issued(input logic collide);
  /*verilator no_inline_task*/
  logic [63:0] head;
  logic [63:0] first;
  logic [63:0] second;
  logic [63:0] sibling;
  longint unsigned start_edge;
  int unsigned filtered;
  int index;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  train_list(200, 1'b0);
  check_training();
  u_l1.auto_fill = 1'b0;
  head = list_region(1);
  first = head + 64'h1040;
  second = head + 64'h2080;
  link_list(head, first, second);
  sibling = collide ? filter_twin(first) : first;

  // the sibling line has already issued and sits in the recent-line filter
  issue_gather_line(sibling & ~64'h3F);
  stop_if_failed();
  snapshot_events();
  start_edge = edge_count;
  push_list_head(head);
  cycles(QUIET_CYCLES);
  event_delta(EV_DUP_FILTER, filtered);
  check(filtered == 1, $sformatf("EV_DUP_FILTER %0d for the node behind its sibling", filtered));
  check(issued_after(start_edge) == 0, "node requested again after its sibling issued");

  // the other line's fill continues nothing
  if (collide) begin
    u_l1.push_fill(u_l1.prefetch_beat(u_dtlb.physical_line(sibling), REQ_CORR_DEMAND), 0);
    cycles(QUIET_CYCLES);
    check(issued_after(start_edge) == 0, "fill of the colliding line continued the walk");
  end

  // the node's own line carries the continuation
  u_l1.push_fill(u_l1.merged_beat(
                 u_dtlb.physical_line(first), 6'd8, hash_cpc(PC_LIST_NEXT), run_asid, run_priv), 0);
  expect_request(u_dtlb.physical_line(second), "hop from the node's own line");
  index = find_transfer(u_dtlb.physical_line(second), start_edge);
  if (index >= 0) begin
    check(u_l1.transfers[index].requester == REQ_CORR_HOP, $sformatf(
          "walk continued by requester %0d, not by the hop", u_l1.transfers[index].requester));
  end
endtask

task automatic test_hop_sibling_issued();
  /*verilator no_inline_task*/
  hop_after_issued(1'b0);
endtask

task automatic test_hop_filter_collision();
  /*verilator no_inline_task*/
  hop_after_issued(1'b1);
endtask

// hops on an entry whose demand triggers are late

task automatic test_hop_after_late();
  /*verilator no_inline_task*/
  logic [63:0] walk[$];
  logic [63:0] head;
  int unsigned late;
  int unsigned held;
  longint unsigned start_edge;
  setup(CTRL_CORR_ONLY);
  train_list(200, 1'b0);
  check_training();
  u_l1.auto_fill = 1'b0;

  // the walk's first node is issued and tracked
  trigger_list(6, list_region(1));
  walk = list_nodes;
  expect_request(u_dtlb.physical_line(walk[1]), "first node of the walk");
  stop_if_failed();
  snapshot_events();

  // three demand triggers of the entry arrive late
  for (int i = 0; i < 3; i++) begin
    head = list_region(10 + i);
    link_list(head, head + 64'h1040, head + 64'h2080);
    u_core.demand(hash_cpc(PC_FILLER), head + 64'h1048, DEMAND_MISS);
    u_core.drain();
    cycles(4);
    push_list_head(head);
    cycles(QUIET_CYCLES / 2);
  end
  event_delta(EV_LATE, late);
  check(late == 3, $sformatf("EV_LATE %0d for three late demand triggers", late));

  // a fourth demand trigger is held back
  start_edge = edge_count;
  trigger_list(2, list_region(20));
  cycles(QUIET_CYCLES / 2);
  event_delta(EV_LATE_HELD, held);
  check(held == 1, $sformatf("EV_LATE_HELD %0d for one trigger of a saturated entry", held));
  check(issued_after(start_edge) == 0, "demand trigger of a saturated entry issued");

  // the prefetch fill of the walk's node keeps hopping
  u_l1.auto_fill = 1'b1;
  u_l1.push_fill(u_l1.prefetch_beat(u_dtlb.physical_line(walk[1]), REQ_CORR_DEMAND), 0);
  for (int i = 2; i <= 5; i++) begin
    expect_request(u_dtlb.physical_line(walk[i]), $sformatf("hop to node %0d", i));
  end
  event_delta(EV_LATE_HELD, held);
  check(held == 1, $sformatf("EV_LATE_HELD %0d after the hops, hops must not read the counter", held
        ));
endtask

// held window write with a translated entry and responses in flight

task automatic test_dr2_window_second_entry();
  /*verilator no_inline_task*/
  logic [63:0] value;
  logic [PLINE_W-1:0] first_line;
  logic [PLINE_W-1:0] expected;
  logic [PLINE_W-1:0] outside[$];
  logic slverr;
  longint unsigned present_edge;
  longint unsigned due;
  int unsigned window_drops;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();

  // window 0 holds the pages below 0x100000, window 1 the pages from 0x100000 to 0x3FFFFF
  reg_write(reg_window(0, REG_WIN_LIMIT_LO), 32'h000F_FFFF);
  reg_write(reg_window(0, REG_WIN_LIMIT_HI), WIN_ENABLE);
  reg_write(reg_window(1, REG_WIN_BASE_LO), 32'h0010_0000);
  reg_write(reg_window(1, REG_WIN_LIMIT_LO), 32'h003F_FFFF);
  reg_write(reg_window(1, REG_WIN_LIMIT_HI), WIN_ENABLE);
  snapshot_events();

  // R1 in window 0 presented with ready low, R2 in window 1 translated behind it
  u_l1.ready_mode = u_l1.READY_NEVER;
  value = fresh_index();
  u_dtlb.map_page(gather_base + (value << 3), 44'h0_0000_1000);
  trigger_gather(value, first_line);
  wait_presented(first_line, REQUEST_TIMEOUT, present_edge);
  if (present_edge == 0) begin
    fail("R1 never presented");
    return;
  end
  value = fresh_index();
  u_dtlb.map_page(gather_base + (value << 3), 44'h0_0020_0000);
  trigger_gather(value, expected);
  outside.push_back(expected);
  cycles(20);

  // three more in window 1 whose responses are still in flight
  u_dtlb.response_delay = 6;
  for (int i = 0; i < 3; i++) begin
    value = fresh_index();
    u_dtlb.map_page(gather_base + (value << 3), 44'h0_0020_0001 + 44'(i));
    trigger_gather(value, expected);
    outside.push_back(expected);
  end
  while (u_dtlb.pending.size() == 0) @(posedge clk);
  fork
    u_apb.write(reg_window(1, REG_WIN_LIMIT_HI), 32'h0000_0000, slverr);
  join_none

  // R1 leaves as the first response arrives
  due = u_dtlb.pending_due[0];
  while (u_dtlb.edge_count + 2 < due) @(posedge clk);
  u_l1.ready_mode = u_l1.READY_ALWAYS;
  wait (!u_apb.busy);
  $display("%s measured write completion at edge %0d, first delayed response due at edge %0d",
           test_name, u_apb.complete_edge, due);
  u_dtlb.response_delay = 0;
  cycles(2 * QUIET_CYCLES);
  check(!slverr, "PSLVERR on the held window write");
  check(find_transfer(first_line, 0) >= 0, "R1 in window 0 did not leave");
  foreach (outside[i]) begin
    check(count_transfers(outside[i], 0) == 0, $sformatf(
          "request for line 0x%013h of the disabled window 1 issued", outside[i]));
  end
  event_delta(EV_WINDOW, window_drops);
  check(window_drops == 4, $sformatf("EV_WINDOW %0d for four requests of window 1", window_drops));
endtask

// dtlb fault of a friendly-producer chain

localparam int unsigned FRIENDLY_FAULTS = 3;
localparam int unsigned FRIENDLY_ISSUES = 2;

// a stride prefetch fill whose index word is value, for the friendly trigger it carries
task automatic friendly_fill(input logic [PLINE_W-1:0] stride_line, input logic [63:0] value,
                             output logic [PLINE_W-1:0] expected);
  /*verilator no_inline_task*/
  u_l1.write_word({stride_line, 6'd0}, value);
  u_l1.push_fill(u_l1.prefetch_beat(stride_line, REQ_STRIDE), 0);
  expected = u_dtlb.physical_line(gather_base + (value << 3));
endtask

task automatic test_friendly_fault_kept();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] stride_lines[$];
  logic [PLINE_W-1:0] expected;
  logic [63:0] value;
  int unsigned faults;
  int unsigned zero;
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
        (u_l1.transfers[i].level == LEVEL_L1) &&
        (stride_lines.size() < FRIENDLY_FAULTS + FRIENDLY_ISSUES)) begin
      stride_lines.push_back(u_l1.transfers[i].pline);
    end
  end
  if (stride_lines.size() < FRIENDLY_FAULTS + FRIENDLY_ISSUES) begin
    fail($sformatf(
         "test setup: %0d stride prefetches to carry friendly triggers, expected %0d",
         stride_lines.size(),
         FRIENDLY_FAULTS + FRIENDLY_ISSUES
         ));
    return;
  end
  snapshot_events();

  // three faults would take the new entry from conf_init to zero if they were verdicts
  for (int i = 0; i < FRIENDLY_FAULTS; i++) begin
    value = fresh_index();
    u_dtlb.set_status(gather_base + (value << 3), TLB_FAULT);
    friendly_fill(stride_lines[i], value, expected);
    cycles(QUIET_CYCLES / 2);
    check(find_transfer(expected, 0) < 0, $sformatf("friendly fault %0d: request issued", i));
  end
  event_delta(EV_TLB_FAULT, faults);
  check(faults == FRIENDLY_FAULTS, $sformatf(
        "EV_TLB_FAULT %0d for %0d friendly faults", faults, FRIENDLY_FAULTS));

  // later friendly fills still issue
  for (int i = FRIENDLY_FAULTS; i < FRIENDLY_FAULTS + FRIENDLY_ISSUES; i++) begin
    value = fresh_index();
    friendly_fill(stride_lines[i], value, expected);
    expect_request(expected, $sformatf("friendly fill %0d after the faults", i));
    index = find_transfer(expected, 0);
    if (index >= 0) begin
      check(u_l1.transfers[index].requester == REQ_CORR_FRIENDLY, $sformatf(
            "friendly request carries requester %0d", u_l1.transfers[index].requester));
    end
    cycles(QUIET_CYCLES / 2);
  end
  event_delta(EV_ZERO_CONFIDENCE, zero);
  check(zero == 0, $sformatf("EV_ZERO_CONFIDENCE %0d after friendly faults", zero));
  stop_if_failed();

  // the two issues saturate confidence at 3, and three demand-beat faults take it to zero
  snapshot_events();
  drive_to_zero("demand-beat DTLB faults", 1'b1);
  event_delta(EV_TLB_FAULT, faults);
  check(faults == 3, $sformatf("EV_TLB_FAULT %0d demand-beat faults to zero, expected 3", faults));
endtask
