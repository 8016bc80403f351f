// detector timing pinned so that the reference model allows one count

localparam int unsigned BUSY_ROUNDS = 4;
localparam int unsigned BUSY_USES = 3;
localparam int unsigned BUSY_INSIDE = 5;
localparam int unsigned BUSY_SPACING = 20;
localparam int unsigned SPENT_SPACING = 3;
localparam int unsigned TREE_WINDOW = 128;

// the model's range for a counter must be the single value the block counted
task automatic check_model_exact(input cpf_event_e code);
  /*verilator no_inline_task*/
  int unsigned value;
  longint low;
  longint high;
  read_event(code, value);
  if (u_refmodel.event_bounds(int'(code), low, high) == 0) begin
    fail($sformatf("the reference model does not compare %s", code.name()));
  end else begin
    check((low == high) && (low == longint'(value)), $sformatf(
          "reference model allows %s from %0d to %0d, the block counted %0d",
          code.name(),
          low,
          high,
          value
          ));
  end
endtask

// One round is a list load that roots a tree and five more inside its 128-record window, with
// nops between them. The window ends on a nop, or on a load of a PC that is no candidate when
// close_on_load is set.
task automatic list_round(inout logic [63:0] node, input logic close_on_load,
                          input int unsigned spacing = BUSY_SPACING);
  /*verilator no_inline_task*/
  int unsigned records;
  records = 0;
  for (int load = 0; load <= BUSY_INSIDE; load++) begin
    if (load > 0) begin
      commit_filler(spacing);
      records += spacing;
    end
    commit(PC_LIST_NEXT, insn_ld(A0, A0, 8), node + 64'h1040, node + 8);
    node += 64'h1040;
    records++;
  end
  if (close_on_load) begin
    commit_filler(TREE_WINDOW - records - 1);
    commit(PC_FILLER + 64'h80, insn_ld(T0, A0, 0), 64'h1, node);
  end else begin
    commit_filler(TREE_WINDOW - records);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
endtask

task automatic start_list_rounds(input int unsigned use_count, output logic [63:0] node);
  /*verilator no_inline_task*/
  logic [CPC_W-1:0] cpcs[$];
  cpf_outcome_e outcomes[$];
  setup(CTRL_CORR_ONLY);
  cpcs = '{hash_cpc(PC_LIST_NEXT)};
  outcomes = '{DEMAND_MISS};
  train_sample(cpcs, outcomes, use_count);
  snapshot_events();
  node = NODE_BASE;
  commit(PC_LIST_NEXT - 4, insn_lui(A0, node[31:12]), node, '0);
endtask

// The rounds are far apart, past the detector's idle bound, so the model knows every opening.
// A trigger needs a nonzero use count, so the loads after the root that spends the last use
// are no triggers, and the fourth round triggers nothing.
task automatic test_trigger_busy();
  /*verilator no_inline_task*/
  logic [63:0] node;
  int unsigned busy;
  int unsigned trees;
  start_list_rounds(BUSY_USES, node);
  for (int round = 0; round < BUSY_ROUNDS; round++) list_round(node, 1'b0);

  event_delta(EV_TRIGGER_BUSY, busy);
  event_delta(EV_TREE_RECORDED, trees);
  check(busy == (BUSY_USES - 1) * BUSY_INSIDE, $sformatf(
        "EV_TRIGGER_BUSY %0d for %0d triggers inside open trees",
        busy,
        (BUSY_USES - 1) * BUSY_INSIDE
        ));
  check(trees == BUSY_USES, $sformatf(
        "EV_TREE_RECORDED %0d for %0d opened trees", trees, BUSY_USES));
  check_model_exact(EV_TRIGGER_BUSY);
  check_model_exact(EV_TREE_RECORDED);
endtask

// The root spends the only use, and the next five loads follow it one commit cycle apart at
// four lanes a cycle, so none of them is a trigger and none is counted busy.
task automatic test_trigger_spent();
  /*verilator no_inline_task*/
  logic [63:0] node;
  int unsigned busy;
  int unsigned trees;
  start_list_rounds(1, node);
  list_round(node, 1'b0, SPENT_SPACING);

  event_delta(EV_TRIGGER_BUSY, busy);
  event_delta(EV_TREE_RECORDED, trees);
  check(busy == 0, $sformatf(
        "EV_TRIGGER_BUSY %0d for loads after the root that spent the last use", busy));
  check(trees == 1, $sformatf("EV_TREE_RECORDED %0d for one opened tree", trees));
  check_model_exact(EV_TRIGGER_BUSY);
  check_model_exact(EV_TREE_RECORDED);
endtask

// Every load of a round after its root is a target child of the load before it, so each tree
// writes five edges, whether its window ends on a nop or on a load, and its entry then starts
// the walk from a demand beat.
task automatic test_tree_close_edges();
  /*verilator no_inline_task*/
  logic [63:0] node;
  logic [63:0] walk[$];
  int unsigned edges;
  int unsigned trees;
  start_list_rounds(15, node);

  list_round(node, 1'b0);
  list_round(node, 1'b0);
  event_delta(EV_TREE_RECORDED, trees);
  event_delta(EV_EDGE_WRITTEN, edges);
  check(trees == 2, $sformatf("EV_TREE_RECORDED %0d for two windows ending on a nop", trees));
  check(edges == 2 * BUSY_INSIDE, $sformatf(
        "EV_EDGE_WRITTEN %0d for two windows ending on a nop, each with %0d target children",
        edges,
        BUSY_INSIDE
        ));

  list_round(node, 1'b1);
  event_delta(EV_TREE_RECORDED, trees);
  event_delta(EV_EDGE_WRITTEN, edges);
  check(trees == 3, $sformatf("EV_TREE_RECORDED %0d after a third window ending on a load", trees));
  check(edges == 3 * BUSY_INSIDE, $sformatf(
        "EV_EDGE_WRITTEN %0d after a third window ending on a load", edges));
  print_events();

  trigger_list(3, list_region(1));
  walk = list_nodes;
  expect_request(u_dtlb.physical_line(walk[1]), "demand beat of a recorded list producer");
endtask

task automatic run_model_test(input string name, output logic found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "trigger_busy": test_trigger_busy();
    "tree_close_edges": test_tree_close_edges();
    "trigger_spent": test_trigger_spent();
    default: found = 1'b0;
  endcase
endtask
