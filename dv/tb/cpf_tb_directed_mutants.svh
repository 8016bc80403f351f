// tracked fill of an alias-marked entry

localparam logic [63:0] PC_LIST_ALIAS = PC_LIST_NEXT ^ 64'h1004;

task automatic test_hop_alias_marked();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] node_line;
  logic [PLINE_W-1:0] next_line;
  longint unsigned fill_edge;
  int unsigned aliases;
  setup(CTRL_CORR_ONLY);
  check((hash_cpc(PC_LIST_ALIAS) == hash_cpc(PC_LIST_NEXT)) && (hash_pctag(PC_LIST_ALIAS
        ) != hash_pctag(PC_LIST_NEXT)), "test setup: alias PC does not share the cPC");
  train_list(200, 1'b0);
  check_training();
  u_l1.auto_fill = 1'b0;

  // node 1 issued with its continuation
  trigger_list(3, list_region(1));
  node_line = u_dtlb.physical_line(list_nodes[1]);
  next_line = u_dtlb.physical_line(list_nodes[2]);
  expect_request(node_line, "list node 1");
  stop_if_failed();
  snapshot_events();

  // alias mark on the list load, then the tracked fill
  commit(PC_LIST_ALIAS, insn_ld(A7, A6, 0), 64'h40, INDEX_BASE + 64'h0800_0000);
  u_core.drain();
  cycles(20);
  fill_edge = edge_count;
  u_l1.push_fill(u_l1.prefetch_beat(node_line, REQ_CORR_DEMAND), 0);
  cycles(QUIET_CYCLES);
  check(find_transfer(next_line, fill_edge) < 0, "hop continued from an alias-marked entry");
  check(issued_after(fill_edge) == 0, $sformatf(
        "%0d requests after the tracked fill of an alias-marked entry", issued_after(fill_edge)));
  event_delta(EV_ALIAS, aliases);
  check(aliases == 1, $sformatf(
        "EV_ALIAS %0d for one tracked fill of an alias-marked entry", aliases));
endtask

// stride accuracy class from l1 feedback

localparam logic [31:0] CTRL_STRIDE_ONLY = 32'h0000_0005;
localparam logic [63:0] PC_STRIDE_LOAD = CODE_BASE + 64'h500;
localparam logic [63:0] STRIDE_BASE = 64'h0000_0000_5800_0000;
localparam int unsigned STRIDE_USED = 70;
localparam int unsigned STRIDE_LOADS = 16;
localparam int unsigned STRIDE_BATCH_ACCESSES = 6;
localparam int unsigned STRIDE_FIRST_BATCH_ISSUES = 4;
localparam int unsigned STRIDE_LATER_BATCH_ISSUES = 6;
localparam logic [63:0] STRIDE_BATCH_PAGE = 64'h1000;

// Each batch reads six lines of its own page, so no candidate crosses a page
// and every batch issues a count fixed by the training rules. The first batch
// of a load triggers at its 4th to 6th access and issues lines 15 to 18. A
// later batch breaks the stride at its first access (its load was last 16
// pages back) and triggers at its 2nd to 6th, issuing lines 13 to 18. A
// trigger reads a counter of at least its value before the batch less the
// lines of the triggers ahead of it, so a load whose counter covers the
// batch's issues is never silenced. Over the 16 loads in rotation the counters
// run as follows:
//   batches 0 to 15, 4 lines each all used: every load 8 - 4 + 8 = 12
//   batch 16, 6 lines used (issues 65 to 70): load 0 at 12 - 6 + 12 = 18
//   batches 17 to 31, unused: loads 1 to 15 at 6
//   batches 32 to 47, unused: load 0 at 12, loads 1 to 15 at 0, 256 issued
// Only load 0 then has credit, so it makes both batches of the level checks.
function automatic logic [63:0] stride_batch_pc(input int batch);
  return PC_STRIDE_LOAD + 64'(2 * (batch % STRIDE_LOADS));
endfunction

// six accesses one line apart on a page, then feedback for every new stride request
task automatic stride_batch(input logic [63:0] pc, inout logic [63:0] address, inout int seen,
                            inout int unsigned issued);
  /*verilator no_inline_task*/
  for (int unsigned i = 0; i < STRIDE_BATCH_ACCESSES; i++) begin
    u_core.demand(hash_cpc(pc), address + 64'(i * 64), DEMAND_MISS);
    cycles(2);
  end
  address += STRIDE_BATCH_PAGE;
  u_core.drain();
  cycles(40);
  while (seen < u_l1.transfers.size()) begin
    if (!u_l1.transfers[seen].cancel && (u_l1.transfers[seen].requester == REQ_STRIDE)) begin
      feedback_queue[0].push_back(
          u_l1.feedback_event(
          u_l1.transfers[seen].pline, (issued < STRIDE_USED) ? FEEDBACK_USED : FEEDBACK_UNUSED_EVICT
          ));
      issued++;
    end
    seen++;
  end
  cycles(20);
endtask

// requests of one batch at one pressure, all at the expected level
task automatic stride_level_check(input logic [63:0] pc, inout logic [63:0] address, inout int seen,
                                  input logic [PRESSURE_W-1:0] pressure, input cpf_level_e expected,
                                  input string what);
  /*verilator no_inline_task*/
  int unsigned issued;
  int first;
  mem_cpf_pressure_s0 = pressure;
  cycles(4);
  first  = u_l1.transfers.size();
  issued = 0;
  stride_batch(pc, address, seen, issued);
  check(issued != 0, $sformatf("%s: no stride request", what));
  for (int i = first; i < u_l1.transfers.size(); i++) begin
    if (!u_l1.transfers[i].cancel && (u_l1.transfers[i].requester == REQ_STRIDE)) begin
      check(u_l1.transfers[i].level == expected, $sformatf(
            "%s: stride request for line 0x%013h at level %0d",
            what,
            u_l1.transfers[i].pline,
            u_l1.transfers[i].level
            ));
    end
  end
endtask

task automatic test_accuracy_stride_used();
  /*verilator no_inline_task*/
  logic [63:0] address;
  int seen;
  int unsigned issued;
  int unsigned batch_start;
  int unsigned expected;
  int batch;
  logic [STRIDE_LOADS-1:0] load_seen;
  setup(CTRL_STRIDE_ONLY);
  u_l1.auto_fill = 1'b0;
  load_seen = '0;
  for (int load = 0; load < STRIDE_LOADS; load++) begin
    load_seen[load_id_of(stride_batch_pc(load))] = 1'b1;
  end
  check(&load_seen, "test setup: the batch loads share a load ID");
  address = STRIDE_BASE;
  seen = 0;
  issued = 0;

  // one issue window, 70 used and the rest evicted unused
  for (batch = 0; (batch < 64) && (issued < 256); batch++) begin
    batch_start = issued;
    stride_batch(stride_batch_pc(batch), address, seen, issued);
    expected = (batch < STRIDE_LOADS) ? STRIDE_FIRST_BATCH_ISSUES : STRIDE_LATER_BATCH_ISSUES;
    check(issued - batch_start == expected, $sformatf(
          "batch %0d: %0d stride requests, not %0d", batch, issued - batch_start, expected));
  end
  $display("%s measured %0d stride requests, %0d reported used", test_name, issued, STRIDE_USED);
  check(issued >= 256, $sformatf("%0d stride requests for one issue window", issued));
  stop_if_failed();

  // 70 of 256 is MID: demoted to l2 at pressure 2, l1 at pressure 0
  stride_level_check(stride_batch_pc(0), address, seen, 2'd2, LEVEL_L2, "MID stride at pressure 2");
  stride_level_check(stride_batch_pc(0), address, seen, 2'd0, LEVEL_L1, "MID stride at pressure 0");
endtask

task automatic run_mutant_test(input string name, output logic found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "hop_alias_marked": test_hop_alias_marked();
    "accuracy_stride_used": test_accuracy_stride_used();
    default: found = 1'b0;
  endcase
endtask
