// baseline engines at the ports

localparam logic [31:0] CTRL_ENABLE_ONLY = 32'h0000_0001;
localparam logic [31:0] CTRL_SPATIAL_ONLY = 32'h0000_0011;
localparam logic [31:0] CTRL_SPATIAL_ENGINE_ONLY = 32'h0000_0010;
localparam logic [63:0] SPATIAL_BASE = 64'h0000_0000_5000_0000;
localparam logic [63:0] PC_SPATIAL_TRIGGER = CODE_BASE + 64'h400;
localparam logic [63:0] PC_SPATIAL_OTHER = CODE_BASE + 64'h440;
localparam int unsigned SPATIAL_LINES[3] = '{3, 5, 7};

function automatic logic [63:0] spatial_region(input int unsigned index);
  return SPATIAL_BASE + 64'(index) * 64'h800;
endfunction

// one lane a cycle, so every access that needs an allocation gets one
task automatic spatial_access(input logic [63:0] address, input logic [63:0] pc,
                              input cpf_outcome_e outcome);
  /*verilator no_inline_task*/
  u_core.demand(hash_cpc(pc), address, outcome);
  cycles(3);
endtask

// region 0 triggers at line 0 and touches lines 3, 5 and 7, then 32 one-line generations
// pass every generation entry through eviction
task automatic spatial_learn();
  /*verilator no_inline_task*/
  spatial_access(spatial_region(0), PC_SPATIAL_TRIGGER, DEMAND_MISS);
  foreach (SPATIAL_LINES[i]) begin
    spatial_access(spatial_region(0) + 64'(SPATIAL_LINES[i]) * 64, PC_SPATIAL_TRIGGER, DEMAND_HIT);
  end
  for (int unsigned k = 1; k <= 32; k++) begin
    spatial_access(spatial_region(k) + 64, PC_SPATIAL_OTHER, DEMAND_MISS);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
endtask

// a trigger at line 0 of a fresh region, and the lines its pattern should bring
task automatic spatial_replay_check(input int unsigned region, input logic expect_issue,
                                    input string what);
  /*verilator no_inline_task*/
  longint unsigned start_edge;
  logic [PLINE_W-1:0] pline;
  int index;
  start_edge = edge_count;
  spatial_access(spatial_region(region), PC_SPATIAL_TRIGGER, DEMAND_MISS);
  u_core.drain();
  cycles(QUIET_CYCLES);
  if (!expect_issue) begin
    check(issued_after(start_edge) == 0, $sformatf(
          "%s: %0d requests", what, issued_after(start_edge)));
    return;
  end
  foreach (SPATIAL_LINES[i]) begin
    pline = u_dtlb.physical_line(spatial_region(region) + 64'(SPATIAL_LINES[i]) * 64);
    index = find_transfer(pline, start_edge);
    if (index < 0) begin
      fail($sformatf("%s: line %0d of the footprint not requested", what, SPATIAL_LINES[i]));
    end else begin
      check(u_l1.transfers[index].requester == REQ_SPATIAL, $sformatf(
            "%s: footprint line requested by requester %0d", what, u_l1.transfers[index].requester
            ));
    end
  end
  check(issued_after(start_edge) == 3, $sformatf(
        "%s: %0d requests for a footprint of three lines", what, issued_after(start_edge)));
endtask

task automatic test_spatial_replay();
  /*verilator no_inline_task*/
  setup(CTRL_SPATIAL_ONLY);
  u_l1.auto_fill = 1'b0;
  spatial_learn();
  check(u_l1.issued_count() == 0, $sformatf(
        "%0d requests while the footprint was learned", u_l1.issued_count()));
  spatial_replay_check(100, 1'b1, "replay in a fresh region");
endtask

task automatic test_spatial_disabled();
  /*verilator no_inline_task*/
  int unsigned disabled;
  setup(CTRL_SPATIAL_ONLY);
  u_l1.auto_fill = 1'b0;
  spatial_learn();
  snapshot_events();

  // engine enable clear, then block enable clear
  reg_write(REG_CTRL, CTRL_ENABLE_ONLY);
  spatial_replay_check(100, 1'b0, "spatial engine disabled");
  reg_write(REG_CTRL, CTRL_SPATIAL_ENGINE_ONLY);
  spatial_replay_check(101, 1'b0, "block disabled");
  event_delta(EV_DISABLED, disabled);
  check(disabled == 0, $sformatf("EV_DISABLED %0d, a disabled engine offered candidates", disabled
        ));

  // the pattern is still there once the engine is enabled again
  reg_write(REG_CTRL, CTRL_SPATIAL_ONLY);
  spatial_replay_check(102, 1'b1, "spatial engine enabled again");
endtask

// friendly-producer coverage against theta_cov

task automatic gather_loop(input int unsigned iterations);
  /*verilator no_inline_task*/
  set_gather_base(TARGET_BASE);
  commit(PC_GATHER_SETUP + 4, insn_lui(A1, INDEX_BASE[31:12]), INDEX_BASE, '0);
  commit(PC_GATHER_SETUP + 8, insn_lui(A6, 20'hFFFFF), 64'hFFFF_FFFF_FFFF_F000, '0);
  for (int unsigned i = 0; i < iterations; i++) begin
    gather_iteration(i, 64'($urandom_range(8191, 512)), 1'b0);
  end
  u_core.drain();
  cycles(2 * QUIET_CYCLES);
endtask

// the root has only prefetch hits and misses, too few misses to be a target
task automatic theta_case(input int unsigned hits, input int unsigned misses,
                          input logic expect_friendly, input string what);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  int unsigned edges;
  setup(CTRL_CORR_ONLY);
  reg_write(REG_THETA, (32'd200 << 16) | (32'd4 << 8) | 32'd4);
  reg_write(REG_EPOCH, (32'd15 << 16) | 32'(hits + misses + 8));
  for (int unsigned i = 0; i < hits; i++) begin
    u_core.demand(hash_cpc(PC_GATHER_ROOT), 64'h0000_0000_1000_0000 + 64'(i) * 64,
                  DEMAND_PREFETCH_HIT);
  end
  for (int unsigned i = 0; i < misses; i++) begin
    u_core.demand(hash_cpc(PC_GATHER_ROOT), 64'h0000_0000_1100_0000 + 64'(i) * 64, DEMAND_MISS);
  end
  for (int unsigned i = 0; i < 8; i++) begin
    u_core.demand(hash_cpc(PC_GATHER_TARGET), 64'h0000_0000_1200_0000 + 64'(i) * 64, DEMAND_MISS);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
  reg_write(REG_EPOCH, (32'd15 << 16) | 32'h0000_FFFF);
  gather_loop(100);
  read_event(EV_EDGE_WRITTEN, edges);
  $display("%s measured %0d edges with %0d prefetch hits and %0d misses", test_name, edges, hits,
           misses);
  if (expect_friendly) begin
    check(edges != 0, $sformatf("%s: root not taken as a friendly producer", what));
    stop_if_failed();
    trigger_gather(fresh_index(), expected);
    expect_request(expected, what);
  end else begin
    check(edges == 0, $sformatf("%s: %0d edges from a root below theta_cov", what, edges));
  end
endtask

// theta_cov 200: 5 of 7 is below, 6 of 7 above
task automatic test_theta_cov_edge();
  /*verilator no_inline_task*/
  theta_case(5, 2, 1'b0, "coverage 5/7 below theta_cov 200/256");
  theta_case(6, 1, 1'b1, "coverage 6/7 above theta_cov 200/256");
endtask

// accuracy class from l1 used feedback alone

task automatic test_accuracy_l1_used();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  logic [PLINE_W-1:0] batch[$];
  int unsigned used;
  int unsigned issued;
  int unsigned triggers;
  int unsigned late_before;
  int unsigned late_after;
  int index;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  read_event(EV_LATE, late_before);

  // one window of 256 issues, the l1 reports 70 of them used and the rest evicted unused. A
  // target line whose hash matches a demand access in the demand-line filter is dropped late,
  // so batches go on until 256 have issued.
  used = 0;
  issued = 0;
  triggers = 0;
  for (int b = 0; (b < 20) && (issued < 256); b++) begin
    batch.delete();
    for (int unsigned i = 0; (i < 16) && (issued + i < 256); i++) begin
      trigger_gather(fresh_index(), expected);
      batch.push_back(expected);
      triggers++;
      cycles(4);
    end
    cycles(40);
    foreach (batch[i]) begin
      if (find_transfer(batch[i], 0) < 0) continue;
      issued++;
      if (used < 70) begin
        feedback_queue[0].push_back(u_l1.feedback_event(batch[i], FEEDBACK_USED));
        used++;
      end else begin
        feedback_queue[0].push_back(u_l1.feedback_event(batch[i], FEEDBACK_UNUSED_EVICT));
      end
    end
    cycles(20);
  end
  cycles(QUIET_CYCLES);
  read_event(EV_LATE, late_after);
  check(u_l1.issued_count() == 256, $sformatf("%0d requests for 256 issues", u_l1.issued_count()));
  check(
      late_after - late_before == triggers - 256, $sformatf(
      "EV_LATE %0d for %0d triggers that gave no request", late_after - late_before, triggers - 256
      ));
  stop_if_failed();

  // 70 of 256 is MID: demoted to l2 at pressure 2, l1 again at pressure 0
  mem_cpf_pressure_s0 = 2'd2;
  cycles(4);
  trigger_gather(fresh_index(), expected);
  expect_request(expected, "MID requester at pressure 2");
  index = find_transfer(expected, 0);
  if (index >= 0) begin
    check(u_l1.transfers[index].level == LEVEL_L2,
          "request of a MID requester at pressure 2 not demoted");
  end
  mem_cpf_pressure_s0 = 2'd0;
  cycles(4);
  trigger_gather(fresh_index(), expected);
  expect_request(expected, "MID requester at pressure 0");
  index = find_transfer(expected, 0);
  if (index >= 0) begin
    check(u_l1.transfers[index].level == LEVEL_L1,
          "request of a MID requester at pressure 0 demoted");
  end
endtask

// queue duplicate checks

task automatic test_tracker_alloc_overlap();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] lines[$];
  int unsigned duplicates;
  setup(CTRL_CORR_ONLY);
  train_list(200, 1'b0);
  check_training();
  u_l1.auto_fill = 1'b0;
  snapshot_events();

  // responses of one list's node arrive while the previous node allocates the tracker
  for (int gap = 1; gap <= 4; gap++) begin
    for (int i = 0; i < 3; i++) begin
      trigger_list(2, list_region(10 * gap + i));
      lines.push_back(u_dtlb.physical_line(list_nodes[1]));
      cycles(gap);
    end
    cycles(QUIET_CYCLES / 2);
  end
  cycles(QUIET_CYCLES);
  foreach (lines[i]) begin
    check(count_transfers(lines[i], 0) == 1, $sformatf(
          "node line 0x%013h requested %0d times", lines[i], count_transfers(lines[i], 0)));
  end
  event_delta(EV_DUP_QUEUE, duplicates);
  check(duplicates == 0, $sformatf("EV_DUP_QUEUE %0d for twelve distinct lines", duplicates));
endtask

task automatic test_tracker_dup_dead_response();
  /*verilator no_inline_task*/
  logic [63:0] node;
  logic [63:0] alias_page;
  logic [63:0] address;
  logic [PLINE_W-1:0] expected;
  int unsigned duplicates;
  int unsigned late;
  longint unsigned start_edge;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  train_list(200, 1'b0);
  check_training();
  u_l1.auto_fill = 1'b0;

  // a live tracker entry holds the list node's line
  trigger_list(2, list_region(1));
  node = list_nodes[1];
  expect_request(u_dtlb.physical_line(node), "list node");
  stop_if_failed();
  snapshot_events();

  // a gather target on another virtual page of the same physical line is a duplicate
  alias_page = TARGET_BASE + 64'h0080_0000;
  address = alias_page + (node & 64'hFC0);
  u_dtlb.map_page(address, u_dtlb.translate(node[SV48_VA_W-1:PAGE_OFF_W]));
  start_edge = edge_count;
  trigger_gather((address - gather_base) >> 3, expected);
  cycles(QUIET_CYCLES / 2);
  check(expected == u_dtlb.physical_line(node), "test setup: alias line misplaced");
  check(issued_after(start_edge) == 0, "tracked line requested again");
  event_delta(EV_DUP_QUEUE, duplicates);
  check(duplicates == 1, $sformatf("EV_DUP_QUEUE %0d for a line held by the tracker", duplicates));
  stop_if_failed();
  snapshot_events();

  // a late entry's discarded response meets the same tracker line and counts nothing more
  address = alias_page + 64'h0001_0000 + (node & 64'hFC0);
  u_dtlb.map_page(address, u_dtlb.translate(node[SV48_VA_W-1:PAGE_OFF_W]));
  u_core.demand(hash_cpc(PC_FILLER), address, DEMAND_MISS);
  u_core.drain();
  cycles(4);
  trigger_gather((address - gather_base) >> 3, expected);
  cycles(QUIET_CYCLES / 2);
  event_delta(EV_LATE, late);
  event_delta(EV_DUP_QUEUE, duplicates);
  check(late == 1, $sformatf("EV_LATE %0d for the late entry", late));
  check(duplicates == 0, $sformatf("EV_DUP_QUEUE %0d for a discarded response", duplicates));
endtask

// extractor tracker lookups and line buffers

function automatic logic line_listed(input logic [PLINE_W-1:0] pline,
                                     input logic [PLINE_W-1:0] lines[$]);
  foreach (lines[i]) if (lines[i] == pline) return 1'b1;
  return 1'b0;
endfunction

task automatic test_tracker_miss_held();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  logic [PLINE_W-1:0] lines[$];
  logic [PLINE_W-1:0] hops[$];
  logic [PLINE_W-1:0] tracked[$];
  logic [PLINE_W-1:0] untracked;
  int unsigned table_misses;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  train_list(200, 1'b0);
  check_training();
  u_l1.auto_fill = 1'b0;

  // six tracked list nodes
  for (int i = 0; i < 6; i++) begin
    trigger_list(2, list_region(1 + i));
    tracked.push_back(u_dtlb.physical_line(list_nodes[1]));
    hops.push_back(u_dtlb.physical_line(list_nodes[2]));
    cycles(8);
  end
  cycles(QUIET_CYCLES);
  foreach (tracked[i]) lines.push_back(tracked[i]);
  snapshot_events();

  // demand beats back to back hold starts, then tracker hits and misses arrive between them
  for (int i = 0; i < 24; i++) begin
    trigger_gather(fresh_index(), expected);
    lines.push_back(expected);
  end
  for (int i = 0; i < 6; i++) begin
    u_l1.push_fill(u_l1.prefetch_beat(tracked[i], REQ_CORR_DEMAND), 0);
    untracked = u_dtlb.physical_line(TABLE_BASE + 64'h0100_0000 + 64'(i) * 64);
    u_l1.write_word({untracked, 6'd0}, 64'h0000_0000_0000_0040 * 64'(i + 1));
    u_l1.push_fill(u_l1.prefetch_beat(untracked, REQ_STRIDE), 0);
    trigger_gather(fresh_index(), expected);
    lines.push_back(expected);
  end
  cycles(2 * QUIET_CYCLES);
  foreach (hops[i]) lines.push_back(hops[i]);
  foreach (u_l1.transfers[i]) begin
    check(line_listed(u_l1.transfers[i].pline, lines), $sformatf(
          "request for line 0x%013h that no beat computes", u_l1.transfers[i].pline));
  end
  foreach (hops[i]) begin
    check(count_transfers(hops[i], 0) <= 1, $sformatf(
          "hop line 0x%013h requested %0d times", hops[i], count_transfers(hops[i], 0)));
  end
  event_delta(EV_TABLE_MISS, table_misses);
  check(table_misses == 0, $sformatf("EV_TABLE_MISS %0d, a tracker miss started work", table_misses
        ));
endtask

// two friendly-producer lines are the first fills after reset, so both line buffers hold
// waiting starts at once, and every start of the older line must leave first
task automatic test_line_buffer_order();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] stride_lines[$];
  logic [PLINE_W-1:0] targets[2][$];
  logic [63:0] value;
  int first_b;
  int last_a;
  int position;
  setup(CTRL_CORR_STRIDE);
  train_gather(TARGET_BASE, 300, 1'b1, 1'b0);
  check_training();

  // root loads over all eight words, so every word qualifies
  for (int unsigned round = 0; round < 32; round++) begin
    for (int unsigned word = 0; word < WORDS_PER_LINE; word++) begin
      commit(PC_GATHER_ROOT, insn_ld(A0, A1, 0), 64'h200,
             INDEX_BASE + 64'h0300_0000 + 64'(round) * 64 + 64'(word) * 8);
    end
  end
  u_core.drain();
  cycles(QUIET_CYCLES);

  // stride misses of the root bring prefetches that carry its friendly trigger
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
    fail($sformatf("%0d stride prefetches to carry the friendly trigger", stride_lines.size()));
    return;
  end

  // the two fills on consecutive cycles, eight words each
  for (int index = 0; index < 2; index++) begin
    for (int unsigned word = 0; word < WORDS_PER_LINE; word++) begin
      value = fresh_index();
      u_l1.write_word({stride_lines[index], 6'(8 * word)}, value);
      targets[index].push_back(u_dtlb.physical_line(gather_base + (value << 3)));
    end
  end
  u_l1.push_fill(u_l1.prefetch_beat(stride_lines[0], REQ_STRIDE), 0);
  u_l1.push_fill(u_l1.prefetch_beat(stride_lines[1], REQ_STRIDE), 0);
  cycles(2 * QUIET_CYCLES);

  first_b = -1;
  last_a  = -1;
  foreach (u_l1.transfers[i]) begin
    position = i;
    if (line_listed(u_l1.transfers[i].pline, targets[0])) last_a = position;
    if (line_listed(u_l1.transfers[i].pline, targets[1]) && (first_b < 0)) first_b = position;
  end
  $display("%s measured last request of the first line at %0d, first of the second at %0d",
           test_name, last_a, first_b);
  check((last_a >= 0) && (first_b >= 0), "no friendly-producer request from one of the two fills");
  check(last_a < first_b, "a start of the second line left before the first line's starts");
endtask

localparam logic [63:0] PC_DEGREE_STRIDE_LOAD = CODE_BASE + 64'h608;
localparam logic [63:0] PC_DEGREE_STREAM_LOAD = CODE_BASE + 64'h60C;
localparam logic [63:0] DEGREE_BASE = 64'h0000_0000_5D00_0000;
localparam logic [31:0] CTRL_STRIDE_STREAM = 32'h0000_000D;
localparam logic [31:0] BASELINE_DEGREES_ZERO = 32'h0000_40C0;
localparam logic [31:0] BASELINE_RESET = 32'h0000_42C2;
localparam int unsigned DEGREE_RUN_LENGTH = 16;
localparam int unsigned DEGREE_STRIDE = 128;

function automatic int count_requester(input cpf_requester_e requester,
                                       input longint unsigned after_edge);
  int count;
  count = 0;
  foreach (u_l1.transfers[i]) begin
    if (!u_l1.transfers[i].cancel && (u_l1.transfers[i].requester == requester) &&
        (u_l1.transfers[i].accept_edge > after_edge)) begin
      count++;
    end
  end
  return count;
endfunction

// a 128-byte stride on one page, and on another page an ascending walk with
// steps of one and two lines, which the stream engine follows and no stride fits
task automatic drive_degree_pages(input logic [63:0] stride_page, input logic [63:0] stream_page);
  /*verilator no_inline_task*/
  int unsigned line;
  line = 0;
  for (int unsigned access = 0; access < DEGREE_RUN_LENGTH; access++) begin
    u_core.demand(hash_cpc(PC_DEGREE_STRIDE_LOAD), stride_page + 64'(access * DEGREE_STRIDE),
                  DEMAND_MISS);
    cycles(2);
    u_core.demand(hash_cpc(PC_DEGREE_STREAM_LOAD), stream_page + 64'(line * 64), DEMAND_MISS);
    line += (access % 2 == 0) ? 1 : 2;
    cycles(2);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
endtask

// With both degrees at 0 the stride and stream engines train but offer
// nothing, and once the degrees are written back they issue again.
task automatic test_baseline_degree_zero();
  /*verilator no_inline_task*/
  longint unsigned start_edge;
  int stride_issued;
  int stream_issued;
  setup(CTRL_STRIDE_STREAM);
  reg_write(REG_BASELINE, BASELINE_DEGREES_ZERO);
  start_edge = edge_count;
  drive_degree_pages(DEGREE_BASE, DEGREE_BASE + 64'h1_0000);
  stride_issued = count_requester(REQ_STRIDE, start_edge);
  stream_issued = count_requester(REQ_STREAM, start_edge);
  $display("%s measured %0d stride and %0d stream requests at degree 0", test_name, stride_issued,
           stream_issued);
  check(stride_issued == 0, $sformatf("%0d stride requests at stride_degree 0", stride_issued));
  check(stream_issued == 0, $sformatf("%0d stream requests at stream_degree 0", stream_issued));

  reg_write(REG_BASELINE, BASELINE_RESET);
  start_edge = edge_count;
  drive_degree_pages(DEGREE_BASE + 64'h2_0000, DEGREE_BASE + 64'h3_0000);
  stride_issued = count_requester(REQ_STRIDE, start_edge);
  stream_issued = count_requester(REQ_STREAM, start_edge);
  $display("%s measured %0d stride and %0d stream requests at degree 2", test_name, stride_issued,
           stream_issued);
  check(stride_issued > 0, "no stride request after stride_degree was written back to 2");
  check(stream_issued > 0, "no stream request after stream_degree was written back to 2");
endtask

// stride trigger one edge ahead of a context event

localparam logic [31:0] CTRL_STRIDE_ENGINE = 32'h0000_0005;
localparam logic [63:0] PC_STRIDE_STALE = CODE_BASE + 64'h540;
localparam logic [63:0] STRIDE_STALE_BASE = 64'h0000_0000_5a00_0000;

// one record per lane, so the record order below gives the edges
task automatic stride_stale_train(inout logic [63:0] address);
  /*verilator no_inline_task*/
  for (int i = 0; i < 6; i++) begin
    u_core.demand(hash_cpc(PC_STRIDE_STALE), address, DEMAND_MISS);
    address += 64;
    cycles(2);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
endtask

// a trigger sampled with the first filler, and the event or privilege in the second one
task automatic stride_stale_case(inout logic [63:0] address, input cpf_rec_kind_e kind,
                                 input logic [PRIV_W-1:0] next_priv, input logic same_edge,
                                 input string what);
  /*verilator no_inline_task*/
  longint unsigned start_edge;
  int unsigned flushed;
  int unsigned issued;
  snapshot_events();
  start_edge = edge_count;
  if (same_edge) begin
    u_core.set_context(run_asid, next_priv);
    commit_filler(1);
    u_core.demand(hash_cpc(PC_STRIDE_STALE), address, DEMAND_MISS);
  end else begin
    commit_filler(1);
    u_core.demand(hash_cpc(PC_STRIDE_STALE), address, DEMAND_MISS);
    if (kind == REC_INSN) begin
      u_core.set_context(run_asid, next_priv);
      commit_filler(1);
    end else begin
      u_core.event_record(kind, run_asid, next_priv);
    end
  end
  run_priv = next_priv;
  address += 64;
  u_core.drain();
  cycles(QUIET_CYCLES);
  issued = 0;
  for (int i = 0; i < u_l1.transfers.size(); i++) begin
    if (!u_l1.transfers[i].cancel && (u_l1.transfers[i].accept_edge > start_edge) &&
        (u_l1.transfers[i].requester == REQ_STRIDE)) begin
      issued++;
    end
  end
  event_delta(EV_FLUSHED, flushed);
  $display("%s measured %s: %0d stride requests, EV_FLUSHED %0d", test_name, what, issued, flushed);
  if (same_edge) begin
    check(issued != 0, $sformatf("%s: no stride request", what));
    check(flushed == 0, $sformatf("%s: EV_FLUSHED %0d", what, flushed));
  end else begin
    check(issued == 0, $sformatf("%s: %0d stride requests of the old context", what, issued));
    check(flushed == 1, $sformatf("%s: EV_FLUSHED %0d for one dropped trigger", what, flushed));
  end
endtask

task automatic test_stride_stale_trigger();
  /*verilator no_inline_task*/
  logic [63:0] address;
  setup(CTRL_STRIDE_ENGINE);
  u_l1.auto_fill = 1'b0;
  u_core.lanes_per_cycle = 1;
  address = STRIDE_STALE_BASE;
  stride_stale_train(address);
  check(issued_after(0) != 0, "stride training issued no request");
  stop_if_failed();

  stride_stale_case(address, REC_INSN, PRIV_S, 1'b0, "privilege change one edge after");
  stride_stale_case(address, REC_INSN, PRIV_U, 1'b1, "privilege change at the same edge");
  stride_stale_case(address, REC_FLUSH, PRIV_U, 1'b0, "flush one edge after");
  stride_stale_case(address, REC_INSN, PRIV_S, 1'b1, "privilege change at the same edge again");
endtask
