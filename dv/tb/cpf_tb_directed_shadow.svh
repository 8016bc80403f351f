// shadow sampling of two stride loads and of two LOW requesters

localparam logic [63:0] PC_SHADOW_LOAD_A = CODE_BASE + 64'hB00;
localparam logic [63:0] PC_SHADOW_LOAD_B = CODE_BASE + 64'hB04;
localparam logic [63:0] PC_SHADOW_STREAM = CODE_BASE + 64'hB08;
localparam logic [63:0] PC_SHADOW_USE = CODE_BASE + 64'hC00;
localparam logic [63:0] SHADOW_A_BASE = 64'h0000_0000_6100_0000;
localparam logic [63:0] SHADOW_B_BASE = 64'h0000_0000_6200_0000;
localparam logic [63:0] SHADOW_STREAM_BASE = 64'h0000_0000_6300_0000;
localparam logic [63:0] SHADOW_MEET_BASE = 64'h0000_0000_6380_0000;
localparam logic [63:0] SHADOW_PAGE_STEP = 64'h1_0000;
localparam logic [63:0] SHADOW_MEET_PAGE_STEP = 64'h1000;
localparam int unsigned SHADOW_ACCESS_SPACING = 48;
localparam int unsigned SHADOW_FIRST_TRIGGER = 3;
localparam int unsigned SHADOW_TRAIN_TRIGGER = 5;
localparam int unsigned SHADOW_LAST_LINE = 12;
localparam int unsigned SHADOW_STRIDE_DISTANCE = 10;
localparam int unsigned SHADOW_STREAM_DISTANCE = 1;
localparam int unsigned SHADOW_DEGREE = 4;
localparam int unsigned SHADOW_TRIGGERS = SHADOW_LAST_LINE - SHADOW_FIRST_TRIGGER + 1;
localparam int unsigned SHADOW_LOAD_RUNS = 4;
localparam int unsigned SHADOW_MEET_RUNS = 8;
localparam int unsigned SHADOW_MEET_STRIDE_LONE = 2;
localparam int unsigned SHADOW_MEET_STREAM_LONE = 1;
localparam int unsigned SHADOW_ISSUE_WINDOW = 256;
localparam logic [31:0] CTRL_SHADOW_STRIDE = 32'h0000_0005;
localparam logic [31:0] CTRL_SHADOW_STREAM = 32'h0000_0009;
localparam logic [31:0] CTRL_SHADOW_BOTH = 32'h0000_000D;
localparam logic [31:0] CTRL_SHADOW_NONE = 32'h0000_0001;
// stream distance 1 and degree 4 or 1, stride distance 10 and degree 4 or 1
localparam logic [31:0] BASELINE_SHADOW_ONE = 32'h0000_11A1;
localparam logic [31:0] BASELINE_SHADOW_FOUR = 32'h0000_14A4;
// accuracy_low and accuracy_high 255, so a window with fewer than 255 used falls to LOW
localparam logic [31:0] ARBITER_SHADOW_FALL = 32'h00FF_FF57;

// line of a run page
function automatic logic [63:0] shadow_line(input logic [63:0] base, input int unsigned run,
                                            input int unsigned line);
  return base + 64'(run) * SHADOW_PAGE_STEP + 64'(line) * 64;
endfunction

// Each run reads lines 0, 2, 3 and on of a fresh page. The jump and the step of two lines
// take a trained stride entry from confidence 3 to 1, so it triggers again from line 3, as a
// new stream tracker does. A new stride entry triggers from line 5.
function automatic int unsigned shadow_run_line(input int unsigned access);
  return (access == 0) ? 0 : access + 1;
endfunction

// Stride requests are reported used in turn for each load, one in two, so every load keeps
// its usefulness and the window stays below accuracy_low.
task automatic shadow_fall_feedback(inout int seen, inout int unsigned issued[logic [LOAD_ID_W-1:0]]);
  /*verilator no_inline_task*/
  logic [LOAD_ID_W-1:0] load_id;
  while (seen < u_l1.transfers.size()) begin
    if (!u_l1.transfers[seen].cancel && (u_l1.transfers[seen].requester == REQ_STRIDE)) begin
      load_id = u_l1.transfers[seen].load_id;
      if (!issued.exists(load_id)) issued[load_id] = 0;
      if (issued[load_id] % 2 == 0) begin
        feedback_queue[0].push_back(u_l1.feedback_event(u_l1.transfers[seen].pline, FEEDBACK_USED));
      end
      issued[load_id]++;
    end
    seen++;
  end
endtask

function automatic int unsigned requests_of(input cpf_requester_e requester);
  int unsigned count;
  count = 0;
  foreach (u_l1.transfers[i]) begin
    if (!u_l1.transfers[i].cancel && (u_l1.transfers[i].requester == requester)) count++;
  end
  return count;
endfunction

// Runs of the given loads in turn, one access of each load per step, at degree 1 until the
// requester has issued 256 requests, one for each trigger. The last request of the window is
// the only candidate of its trigger, so no candidate follows the fall to LOW.
task automatic shadow_fall(input logic [63:0] pcs[$], input logic [63:0] bases[$],
                           input cpf_requester_e requester, inout int unsigned run);
  /*verilator no_inline_task*/
  int seen;
  int unsigned issued[logic [LOAD_ID_W-1:0]];
  int unsigned expected;
  int unsigned first;
  int unsigned last_line;
  int unsigned shadow;
  int unsigned throttled;
  logic trained;
  seen = u_l1.transfers.size();
  expected = 0;
  trained = (requester != REQ_STRIDE);
  while (expected < SHADOW_ISSUE_WINDOW) begin
    first = trained ? SHADOW_FIRST_TRIGGER : SHADOW_TRAIN_TRIGGER;
    last_line = first + (SHADOW_ISSUE_WINDOW - expected) / pcs.size() - 1;
    if (last_line > SHADOW_LAST_LINE) last_line = SHADOW_LAST_LINE;
    for (int unsigned access = 0; shadow_run_line(access) <= last_line; access++) begin
      foreach (pcs[k]) begin
        u_core.demand(hash_cpc(pcs[k]), shadow_line(bases[k], run, shadow_run_line(access)),
                      DEMAND_MISS);
        cycles(SHADOW_ACCESS_SPACING);
        if (requester == REQ_STRIDE) shadow_fall_feedback(seen, issued);
      end
    end
    expected += (last_line - first + 1) * pcs.size();
    trained = 1'b1;
    run++;
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
  if (requester == REQ_STRIDE) shadow_fall_feedback(seen, issued);
  event_delta(EV_SHADOW, shadow);
  event_delta(EV_THROTTLED, throttled);
  check(requests_of(requester) == SHADOW_ISSUE_WINDOW, $sformatf(
        "test setup: %0d requests of requester %0d to take it to LOW, expected %0d",
        requests_of(requester),
        requester,
        SHADOW_ISSUE_WINDOW
        ));
  check((shadow == 0) && (throttled == 0), $sformatf(
        "test setup: EV_SHADOW %0d and EV_THROTTLED %0d while requester %0d fell to LOW",
        shadow,
        throttled,
        requester
        ));
endtask

// two stride loads in turn

// B's line L + 10 is demanded after B's trigger at line L, the last that makes it, so every
// inserted entry of it has its fill count at 2. Lines 23 to 25 are demanded after the run.
// Each line has its own filler PC, so no filler load shows a stride.
task automatic shadow_use_line(input int unsigned run, input int unsigned line);
  /*verilator no_inline_task*/
  u_core.demand(hash_cpc(PC_SHADOW_USE + 64'(4 * (line - SHADOW_FIRST_TRIGGER - SHADOW_STRIDE_DISTANCE))),
                shadow_line(SHADOW_B_BASE, run, line), DEMAND_MISS);
  cycles(4);
endtask

// Both loads trigger in turn at degree 4, each candidate alone at the arbiter, so the candidate
// order has a period of 8 (A's four, then B's four). The sample state runs from all ones, and
// each candidate whose state has bits 6:3 set is inserted. Only B's lines are used, each once
// after every trigger that makes it, so every insert of B gives one use. The expected inserts
// of each load, the uses before the 16th insert and the first request after the rise follow
// from that order, in which a sample of every 16th candidate would always find A's first one.
task automatic test_shadow_two_loads();
  /*verilator no_inline_task*/
  logic [63:0] pcs[$];
  logic [63:0] bases[$];
  logic [6:0] state;
  int unsigned run;
  int unsigned phase_run;
  int unsigned candidate;
  int unsigned inserts;
  int unsigned inserts_a;
  int unsigned inserts_b;
  int unsigned first_request_run;
  int unsigned first_request_line;
  logic first_request_a;
  int unsigned shadow;
  int unsigned throttled;
  int unsigned uses;
  longint unsigned start_edge;
  int index;
  logic [31:0] arbiter;
  setup(CTRL_SHADOW_STRIDE);
  u_l1.auto_fill = 1'b0;
  check(load_id_of(PC_SHADOW_LOAD_A) != load_id_of(PC_SHADOW_LOAD_B),
        "test setup: the two loads share a load ID");
  for (int unsigned r = 0; r < SHADOW_LOAD_RUNS; r++) begin
    for (int unsigned line = SHADOW_FIRST_TRIGGER + SHADOW_STRIDE_DISTANCE;
         line <= SHADOW_LAST_LINE + SHADOW_STRIDE_DISTANCE + SHADOW_DEGREE - 1; line++) begin
      for (int unsigned other = 0; other <= SHADOW_LAST_LINE + SHADOW_STRIDE_DISTANCE + SHADOW_DEGREE - 1;
           other++) begin
        for (int unsigned back = 0; (back < 2) && (back <= r); back++) begin
          check(demand_line_hash(shadow_line(SHADOW_B_BASE, r, line)) != demand_line_hash(
                shadow_line(SHADOW_A_BASE, r - back, other)), $sformatf(
                "test setup: line %0d of B's run %0d shares a line hash with A's run %0d", line, r,
                r - back));
        end
      end
    end
  end
  reg_write(REG_ARBITER, ARBITER_SHADOW_FALL);
  reg_write(REG_BASELINE, BASELINE_SHADOW_ONE);
  pcs = '{PC_SHADOW_LOAD_A, PC_SHADOW_LOAD_B};
  bases = '{SHADOW_A_BASE, SHADOW_B_BASE};
  run = 0;
  snapshot_events();
  shadow_fall(pcs, bases, REQ_STRIDE, run);
  stop_if_failed();

  // the candidate order and the sample state from the specification
  state = SHADOW_STATE_IDLE;
  inserts = 0;
  inserts_a = 0;
  inserts_b = 0;
  candidate = 0;
  while (inserts < SHADOW_WINDOW) begin
    if (shadow_state_eligible(state)) begin
      inserts++;
      if ((candidate % (2 * SHADOW_DEGREE)) < SHADOW_DEGREE) inserts_a++;
      else inserts_b++;
    end
    state = shadow_state_next(state);
    candidate++;
  end
  first_request_run = candidate / (2 * SHADOW_DEGREE * SHADOW_TRIGGERS);
  first_request_a = (candidate % (2 * SHADOW_DEGREE)) < SHADOW_DEGREE;
  first_request_line = SHADOW_FIRST_TRIGGER + (candidate / (2 * SHADOW_DEGREE)) % SHADOW_TRIGGERS +
      SHADOW_STRIDE_DISTANCE + candidate % SHADOW_DEGREE;
  $display("%s measured the 16th insert at candidate %0d, %0d inserts of A and %0d of B", test_name,
           candidate, inserts_a, inserts_b);

  // B's uses of the window reach accuracy_high exactly
  arbiter = 32'h0040_0057 | (32'(16 * inserts_b) << 8);
  reg_write(REG_ARBITER, arbiter);
  reg_write(REG_BASELINE, BASELINE_SHADOW_FOUR);
  snapshot_events();
  start_edge = edge_count;
  phase_run = run;
  for (int unsigned r = 0; r < SHADOW_LOAD_RUNS; r++) begin
    for (int unsigned access = 0; shadow_run_line(access) <= SHADOW_LAST_LINE; access++) begin
      foreach (pcs[k]) begin
        u_core.demand(hash_cpc(pcs[k]), shadow_line(bases[k], run, shadow_run_line(access)),
                      DEMAND_MISS);
        cycles(SHADOW_ACCESS_SPACING);
      end
      if (shadow_run_line(access) >= SHADOW_FIRST_TRIGGER) begin
        shadow_use_line(run, shadow_run_line(access) + SHADOW_STRIDE_DISTANCE);
      end
    end
    for (int unsigned k = 1; k < SHADOW_DEGREE; k++) begin
      shadow_use_line(run, SHADOW_LAST_LINE + SHADOW_STRIDE_DISTANCE + k);
    end
    run++;
  end
  u_core.drain();
  cycles(QUIET_CYCLES);

  event_delta(EV_SHADOW, shadow);
  event_delta(EV_THROTTLED, throttled);
  event_delta(EV_SHADOW_USE, uses);
  $display("%s measured EV_SHADOW %0d, EV_THROTTLED %0d, EV_SHADOW_USE %0d, %0d stride requests",
           test_name, shadow, throttled, uses, requests_of(REQ_STRIDE) - SHADOW_ISSUE_WINDOW);
  check(uses == inserts_b, $sformatf(
        "EV_SHADOW_USE %0d, expected %0d, one for each insert of B in the first window",
        uses,
        inserts_b
        ));
  check(shadow == SHADOW_WINDOW, $sformatf(
        "EV_SHADOW %0d, expected %0d inserts up to the rise at candidate %0d",
        shadow,
        SHADOW_WINDOW,
        candidate
        ));
  check(throttled == candidate - SHADOW_WINDOW, $sformatf(
        "EV_THROTTLED %0d, expected %0d", throttled, candidate - SHADOW_WINDOW));
  index = find_transfer(u_dtlb.physical_line(shadow_line(
                        first_request_a ? SHADOW_A_BASE : SHADOW_B_BASE,
                        phase_run + first_request_run,
                        first_request_line
                        )), start_edge);
  check(index >= 0, $sformatf(
        "no request for line %0d of %s's run %0d, the first candidate after the rise",
        first_request_line,
        first_request_a ? "A" : "B",
        first_request_run
        ));
  foreach (u_l1.transfers[i]) begin
    if ((index >= 0) && (u_l1.transfers[i].accept_edge > start_edge) &&
        !u_l1.transfers[i].cancel) begin
      check(i >= index, $sformatf(
            "request for line 0x%013h of requester %0d before the rise",
            u_l1.transfers[i].pline,
            u_l1.transfers[i].requester
            ));
    end
  end
endtask

// two LOW requesters whose turns meet

// line of a run page after the falls, all in one aligned block of 4096 lines, so no two share a
// line hash
function automatic logic [63:0] shadow_meet_line(input int unsigned run, input int unsigned line);
  return SHADOW_MEET_BASE + 64'(run) * SHADOW_MEET_PAGE_STEP + 64'(line) * 64;
endfunction

// stream candidate of the meet runs by its index, four to a trigger in ascending order
function automatic int unsigned shadow_meet_stream_line(input int unsigned candidate);
  return SHADOW_FIRST_TRIGGER + (candidate / SHADOW_DEGREE) % SHADOW_TRIGGERS +
      SHADOW_STREAM_DISTANCE + candidate % SHADOW_DEGREE;
endfunction

// Stride and stream fall to LOW in turn, each with its own engine alone, so both sample states
// are all ones. Two stride candidates, then one stream candidate, come alone and enter, so the
// stream's shadow window holds one insert before one load runs at degree 4 for both engines.
// The specification gives only the cycle of the first candidate of each engine, so the meet
// runs are checked for what the rule fixes whatever the cycles of the later ones. Two inputs
// share the shadow pointer, so a requester whose eligible candidate loses enters with its next
// candidate, and each eligible state is held at most once. The stream requester therefore makes
// its 16th insert at most 15 candidates after the lone order would, the stride requester holds
// at most once for each stream insert, and the stream candidate after the 16th insert is the
// first stream request. The load reads the stream lines (1 to 4 ahead) and never the stride
// lines (10 to 13 ahead), so only stream entries are used, and with accuracy_high 16 the stream
// requester rises at the 16th insert of its first window.
task automatic test_shadow_turns_meet();
  /*verilator no_inline_task*/
  logic [63:0] pcs[$];
  logic [63:0] bases[$];
  int unsigned run;
  int unsigned phase_run;
  int unsigned lone_inserts;
  int unsigned stride_candidates;
  int unsigned stream_lone;
  int unsigned stream_inserts;
  int unsigned stride_least;
  int unsigned stride_most;
  int unsigned stream_candidates;
  int unsigned shadow;
  int unsigned throttled;
  int unsigned uses;
  longint unsigned start_edge;
  int index;
  setup(CTRL_SHADOW_STRIDE);
  u_l1.auto_fill = 1'b0;
  reg_write(REG_ARBITER, ARBITER_SHADOW_FALL);
  reg_write(REG_BASELINE, BASELINE_SHADOW_ONE);
  pcs = '{PC_SHADOW_STREAM};
  bases = '{SHADOW_STREAM_BASE};
  run = 0;
  snapshot_events();
  shadow_fall(pcs, bases, REQ_STRIDE, run);
  stop_if_failed();
  reg_write(REG_CTRL, CTRL_SHADOW_STREAM);
  shadow_fall(pcs, bases, REQ_STREAM, run);
  stop_if_failed();

  // two stride candidates at lines 3 and 4, then one stream candidate at line 3
  snapshot_events();
  run = 0;
  reg_write(REG_CTRL, CTRL_SHADOW_STRIDE);
  for (int unsigned access = 0; access < 4; access++) begin
    u_core.demand(hash_cpc(PC_SHADOW_STREAM), shadow_meet_line(run, shadow_run_line(access)),
                  DEMAND_MISS);
    cycles(SHADOW_ACCESS_SPACING);
  end
  run++;
  // The fourth access only takes the stride entry back to confidence 3. It hits, so it trains
  // no stream tracker and takes the stream entry of its line without a use.
  reg_write(REG_CTRL, CTRL_SHADOW_STREAM);
  for (int unsigned access = 0; access < 4; access++) begin
    if (access == 3) reg_write(REG_CTRL, CTRL_SHADOW_NONE);
    u_core.demand(hash_cpc(PC_SHADOW_STREAM), shadow_meet_line(run, shadow_run_line(access)),
                  (access == 3) ? DEMAND_HIT : DEMAND_MISS);
    cycles(SHADOW_ACCESS_SPACING);
  end
  run++;
  cycles(QUIET_CYCLES);
  event_delta(EV_SHADOW, shadow);
  event_delta(EV_THROTTLED, throttled);
  lone_inserts = shadow_lone_inserts(SHADOW_MEET_STRIDE_LONE) +
      shadow_lone_inserts(SHADOW_MEET_STREAM_LONE);
  check((shadow == lone_inserts) && (throttled == 0), $sformatf(
        "EV_SHADOW %0d and EV_THROTTLED %0d for the three lone candidates, expected %0d and 0",
        shadow,
        throttled,
        lone_inserts
        ));
  stop_if_failed();

  // no stride line of the lone or meet runs shares a line hash with a later demand
  phase_run = run;
  for (int unsigned r = 0; r < phase_run + SHADOW_MEET_RUNS; r++) begin
    for (int unsigned line = SHADOW_FIRST_TRIGGER + SHADOW_STRIDE_DISTANCE;
         line <= SHADOW_LAST_LINE + SHADOW_STRIDE_DISTANCE + SHADOW_DEGREE - 1; line++) begin
      for (int unsigned later = r; later < phase_run + SHADOW_MEET_RUNS; later++) begin
        for (int unsigned access = 0; shadow_run_line(access) <= SHADOW_LAST_LINE; access++) begin
          check(demand_line_hash(shadow_meet_line(r, line)) != demand_line_hash(
                shadow_meet_line(later, shadow_run_line(access))), $sformatf(
                "test setup: stride line %0d of run %0d shares a line hash with line %0d of run %0d",
                line, r, shadow_run_line(access), later));
        end
      end
    end
  end

  // bounds from the rule
  stride_candidates = SHADOW_MEET_RUNS * SHADOW_TRIGGERS * SHADOW_DEGREE;
  stream_lone = shadow_lone_candidates(SHADOW_WINDOW) - SHADOW_MEET_STREAM_LONE;
  stream_inserts = SHADOW_WINDOW - shadow_lone_inserts(SHADOW_MEET_STREAM_LONE);
  stride_most = shadow_lone_inserts(SHADOW_MEET_STRIDE_LONE + stride_candidates) -
      shadow_lone_inserts(SHADOW_MEET_STRIDE_LONE);
  stride_least = shadow_lone_inserts(SHADOW_MEET_STRIDE_LONE + stride_candidates - stream_inserts) -
      shadow_lone_inserts(SHADOW_MEET_STRIDE_LONE);
  check(stream_lone + stream_inserts < stride_candidates,
        "test setup: the stream requester cannot rise within the runs");
  stop_if_failed();

  snapshot_events();
  reg_write(REG_ARBITER, 32'h0040_1057);
  reg_write(REG_BASELINE, BASELINE_SHADOW_FOUR);
  reg_write(REG_CTRL, CTRL_SHADOW_BOTH);
  start_edge = edge_count;
  for (int unsigned r = 0; r < SHADOW_MEET_RUNS; r++) begin
    for (int unsigned access = 0; shadow_run_line(access) <= SHADOW_LAST_LINE; access++) begin
      u_core.demand(hash_cpc(PC_SHADOW_STREAM), shadow_meet_line(run, shadow_run_line(access)),
                    DEMAND_MISS);
      cycles(SHADOW_ACCESS_SPACING);
    end
    run++;
  end
  u_core.drain();
  cycles(QUIET_CYCLES);

  // Every stride candidate is a shadow candidate, so the stream ones up to the rise are the
  // rest of EV_SHADOW and EV_THROTTLED.
  event_delta(EV_SHADOW, shadow);
  event_delta(EV_THROTTLED, throttled);
  event_delta(EV_SHADOW_USE, uses);
  stream_candidates = (shadow + throttled > stride_candidates) ?
      shadow + throttled - stride_candidates : 0;
  $display(
      "%s measured EV_SHADOW %0d, EV_THROTTLED %0d, EV_SHADOW_USE %0d, %0d stream shadow candidates, %0d stream and %0d stride requests",
      test_name, shadow, throttled, uses, stream_candidates,
      requests_of(REQ_STREAM) - SHADOW_ISSUE_WINDOW, requests_of(REQ_STRIDE) - SHADOW_ISSUE_WINDOW);
  check((stream_candidates >= stream_lone) && (stream_candidates <= stream_lone + stream_inserts),
        $sformatf(
        "%0d stream shadow candidates (EV_SHADOW and EV_THROTTLED less %0d of stride), expected %0d to %0d up to the 16th insert",
        stream_candidates,
        stride_candidates,
        stream_lone,
        stream_lone + stream_inserts
        ));
  check((shadow >= stream_inserts + stride_least) && (shadow <= stream_inserts + stride_most),
        $sformatf(
        "EV_SHADOW %0d, expected %0d of stream and %0d to %0d of stride",
        shadow,
        stream_inserts,
        stride_least,
        stride_most
        ));
  check((uses >= 1) && (uses <= stream_inserts), $sformatf(
        "EV_SHADOW_USE %0d, expected 1 to %0d for the stream inserts of the window", uses, stream_inserts));

  // first stream request
  index = -1;
  foreach (u_l1.transfers[i]) begin
    if ((index < 0) && (u_l1.transfers[i].accept_edge > start_edge) && !u_l1.transfers[i].cancel &&
        (u_l1.transfers[i].requester == REQ_STREAM)) begin
      index = i;
    end
  end
  check(index >= 0, "no stream request, so the stream requester never rose");
  if ((index >= 0) && (stream_candidates < stride_candidates)) begin
    check(u_l1.transfers[index].pline == u_dtlb.physical_line(shadow_meet_line(
          phase_run + stream_candidates / (SHADOW_DEGREE * SHADOW_TRIGGERS),
          shadow_meet_stream_line(stream_candidates))), $sformatf(
          "first stream request for line 0x%013h, expected line %0d of run %0d, the stream candidate after the 16th insert",
          u_l1.transfers[index].pline,
          shadow_meet_stream_line(stream_candidates),
          stream_candidates / (SHADOW_DEGREE * SHADOW_TRIGGERS)
          ));
  end
  check(requests_of(REQ_STRIDE) == SHADOW_ISSUE_WINDOW, $sformatf(
        "%0d stride requests while its lines were never used", requests_of(REQ_STRIDE) - SHADOW_ISSUE_WINDOW));
endtask

task automatic run_shadow_test(input string name, output logic found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "shadow_two_loads": test_shadow_two_loads();
    "shadow_turns_meet": test_shadow_turns_meet();
    default: found = 1'b0;
  endcase
endtask
