// stride usefulness cases

localparam logic [63:0] PC_BUFFER_LOAD = CODE_BASE + 64'h900;
localparam logic [63:0] PC_LONG_STREAM_LOAD = CODE_BASE + 64'h904;
localparam logic [63:0] PC_CHURN_LOAD = CODE_BASE + 64'h908;
localparam logic [63:0] PC_BREAK_LOAD = CODE_BASE + 64'h90C;
localparam logic [63:0] PC_ZERO_DISTANCE_LOAD = CODE_BASE + 64'h910;
localparam logic [63:0] PC_ALIAS_STREAM_LOAD = CODE_BASE + 64'h914;
localparam logic [63:0] PC_ALIAS_OUTLIER_LOAD = PC_ALIAS_STREAM_LOAD ^ 64'h1004;
localparam logic [63:0] PC_USELESS_LOAD = CODE_BASE + 64'h918;
localparam logic [63:0] PC_KEPT_STREAM_LOAD = CODE_BASE + 64'h91C;
localparam logic [63:0] PC_RETURN_LOAD = CODE_BASE + 64'h920;
localparam logic [63:0] PC_PINNED_PROBE_LOAD = CODE_BASE + 64'h924;
localparam logic [63:0] PC_ALTERNATE_USED_LOAD = CODE_BASE + 64'h928;
localparam logic [63:0] PC_ALTERNATE_UNUSED_LOAD = CODE_BASE + 64'h944;
localparam logic [63:0] PC_CHURN_OTHER = CODE_BASE + 64'hA00;
localparam logic [63:0] BUFFER_BASE = 64'h0000_0000_7800_0000;
localparam logic [63:0] LONG_STREAM_BASE = 64'h0000_0000_7900_0000;
localparam logic [63:0] CHURN_BASE = 64'h0000_0000_7A00_0000;
localparam logic [63:0] CHURN_OTHER_BASE = 64'h0000_0000_7B00_0000;
localparam logic [63:0] BREAK_BASE = 64'h0000_0000_7C00_0000;
localparam logic [63:0] ZERO_DISTANCE_BASE = 64'h0000_0000_7D00_0000;
localparam logic [63:0] ALIAS_STREAM_BASE = 64'h0000_0000_7E00_0000;
localparam logic [63:0] ALIAS_OUTLIER_ADDRESS = 64'h0000_0000_7F00_0040;
localparam logic [63:0] USELESS_BASE = 64'h0000_0000_7880_0000;
localparam logic [63:0] KEPT_STREAM_BASE = 64'h0000_0000_7884_0000;
localparam logic [63:0] RETURN_BASE = 64'h0000_0000_7A80_0000;
localparam logic [63:0] PINNED_PROBE_BASE = 64'h0000_0000_7B80_0000;
localparam logic [63:0] ALTERNATE_USED_BASE = 64'h0000_0000_7C80_0000;
localparam logic [63:0] ALTERNATE_UNUSED_BASE = 64'h0000_0000_7C90_0000;
localparam logic [63:0] RUN_PAGE_STEP = 64'h1_0000;
localparam int unsigned BUFFER_LINES = 16;
localparam int unsigned BUFFERS = 20;
localparam int unsigned LONG_STREAM_LINES = 40;
localparam int unsigned CHURN_RUNS = 8;
localparam int unsigned CHURN_RUN_LENGTH = 6;
localparam int unsigned CHURN_OTHERS = 16;
localparam int unsigned USEFUL_RUN_STRIDE = 128;
localparam int unsigned ZERO_DISTANCE_RUN = 80;
localparam int unsigned ZERO_DISTANCE_RUN_LENGTH = 6;
localparam int unsigned ALIAS_STREAM_LINES = 64;
localparam int unsigned ALIAS_OUTLIER_PERIOD = 10;
localparam int unsigned ALIAS_CHECK_FIRST = 30;
localparam int unsigned TWO_LOADS_ROUNDS = 200;
localparam int unsigned USELESS_PER_ROUND = 4;
localparam int unsigned KEPT_STREAM_CHECK_FIRST = 100;
localparam int unsigned LOAD_USE_RESET = 8;
localparam int unsigned PROBE_PERIOD = 64;
localparam int unsigned RETURN_RUNS = 7;
localparam int unsigned RETURN_RUN_LENGTH = 10;
localparam int unsigned RETURN_SILENT_RUN = 1;
localparam int unsigned RETURN_STREAM_LINES = 120;
localparam int unsigned RETURN_PROBE_ACCESS = 14;
localparam int unsigned RETURN_CHECK_FIRST = 86;
localparam int unsigned PINNED_PROBE_ACCESSES = 138;
localparam int unsigned PINNED_PROBE_SPACING = 24;
localparam int unsigned PINNED_PROBE_LAST_ISSUE = 9;
localparam int unsigned PINNED_PROBE_FIRST = 73;
localparam int unsigned PINNED_PROBE_SILENCED = 126;
localparam int unsigned ALTERNATE_USED_STRIDE = 64;
localparam int unsigned ALTERNATE_UNUSED_STRIDE = 192;
localparam int unsigned ALTERNATE_DEGREE = 4;
localparam int unsigned ALTERNATE_DISTANCE = 1;
localparam int unsigned ALTERNATE_SPACING = 24;
localparam int unsigned ALTERNATE_SETTLE = 16;
localparam int unsigned ALTERNATE_USE_DELAY = 20;
localparam int unsigned ALTERNATE_FIRST_TRIGGER = 3;
localparam int unsigned ALTERNATE_ISSUE_ROUNDS = 16;
localparam int unsigned ALTERNATE_ROUNDS = 200;
localparam int unsigned ALTERNATE_SILENCED = 260;
localparam string ALTERNATE_USED_PROBES = "64";
localparam string ALTERNATE_UNUSED_PROBES = "64 128 192";
localparam int unsigned ALTERNATE_DETAIL_LINES = 8;
localparam int unsigned LOAD_USE_MAX = 63;
localparam int unsigned LOAD_PROBE_TURN = 63;
localparam logic [31:0] BASELINE_STRIDE_DISTANCE_ZERO = 32'h0000_4202;
localparam logic [31:0] BASELINE_ALTERNATE = 32'h0000_0014;
localparam logic [31:0] ARBITER_ALL_HIGH = 32'h0000_0057;
localparam logic [31:0] CTRL_STRIDE_PAGE_CROSS = 32'h0000_0105;

function automatic int stride_requests_in_page(input logic [63:0] page_address,
                                               input longint unsigned after_edge);
  logic [PLINE_W-1:0] first_line;
  int count;
  first_line = u_dtlb.physical_line({page_address[63:PAGE_OFF_W], PAGE_OFF_W'(0)});
  count = 0;
  foreach (u_l1.transfers[i]) begin
    if (!u_l1.transfers[i].cancel && (u_l1.transfers[i].requester == REQ_STRIDE) &&
        (u_l1.transfers[i].accept_edge > after_edge) &&
        (u_l1.transfers[i].pline[PLINE_W-1:PAGE_OFF_W-LINE_OFF_W] ==
         first_line[PLINE_W-1:PAGE_OFF_W-LINE_OFF_W])) begin
      count++;
    end
  end
  return count;
endfunction

function automatic logic stride_request_seen(input logic [63:0] address,
                                             input longint unsigned after_edge);
  logic [PLINE_W-1:0] pline;
  pline = u_dtlb.physical_line(address);
  foreach (u_l1.transfers[i]) begin
    if (!u_l1.transfers[i].cancel && (u_l1.transfers[i].requester == REQ_STRIDE) &&
        (u_l1.transfers[i].pline == pline) && (u_l1.transfers[i].accept_edge > after_edge)) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic logic [LOAD_ID_W-1:0] load_id_of(input logic [63:0] pc);
  logic [CPC_W-1:0] cpc;
  cpc = hash_cpc(pc);
  return cpc[LOAD_ID_W-1:0];
endfunction

function automatic logic stride_load_request_seen(input logic [63:0] address,
                                                  input logic [LOAD_ID_W-1:0] load_id,
                                                  input longint unsigned after_edge);
  logic [PLINE_W-1:0] pline;
  pline = u_dtlb.physical_line(address);
  foreach (u_l1.transfers[i]) begin
    if (!u_l1.transfers[i].cancel && (u_l1.transfers[i].requester == REQ_STRIDE) &&
        (u_l1.transfers[i].load_id == load_id) && (u_l1.transfers[i].pline == pline) &&
        (u_l1.transfers[i].accept_edge > after_edge)) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Stride lines of one load seen since the last call are reported evicted
// unused, which must not change its counter.
task automatic report_unused(input logic [LOAD_ID_W-1:0] load_id, inout int seen,
                             inout int unsigned issued);
  /*verilator no_inline_task*/
  while (seen < u_l1.transfers.size()) begin
    if (!u_l1.transfers[seen].cancel && (u_l1.transfers[seen].requester == REQ_STRIDE) &&
        (u_l1.transfers[seen].load_id == load_id)) begin
      feedback_queue[0].push_back(u_l1.feedback_event(
                                  u_l1.transfers[seen].pline, FEEDBACK_UNUSED_EVICT));
      issued++;
    end
    seen++;
  end
endtask

// A stream access reports its line used when a stride request brought it.
task automatic stream_access(input logic [63:0] pc, input logic [63:0] address,
                             input longint unsigned after_edge, inout int unsigned used);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] pline;
  pline = u_dtlb.physical_line(address);
  if (stride_load_request_seen(address, load_id_of(pc), after_edge)) begin
    u_core.demand(hash_cpc(pc), address, DEMAND_PREFETCH_HIT);
    feedback_queue[0].push_back(u_l1.feedback_event(pline, FEEDBACK_USED));
    used++;
  end else begin
    u_core.demand(hash_cpc(pc), address, DEMAND_MISS);
  end
endtask

// Every new stride request is reported used when its line lies in the
// demanded range of the buffer, and evicted unused otherwise.
task automatic stride_feedback(input logic [63:0] first, input logic [63:0] last, inout int seen,
                               inout int unsigned issued, inout int unsigned used);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] first_line;
  logic [PLINE_W-1:0] last_line;
  logic in_range;
  first_line = u_dtlb.physical_line(first);
  last_line  = u_dtlb.physical_line(last);
  while (seen < u_l1.transfers.size()) begin
    if (!u_l1.transfers[seen].cancel && (u_l1.transfers[seen].requester == REQ_STRIDE)) begin
      in_range = (u_l1.transfers[seen].pline >= first_line) &&
          (u_l1.transfers[seen].pline <= last_line);
      feedback_queue[0].push_back(
          u_l1.feedback_event(
          u_l1.transfers[seen].pline, in_range ? FEEDBACK_USED : FEEDBACK_UNUSED_EVICT));
      issued++;
      if (in_range) used++;
    end
    seen++;
  end
  cycles(20);
endtask

// A load that reads 1 KB buffers at scattered addresses, one line an access,
// passes one test and breaks one in every buffer, so its usefulness never
// falls although only 3 of the 16 lines it requests a buffer are used. That
// must not take the stride requester to LOW, so a long stream of another load
// is still requested at L1 afterwards.
task automatic test_stride_buffer_runs();
  /*verilator no_inline_task*/
  logic [63:0] buffer;
  logic [63:0] stream;
  longint unsigned stream_edge;
  int seen;
  int unsigned issued;
  int unsigned used;
  int requested;
  setup(CTRL_STRIDE_ONLY);
  u_l1.auto_fill = 1'b0;
  seen = 0;
  issued = 0;
  used = 0;

  for (int unsigned b = 0; b < BUFFERS; b++) begin
    buffer = BUFFER_BASE + 64'(b) * RUN_PAGE_STEP;
    for (int unsigned line = 0; line < BUFFER_LINES; line++) begin
      u_core.demand(hash_cpc(PC_BUFFER_LOAD), buffer + 64'(line * 64), DEMAND_MISS);
      cycles(2);
    end
    u_core.drain();
    cycles(40);
    stride_feedback(buffer, buffer + 64'((BUFFER_LINES - 1) * 64), seen, issued, used);
  end
  $display("%s measured %0d stride requests of the buffer load, %0d reported used", test_name,
           issued, used);

  // the long stream of another load
  stream_edge = edge_count;
  stream = LONG_STREAM_BASE;
  for (int unsigned line = 0; line < LONG_STREAM_LINES; line++) begin
    u_core.demand(hash_cpc(PC_LONG_STREAM_LOAD), stream + 64'(line * 64), DEMAND_MISS);
    cycles(2);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);

  requested = stride_requests_in_page(LONG_STREAM_BASE, stream_edge);
  $display("%s measured %0d stride requests of the long stream", test_name, requested);
  check(requested != 0, "no stride request of the long stream after the buffer load");
endtask

// A load of short runs whose entry is replaced between runs by 16 other
// loads must still fall silent from its third run, as it would with the
// entry kept.
task automatic test_stride_useless_reallocated();
  /*verilator no_inline_task*/
  logic [63:0] run_base;
  longint unsigned start_edge;
  int issued;
  setup(CTRL_STRIDE_ONLY);
  start_edge = edge_count;

  for (int unsigned run = 0; run < CHURN_RUNS; run++) begin
    run_base = CHURN_BASE + 64'(run) * RUN_PAGE_STEP;
    for (int unsigned access = 0; access < CHURN_RUN_LENGTH; access ++) begin
      u_core.demand(hash_cpc(PC_CHURN_LOAD), run_base + 64'(access * USEFUL_RUN_STRIDE),
                    DEMAND_MISS);
      cycles(2);
    end
    for (int unsigned other = 0; other < CHURN_OTHERS; other++) begin
      u_core.demand(hash_cpc(PC_CHURN_OTHER + 64'(4 * other)),
                    CHURN_OTHER_BASE + 64'(run) * RUN_PAGE_STEP + 64'(other * 256), DEMAND_MISS);
      cycles(2);
    end
  end
  u_core.drain();
  cycles(QUIET_CYCLES);

  for (int unsigned run = 2; run < CHURN_RUNS; run++) begin
    issued = stride_requests_in_page(CHURN_BASE + 64'(run) * RUN_PAGE_STEP, start_edge);
    $display("%s measured %0d stride requests in run %0d", test_name, issued, run);
    check(issued == 0, $sformatf(
          "run %0d: %0d stride requests from a reallocated entry of no use", run, issued));
  end
endtask

// Two breaks in a row, with a test open only at the first, cost one step of
// usefulness, so an entry at 2 still triggers on the next run.
task automatic test_stride_two_breaks();
  /*verilator no_inline_task*/
  logic [63:0] run_base;
  longint unsigned start_edge;
  setup(CTRL_STRIDE_ONLY);

  // learn the stride and open a test at the fourth access
  for (int unsigned access = 0; access < 6; access ++) begin
    u_core.demand(hash_cpc(PC_BREAK_LOAD), BREAK_BASE + 64'(access * USEFUL_RUN_STRIDE),
                  DEMAND_MISS);
    cycles(2);
  end

  // an outlier ends the open test, then the next run starts with no test open
  u_core.demand(hash_cpc(PC_BREAK_LOAD), BREAK_BASE + 64'h8_0000 + 64'h7C0, DEMAND_MISS);
  cycles(2);
  u_core.drain();
  cycles(QUIET_CYCLES);
  start_edge = edge_count;
  run_base   = BREAK_BASE + RUN_PAGE_STEP;
  for (int unsigned access = 0; access < 6; access ++) begin
    u_core.demand(hash_cpc(PC_BREAK_LOAD), run_base + 64'(access * USEFUL_RUN_STRIDE), DEMAND_MISS);
    cycles(2);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);

  // usefulness 1: the second to sixth access trigger at distance 12
  for (int unsigned access = 1; access < 6; access ++) begin
    for (int unsigned k = 0; k < 2; k++) begin
      check(stride_request_seen(run_base + 64'((access + 12 + k) * USEFUL_RUN_STRIDE), start_edge),
            $sformatf("no stride request for access %0d, candidate %0d, after two breaks", access, k
            ));
    end
  end
endtask

// An entry silenced at stride_distance 12 must trigger again on a long
// regular run once software sets stride_distance to 0. The short runs are
// judged from the accept edges seen at the request port: a trigger sampled at
// edge t reads 8 less every request of the load accepted at edge t or before,
// held at 0. The long run starts at counter 0, so its trigger at access i is
// silenced until the probe count reaches 63, and the probe is access 64 less
// the silenced triggers of the short runs. The load returns at the first
// later access that uses a line of its own requests, whose used event is
// sampled at the access's own edge and so is seen by that access's trigger.
task automatic test_stride_distance_zero();
  /*verilator no_inline_task*/
  logic [63:0] run_base;
  logic [63:0] probe_address;
  logic [PLINE_W-1:0] probe_line;
  longint unsigned start_edge;
  longint unsigned trigger_edges[$];
  longint unsigned probe_edge;
  logic [LOAD_ID_W-1:0] load_id;
  logic reported_used[ZERO_DISTANCE_RUN];
  int unsigned used;
  int unsigned used_before;
  int unsigned accepted;
  int unsigned short_silenced;
  int unsigned probe_access;
  int unsigned return_access;
  int unsigned silenced;
  int counter;
  longint low;
  longint high;
  int compared;
  setup(CTRL_STRIDE_ONLY);
  load_id = load_id_of(PC_ZERO_DISTANCE_LOAD);

  // three runs of six take the counter to 0, the first triggering from its
  // 4th access and the others, after the break at their first, from their 2nd
  for (int unsigned run = 0; run < 3; run++) begin
    run_base = ZERO_DISTANCE_BASE + 64'(run) * RUN_PAGE_STEP;
    for (int unsigned access = 0; access < ZERO_DISTANCE_RUN_LENGTH; access ++) begin
      if (access >= ((run == 0) ? 3 : 1)) trigger_edges.push_back(sample_edge_of_push());
      u_core.demand(hash_cpc(PC_ZERO_DISTANCE_LOAD), run_base + 64'(access * USEFUL_RUN_STRIDE),
                    DEMAND_MISS);
      cycles(2);
    end
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
  reg_write(REG_BASELINE, BASELINE_STRIDE_DISTANCE_ZERO);

  // counter read by each trigger of the short runs
  short_silenced = 0;
  foreach (trigger_edges[i]) begin
    accepted = 0;
    foreach (u_l1.transfers[j]) begin
      if (!u_l1.transfers[j].cancel && (u_l1.transfers[j].requester == REQ_STRIDE) &&
          (u_l1.transfers[j].load_id == load_id) &&
          (u_l1.transfers[j].accept_edge <= trigger_edges[i])) begin
        accepted++;
      end
    end
    if (accepted >= LOAD_USE_RESET) short_silenced++;
  end
  counter = int'(LOAD_USE_RESET) - int'(u_l1.issued_count());
  check(counter <= 0, $sformatf(
        "test setup: the short runs issued %0d requests, which leave the counter above 0",
        u_l1.issued_count()
        ));
  stop_if_failed();
  probe_access = PROBE_PERIOD - short_silenced;

  // a long run, each access after the request for its line has had time to leave
  start_edge = edge_count;
  run_base = ZERO_DISTANCE_BASE + 64'(3) * RUN_PAGE_STEP;
  probe_address = run_base + 64'((probe_access + 1) * USEFUL_RUN_STRIDE);
  probe_edge = 0;
  used = 0;
  for (int unsigned access = 0; access < ZERO_DISTANCE_RUN; access ++) begin
    if (access == probe_access) probe_edge = sample_edge_of_push();
    used_before = used;
    stream_access(PC_ZERO_DISTANCE_LOAD, run_base + 64'(access * USEFUL_RUN_STRIDE), start_edge,
                  used);
    reported_used[access] = used != used_before;
    cycles(40);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);

  // the probe makes its last candidate, one step ahead at stride_distance 0 and degree 2
  probe_line = u_dtlb.physical_line(probe_address);
  $display(
      "%s measured %0d silenced triggers in the short runs, probe at access %0d, %0d lines used",
      test_name, short_silenced, probe_access, used);
  check(stride_load_request_seen(probe_address, load_id, probe_edge), $sformatf(
        "no probe request for access %0d", probe_access));
  return_access = ZERO_DISTANCE_RUN;
  for (int unsigned access = probe_access + 1; access < ZERO_DISTANCE_RUN; access ++) begin
    if (reported_used[access] && (return_access == ZERO_DISTANCE_RUN)) return_access = access;
  end
  check(return_access < ZERO_DISTANCE_RUN, $sformatf(
        "the probe at access %0d requested line 0x%013h, and no later access of the run was reported used, so the load has no credit to return with",
        probe_access,
        probe_line
        ));
  for (int unsigned access = return_access; access < ZERO_DISTANCE_RUN; access ++) begin
    check(stride_request_seen(run_base + 64'(access * USEFUL_RUN_STRIDE), start_edge), $sformatf(
          "no stride request for access %0d of a regular run at stride_distance 0", access));
  end

  // silenced triggers of the runs until the return, at most one probe in the long run
  read_event(EV_LOAD_SILENCED, silenced);
  compared = u_refmodel.event_bounds(int'(EV_LOAD_SILENCED), low, high);
  $display("%s measured EV_LOAD_SILENCED %0d, model range %0d to %0d", test_name, silenced, low,
           high);
  check(silenced == short_silenced + return_access - 2, $sformatf(
        "EV_LOAD_SILENCED %0d, not %0d", silenced, short_silenced + return_access - 2));
endtask

// A load streams at stride 64 while a load on another PC with the same cPC
// reads one fixed address after every 10th access. The stream resumes after
// each outlier and reaches its candidates, so its lines must still be
// requested once the outliers have begun.
task automatic test_stride_alias_outlier();
  /*verilator no_inline_task*/
  longint unsigned start_edge;
  int unsigned used;
  setup(CTRL_STRIDE_ONLY);
  check((hash_cpc(PC_ALIAS_OUTLIER_LOAD) == hash_cpc(PC_ALIAS_STREAM_LOAD
        )) && (PC_ALIAS_OUTLIER_LOAD != PC_ALIAS_STREAM_LOAD),
        "test setup: outlier PC does not share the cPC");
  start_edge = edge_count;
  used = 0;

  for (int unsigned access = 0; access < ALIAS_STREAM_LINES; access ++) begin
    stream_access(PC_ALIAS_STREAM_LOAD, ALIAS_STREAM_BASE + 64'(access * 64), start_edge, used);
    cycles(2);
    if ((access % ALIAS_OUTLIER_PERIOD) == ALIAS_OUTLIER_PERIOD - 1) begin
      u_core.demand(hash_cpc(PC_ALIAS_OUTLIER_LOAD), ALIAS_OUTLIER_ADDRESS, DEMAND_MISS);
      cycles(2);
    end
  end
  u_core.drain();
  cycles(QUIET_CYCLES);

  for (int unsigned access = ALIAS_CHECK_FIRST; access < ALIAS_STREAM_LINES; access ++) begin
    check(stride_request_seen(ALIAS_STREAM_BASE + 64'(access * 64), start_edge), $sformatf(
          "no stride request for line %0d of a stream with an aliased outlier", access));
  end
endtask

// Two loads share the stride engine: one whose lines are never used, with
// four accesses for each access of a stream whose lines are all used. Each
// useless access requests one new line, so without a counter per load the
// stride requester would see 1 used in 5 issues and fall to LOW. The useless
// load pays 1 per issue from 8, so after about 8 issues only one trigger in 64
// issues, and then a single line, and the stream keeps the requester out of LOW.
task automatic test_stride_two_loads();
  /*verilator no_inline_task*/
  logic [63:0] useless;
  logic [63:0] stream;
  longint unsigned start_edge;
  int seen;
  int unsigned useless_issued;
  int unsigned useless_triggers;
  int unsigned useless_limit;
  int unsigned stream_used;
  int unsigned shadow;
  int unsigned throttled;
  int unsigned silenced;
  int missing;
  setup(CTRL_STRIDE_PAGE_CROSS);
  u_l1.auto_fill = 1'b0;
  check(load_id_of(PC_USELESS_LOAD) != load_id_of(PC_KEPT_STREAM_LOAD),
        "test setup: the two loads share a load ID");
  start_edge = edge_count;
  seen = 0;
  useless_issued = 0;
  stream_used = 0;

  for (int unsigned round = 0; round < TWO_LOADS_ROUNDS; round++) begin
    for (int unsigned access = 0; access < USELESS_PER_ROUND; access ++) begin
      useless = USELESS_BASE + 64'((round * USELESS_PER_ROUND + access) * 64);
      u_core.demand(hash_cpc(PC_USELESS_LOAD), useless, DEMAND_MISS);
      cycles(2);
    end
    stream = KEPT_STREAM_BASE + 64'(round * 64);
    stream_access(PC_KEPT_STREAM_LOAD, stream, start_edge, stream_used);
    cycles(2);
    report_unused(load_id_of(PC_USELESS_LOAD), seen, useless_issued);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
  report_unused(load_id_of(PC_USELESS_LOAD), seen, useless_issued);

  // the 3rd access trains, so every later one triggers
  useless_triggers = TWO_LOADS_ROUNDS * USELESS_PER_ROUND - 3;
  useless_limit = LOAD_USE_RESET + 2 * USELESS_PER_ROUND +
      (useless_triggers + PROBE_PERIOD - 1) / PROBE_PERIOD;
  read_event(EV_SHADOW, shadow);
  read_event(EV_THROTTLED, throttled);
  read_event(EV_LOAD_SILENCED, silenced);
  missing = 0;
  for (int unsigned line = KEPT_STREAM_CHECK_FIRST; line < TWO_LOADS_ROUNDS + 12; line++) begin
    if (!stride_load_request_seen(
            KEPT_STREAM_BASE + 64'(line * 64), load_id_of(PC_KEPT_STREAM_LOAD), start_edge
        )) begin
      missing++;
    end
  end
  $display(
      "%s measured %0d requests of the useless load (limit %0d), %0d stream lines used, %0d silenced, %0d shadow, %0d throttled, %0d stream lines missing",
      test_name, useless_issued, useless_limit, stream_used, silenced, shadow, throttled, missing);
  check(useless_issued <= useless_limit, $sformatf(
        "%0d requests of the useless load, more than %0d", useless_issued, useless_limit));
  check((shadow == 0) && (throttled == 0), $sformatf(
        "the stride requester fell to LOW (%0d shadow, %0d throttled)", shadow, throttled));
  check(missing == 0, $sformatf(
        "%0d lines of the stream from line %0d on were not requested",
        missing,
        KEPT_STREAM_CHECK_FIRST
        ));
endtask

// A load of short runs whose lines are never used falls silent, then turns
// into a long stream that reaches its candidates. The seven triggers of run 0
// issue 8 lines, each reading a counter of at least 1, so the counter is 0
// after run 0 and the 54 triggers of runs 1 to 6 are silenced. The stream
// triggers from its 6th access, so its 15th access is the 64th silenced
// trigger and probes its last line. Nothing is used until the stream reaches
// that line 13 accesses later. The load then issues again in bursts, and
// every line from 86 on is requested for any issue latency and for used
// events up to three accesses late.
task automatic test_stride_probe_return();
  /*verilator no_inline_task*/
  logic [63:0] run_base;
  logic [63:0] stream;
  longint unsigned start_edge;
  longint unsigned stream_edge;
  int seen;
  int unsigned issued;
  int unsigned used;
  int requested;
  logic expected;
  logic [LOAD_ID_W-1:0] load_id;
  setup(CTRL_STRIDE_PAGE_CROSS);
  u_l1.auto_fill = 1'b0;
  load_id = load_id_of(PC_RETURN_LOAD);
  start_edge = edge_count;
  seen = 0;
  issued = 0;
  used = 0;

  // runs of ten on new pages, their lines evicted unused
  for (int unsigned run = 0; run < RETURN_RUNS; run++) begin
    run_base = RETURN_BASE + 64'(run) * RUN_PAGE_STEP;
    for (int unsigned access = 0; access < RETURN_RUN_LENGTH; access ++) begin
      u_core.demand(hash_cpc(PC_RETURN_LOAD), run_base + 64'(access * USEFUL_RUN_STRIDE),
                    DEMAND_MISS);
      cycles(2);
    end
    u_core.drain();
    cycles(40);
    report_unused(load_id, seen, issued);
  end
  for (int unsigned run = RETURN_SILENT_RUN; run < RETURN_RUNS; run++) begin
    requested = stride_requests_in_page(RETURN_BASE + 64'(run) * RUN_PAGE_STEP, start_edge);
    check(requested == 0, $sformatf(
          "run %0d: %0d stride requests after the counter reached 0", run, requested));
  end

  // the stream, each line used when a stride request brought it
  stream_edge = edge_count;
  stream = RETURN_BASE + 64'(RETURN_RUNS) * RUN_PAGE_STEP;
  for (int unsigned line = 0; line < RETURN_STREAM_LINES; line++) begin
    stream_access(PC_RETURN_LOAD, stream + 64'(line * 64), stream_edge, used);
    cycles(2);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
  $display("%s measured %0d unused lines of the runs, %0d stream lines used", test_name, issued,
           used);

  // only the probe's line is requested before the stream reaches it
  for (int unsigned line = 17; line <= RETURN_PROBE_ACCESS + 23; line++) begin
    expected = line == RETURN_PROBE_ACCESS + 13;
    check(stride_load_request_seen(stream + 64'(line * 64), load_id, stream_edge) == expected,
          $sformatf(
          "stream line %0d: %s",
          line,
          expected ? "no request from the probe" : "a request from a trigger that must be silenced"
          ));
  end
  for (int unsigned line = RETURN_CHECK_FIRST; line < RETURN_STREAM_LINES + 12; line++) begin
    check(stride_load_request_seen(stream + 64'(line * 64), load_id, stream_edge), $sformatf(
          "stream line %0d not requested after the load's lines were used", line));
  end
endtask

// Each access comes after the requests of the one before have been
// accepted, so the counter that every trigger reads is known at the ports.
// The first trigger (access 3) issues two lines and every later one a new
// line 13 ahead of it, so the counter reaches 0 after access 9. Accesses 10
// to 72 are silenced, 73 probes, 74 to 136 are silenced and 137 probes, each
// probe with its last line only.
task automatic test_pinned_stride_probe();
  /*verilator no_inline_task*/
  longint unsigned start_edge;
  logic [63:0] address;
  logic expected;
  int unsigned silenced;
  longint low;
  longint high;
  int compared;
  setup(CTRL_STRIDE_PAGE_CROSS);
  u_l1.auto_fill = 1'b0;
  start_edge = edge_count;

  for (int unsigned access = 0; access < PINNED_PROBE_ACCESSES; access ++) begin
    u_core.demand(hash_cpc(PC_PINNED_PROBE_LOAD), PINNED_PROBE_BASE + 64'(access * 64),
                  DEMAND_MISS);
    cycles(PINNED_PROBE_SPACING);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);

  // line L is requested by the trigger of access L-13, a probe's included
  for (int unsigned line = 16; line < PINNED_PROBE_ACCESSES + 13; line++) begin
    expected = (line - 13 <= PINNED_PROBE_LAST_ISSUE) || (line - 13 == PINNED_PROBE_FIRST) ||
        (line - 13 == PINNED_PROBE_FIRST + PROBE_PERIOD);
    address = PINNED_PROBE_BASE + 64'(line * 64);
    check(stride_load_request_seen(address, load_id_of(PC_PINNED_PROBE_LOAD), start_edge
          ) == expected, $sformatf(
          "line %0d: %s",
          line,
          expected ? "no stride request" : "a stride request from a silenced trigger"
          ));
  end

  read_event(EV_LOAD_SILENCED, silenced);
  compared = u_refmodel.event_bounds(int'(EV_LOAD_SILENCED), low, high);
  $display("%s measured EV_LOAD_SILENCED %0d, model range %0d to %0d", test_name, silenced, low,
           high);
  check(silenced == PINNED_PROBE_SILENCED, $sformatf(
        "EV_LOAD_SILENCED %0d, not %0d", silenced, PINNED_PROBE_SILENCED));
  check(
      (compared != 0) && (low == longint'(PINNED_PROBE_SILENCED)) &&
            (high == longint'(PINNED_PROBE_SILENCED)),
      $sformatf(
      "the model allows %0d to %0d silenced triggers, not only %0d",
      low,
      high,
      PINNED_PROBE_SILENCED
      ));
endtask

// used feedback of the alternating loads
logic alternate_feedback;
logic [LOAD_ID_W-1:0] alternate_used_id;
int alternate_seen;
longint unsigned alternate_due[$];
logic [PLINE_W-1:0] alternate_due_line[$];

// While the feedback is on, every request of the used load is reported used
// ALTERNATE_USE_DELAY edges after its acceptance.
task automatic alternate_idle(input int unsigned count);
  /*verilator no_inline_task*/
  repeat (count) begin
    @(posedge clk);
    while (alternate_seen < u_l1.transfers.size()) begin
      if (alternate_feedback && !u_l1.transfers[alternate_seen].cancel &&
          (u_l1.transfers[alternate_seen].requester == REQ_STRIDE) &&
          (u_l1.transfers[alternate_seen].load_id == alternate_used_id)) begin
        // an event pushed after edge e is sampled at edge e+2
        alternate_due.push_back(
            u_l1.transfers[alternate_seen].accept_edge + ALTERNATE_USE_DELAY - 2);
        alternate_due_line.push_back(u_l1.transfers[alternate_seen].pline);
      end
      alternate_seen++;
    end
    while ((alternate_due.size() != 0) && (alternate_due[0] <= edge_count)) begin
      void'(alternate_due.pop_front());
      feedback_queue[0].push_back(u_l1.feedback_event(alternate_due_line.pop_front(), FEEDBACK_USED
                                  ));
    end
  end
endtask

// requests of one load accepted after one edge and up to another, of one line when given
function automatic int alternate_load_requests(
    input logic [LOAD_ID_W-1:0] load_id, input longint unsigned after_edge,
    input longint unsigned last_edge, input logic [PLINE_W-1:0] pline = '0,
    input logic one_line = 1'b0);
  int count;
  count = 0;
  foreach (u_l1.transfers[i]) begin
    if (!u_l1.transfers[i].cancel && (u_l1.transfers[i].requester == REQ_STRIDE) &&
        (u_l1.transfers[i].load_id == load_id) && (u_l1.transfers[i].accept_edge > after_edge) &&
        (u_l1.transfers[i].accept_edge <= last_edge) &&
        (!one_line || (u_l1.transfers[i].pline == pline))) begin
      count++;
    end
  end
  return count;
endfunction

function automatic string ordinal_list(input int unsigned ordinals[$]);
  string text;
  if (ordinals.size() == 0) return "none";
  text = "";
  foreach (ordinals[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", ordinals[i])};
  return text;
endfunction

// Two stride loads with their own load IDs alternate, each access on lane 0
// after the requests of the one before have left. Neither line is used until
// both counters are 0, then every request of the used load is reported used
// and none of the unused load. Each load's probe count moves only with its
// own silenced triggers, so each probes at the 64th silenced trigger of its
// own: the used load then issues on every later trigger, and the unused load
// probes again at its 128th and 192nd. A count shared by both loads would
// give all 64th triggers of the pair to the unused load. Every trigger is
// also judged from the ports: a trigger sampled at edge t reads 8 less the
// requests of its load accepted at edge t or before plus 2 for each used
// event sampled by then, held between 0 and 63.
task automatic test_stride_probe_two_loads();
  /*verilator no_inline_task*/
  logic [63:0] pc[2];
  logic [63:0] base[2];
  int unsigned stride[2];
  logic [LOAD_ID_W-1:0] load_id[2];
  string name[2];
  longint unsigned sample_edges[2][$];
  longint unsigned sample_edge;
  longint unsigned window_end;
  int unsigned loop_first;
  int unsigned accesses;
  int unsigned requests;
  int unsigned issued[2];
  int unsigned zero_ordinal;
  int unsigned seen_probes[2][$];
  int unsigned returned;
  int unsigned silenced_before;
  int unsigned silenced;
  string details[$];
  int counter;
  int probe_count;
  logic furthest;
  logic late;
  int unsigned late_triggers;
  logic [PLINE_W-1:0] furthest_line;
  longint low;
  longint high;
  int compared;
  logic exact;
  string used_probes;
  string unused_probes;
  setup(CTRL_STRIDE_PAGE_CROSS);
  reg_write(REG_ARBITER, ARBITER_ALL_HIGH);
  reg_write(REG_BASELINE, BASELINE_ALTERNATE);
  u_l1.auto_fill = 1'b0;
  pc = '{PC_ALTERNATE_USED_LOAD, PC_ALTERNATE_UNUSED_LOAD};
  base = '{ALTERNATE_USED_BASE, ALTERNATE_UNUSED_BASE};
  stride = '{ALTERNATE_USED_STRIDE, ALTERNATE_UNUSED_STRIDE};
  name = '{"used load", "unused load"};
  for (int k = 0; k < 2; k++) load_id[k] = load_id_of(pc[k]);
  check(load_id[0] != load_id[1], "test setup: the two loads share a load ID");
  alternate_feedback = 1'b0;
  alternate_used_id = load_id[0];
  alternate_seen = 0;
  alternate_due.delete();
  alternate_due_line.delete();

  // training, then triggers without used lines until both counters are 0
  accesses = 0;
  do begin
    for (int k = 0; k < 2; k++) begin
      sample_edge = sample_edge_of_push();
      sample_edges[k].push_back(sample_edge);
      u_core.demand(hash_cpc(pc[k]), base[k] + 64'(accesses * stride[k]), DEMAND_MISS);
      alternate_idle(ALTERNATE_SPACING);
      issued[k] = alternate_load_requests(load_id[k], 0, edge_count);
    end
    accesses++;
  end while ((accesses < ALTERNATE_ISSUE_ROUNDS) &&
             ((accesses <= ALTERNATE_FIRST_TRIGGER) || (issued[0] < LOAD_USE_RESET) ||
              (issued[1] < LOAD_USE_RESET)));
  check((issued[0] >= LOAD_USE_RESET) && (issued[1] >= LOAD_USE_RESET), $sformatf(
        "test setup: %0d and %0d requests of the loads in %0d accesses each, too few to take their counters to 0",
        issued[0],
        issued[1],
        accesses
        ));
  stop_if_failed();

  // the loop, every request of the used load reported used
  loop_first = accesses;
  alternate_feedback = 1'b1;
  for (int unsigned round = 0; round < ALTERNATE_ROUNDS; round++) begin
    for (int k = 0; k < 2; k++) begin
      sample_edge = sample_edge_of_push();
      sample_edges[k].push_back(sample_edge);
      u_core.demand(hash_cpc(pc[k]), base[k] + 64'(accesses * stride[k]), DEMAND_MISS);
      alternate_idle(ALTERNATE_SPACING);
    end
    accesses++;
  end
  u_core.drain();
  alternate_idle(QUIET_CYCLES);

  // each trigger judged from the requests and used events seen before it
  silenced_before = 0;
  silenced = 0;
  returned = 0;
  late_triggers = 0;
  for (int k = 0; k < 2; k++) begin
    counter = int'(LOAD_USE_RESET);
    probe_count = 0;
    zero_ordinal = 0;
    for (int unsigned access = ALTERNATE_FIRST_TRIGGER; access < accesses; access ++) begin
      window_end = (access + 1 < accesses) ? sample_edges[k][access+1] : edge_count;
      requests = alternate_load_requests(load_id[k], sample_edges[k][access], window_end);
      late = alternate_load_requests(load_id[k], sample_edges[k][access] + ALTERNATE_SETTLE,
                                     window_end) != 0;
      furthest_line = u_dtlb.physical_line(
          base[k] + 64'(access + ALTERNATE_DISTANCE + ALTERNATE_DEGREE - 1) * 64'(stride[k]));
      furthest = alternate_load_requests(load_id[k], sample_edges[k][access], window_end,
                                         furthest_line, 1'b1) != 0;
      if (late) late_triggers++;
      if (counter > 0) begin
        if ((k == 0) && (access >= loop_first) && furthest && (seen_probes[0].size() != 0)) begin
          returned++;
        end
        if (!furthest) begin
          details.push_back($sformatf(
                            "%s access %0d: counter %0d from the ports and no request of its furthest line",
                            name[k],
                            access,
                            counter
                            ));
        end
      end else begin
        if (access >= loop_first) zero_ordinal++;
        if ((access >= loop_first) && (requests != 0)) seen_probes[k].push_back(zero_ordinal);
        if (probe_count == LOAD_PROBE_TURN) begin
          probe_count = 0;
          if (!((requests == 1) && furthest)) begin
            details.push_back($sformatf(
                              "%s access %0d: a probe must request its furthest line only, %0d requests seen",
                              name[k],
                              access,
                              requests
                              ));
          end
        end else begin
          probe_count++;
          if (access < loop_first) silenced_before++;
          if (requests != 0) begin
            details.push_back($sformatf(
                              "%s access %0d: %0d requests from a silenced trigger (probe count %0d)",
                              name[k],
                              access,
                              requests,
                              probe_count - 1
                              ));
          end
        end
      end

      // the requests before the next trigger, then their used events
      counter = counter - int'(requests);
      if (counter < 0) counter = 0;
      if ((k == 0) && (access >= loop_first)) counter = counter + 2 * int'(requests);
      if (counter > int'(LOAD_USE_MAX)) counter = int'(LOAD_USE_MAX);
    end
  end
  used_probes   = ordinal_list(seen_probes[0]);
  unused_probes = ordinal_list(seen_probes[1]);
  read_event(EV_LOAD_SILENCED, silenced);
  compared = u_refmodel.event_bounds(int'(EV_LOAD_SILENCED), low, high);
  $display(
      "%s measured %0d accesses before the loop, silenced triggers with requests: used load %s, unused load %s, %0d triggers of the used load issuing after its probe, EV_LOAD_SILENCED %0d, model range %0d to %0d",
      test_name, loop_first, used_probes, unused_probes, returned, silenced, low, high);
  check(used_probes == ALTERNATE_USED_PROBES, $sformatf(
        "requests at the used load's silenced triggers of the loop: %s, not %s (the unused load's: %s)",
        used_probes,
        ALTERNATE_USED_PROBES,
        unused_probes
        ));
  check(returned == ALTERNATE_ROUNDS - PROBE_PERIOD, $sformatf(
        "the used load issued on %0d of its triggers after its probe, not %0d",
        returned,
        ALTERNATE_ROUNDS - PROBE_PERIOD
        ));
  check(unused_probes == ALTERNATE_UNUSED_PROBES, $sformatf(
        "requests at the unused load's silenced triggers of the loop: %s, not %s",
        unused_probes,
        ALTERNATE_UNUSED_PROBES
        ));
  check(late_triggers == 0, $sformatf(
        "test setup: %0d triggers with a request accepted more than %0d edges after the access",
        late_triggers,
        ALTERNATE_SETTLE
        ));
  check(silenced_before == 0, $sformatf(
        "test setup: %0d silenced triggers before the loop", silenced_before));
  check(silenced == ALTERNATE_SILENCED, $sformatf(
        "EV_LOAD_SILENCED %0d, not %0d", silenced, ALTERNATE_SILENCED));
  exact = (compared != 0) && (low == longint'(ALTERNATE_SILENCED)) &&
      (high == longint'(ALTERNATE_SILENCED));
  check(exact, $sformatf(
        "the model allows %0d to %0d silenced triggers, not only %0d", low, high, ALTERNATE_SILENCED
        ));

  // the first triggers that the ports show judged otherwise
  foreach (details[i]) if (i < ALTERNATE_DETAIL_LINES) check(1'b0, details[i]);
  check(details.size() <= ALTERNATE_DETAIL_LINES, $sformatf(
        "%0d more triggers judged otherwise", details.size() - ALTERNATE_DETAIL_LINES));
endtask

task automatic run_usefulness_test(input string name, output logic found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "stride_buffer_runs": test_stride_buffer_runs();
    "stride_useless_reallocated": test_stride_useless_reallocated();
    "stride_two_breaks": test_stride_two_breaks();
    "stride_distance_zero": test_stride_distance_zero();
    "stride_alias_outlier": test_stride_alias_outlier();
    "stride_two_loads": test_stride_two_loads();
    "stride_probe_return": test_stride_probe_return();
    "pinned_stride_probe": test_pinned_stride_probe();
    "stride_probe_two_loads": test_stride_probe_two_loads();
    default: found = 1'b0;
  endcase
endtask
