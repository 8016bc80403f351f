// stride usefulness cases

localparam logic [63:0] PC_BUFFER_LOAD = CODE_BASE + 64'h900;
localparam logic [63:0] PC_LONG_STREAM_LOAD = CODE_BASE + 64'h904;
localparam logic [63:0] PC_CHURN_LOAD = CODE_BASE + 64'h908;
localparam logic [63:0] PC_BREAK_LOAD = CODE_BASE + 64'h90C;
localparam logic [63:0] PC_ZERO_DISTANCE_LOAD = CODE_BASE + 64'h910;
localparam logic [63:0] PC_ALIAS_STREAM_LOAD = CODE_BASE + 64'h914;
localparam logic [63:0] PC_ALIAS_OUTLIER_LOAD = PC_ALIAS_STREAM_LOAD ^ 64'h1004;
localparam logic [63:0] PC_CHURN_OTHER = CODE_BASE + 64'hA00;
localparam logic [63:0] BUFFER_BASE = 64'h0000_0000_7800_0000;
localparam logic [63:0] LONG_STREAM_BASE = 64'h0000_0000_7900_0000;
localparam logic [63:0] CHURN_BASE = 64'h0000_0000_7A00_0000;
localparam logic [63:0] CHURN_OTHER_BASE = 64'h0000_0000_7B00_0000;
localparam logic [63:0] BREAK_BASE = 64'h0000_0000_7C00_0000;
localparam logic [63:0] ZERO_DISTANCE_BASE = 64'h0000_0000_7D00_0000;
localparam logic [63:0] ALIAS_STREAM_BASE = 64'h0000_0000_7E00_0000;
localparam logic [63:0] ALIAS_OUTLIER_ADDRESS = 64'h0000_0000_7F00_0040;
localparam logic [63:0] RUN_PAGE_STEP = 64'h1_0000;
localparam int unsigned BUFFER_LINES = 16;
localparam int unsigned BUFFERS = 20;
localparam int unsigned LONG_STREAM_LINES = 40;
localparam int unsigned CHURN_RUNS = 8;
localparam int unsigned CHURN_RUN_LENGTH = 6;
localparam int unsigned CHURN_OTHERS = 16;
localparam int unsigned USEFUL_RUN_STRIDE = 128;
localparam int unsigned ZERO_DISTANCE_RUN = 30;
localparam int unsigned ALIAS_STREAM_LINES = 64;
localparam int unsigned ALIAS_OUTLIER_PERIOD = 10;
localparam int unsigned ALIAS_CHECK_FIRST = 30;
localparam logic [31:0] BASELINE_STRIDE_DISTANCE_ZERO = 32'h0000_4202;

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
// regular run once software sets stride_distance to 0.
task automatic test_stride_distance_zero();
  /*verilator no_inline_task*/
  logic [63:0] run_base;
  longint unsigned start_edge;
  setup(CTRL_STRIDE_ONLY);

  // three runs of six break two tests and take usefulness to 0
  for (int unsigned run = 0; run < 3; run++) begin
    run_base = ZERO_DISTANCE_BASE + 64'(run) * RUN_PAGE_STEP;
    for (int unsigned access = 0; access < 6; access ++) begin
      u_core.demand(hash_cpc(PC_ZERO_DISTANCE_LOAD), run_base + 64'(access * USEFUL_RUN_STRIDE),
                    DEMAND_MISS);
      cycles(2);
    end
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
  reg_write(REG_BASELINE, BASELINE_STRIDE_DISTANCE_ZERO);

  // a long run, each access after the request for its line has had time to leave
  start_edge = edge_count;
  run_base   = ZERO_DISTANCE_BASE + 64'(3) * RUN_PAGE_STEP;
  for (int unsigned access = 0; access < ZERO_DISTANCE_RUN; access ++) begin
    u_core.demand(hash_cpc(PC_ZERO_DISTANCE_LOAD), run_base + 64'(access * USEFUL_RUN_STRIDE),
                  DEMAND_MISS);
    cycles(40);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);

  for (int unsigned access = ZERO_DISTANCE_RUN / 2; access < ZERO_DISTANCE_RUN; access ++) begin
    check(stride_request_seen(run_base + 64'(access * USEFUL_RUN_STRIDE), start_edge), $sformatf(
          "no stride request for access %0d of a regular run at stride_distance 0", access));
  end
endtask

// A load streams at stride 64 while a load on another PC with the same cPC
// reads one fixed address after every 10th access. The stream resumes after
// each outlier and reaches its candidates, so its lines must still be
// requested once the outliers have begun.
task automatic test_stride_alias_outlier();
  /*verilator no_inline_task*/
  longint unsigned start_edge;
  setup(CTRL_STRIDE_ONLY);
  check((hash_cpc(PC_ALIAS_OUTLIER_LOAD) == hash_cpc(PC_ALIAS_STREAM_LOAD
        )) && (PC_ALIAS_OUTLIER_LOAD != PC_ALIAS_STREAM_LOAD),
        "test setup: outlier PC does not share the cPC");
  start_edge = edge_count;

  for (int unsigned access = 0; access < ALIAS_STREAM_LINES; access ++) begin
    u_core.demand(hash_cpc(PC_ALIAS_STREAM_LOAD), ALIAS_STREAM_BASE + 64'(access * 64),
                  DEMAND_MISS);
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

task automatic run_usefulness_test(input string name, output logic found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "stride_buffer_runs": test_stride_buffer_runs();
    "stride_useless_reallocated": test_stride_useless_reallocated();
    "stride_two_breaks": test_stride_two_breaks();
    "stride_distance_zero": test_stride_distance_zero();
    "stride_alias_outlier": test_stride_alias_outlier();
    default: found = 1'b0;
  endcase
endtask
