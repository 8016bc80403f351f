// detector timing pinned so that the reference model allows one count

localparam int unsigned BUSY_ROUNDS = 4;
localparam int unsigned BUSY_USES = 3;
localparam int unsigned BUSY_INSIDE = 5;
localparam int unsigned BUSY_SPACING = 20;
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

// Each round's first load opens a tree, and its other loads fall inside the 128-record window,
// so they are busy. The rounds are far apart, past the detector's idle bound, so the model
// knows every opening. The fourth round finds the use count spent and triggers nothing.
task automatic test_trigger_busy();
  /*verilator no_inline_task*/
  logic [CPC_W-1:0] cpcs[$];
  cpf_outcome_e outcomes[$];
  logic [63:0] node;
  int unsigned records;
  int unsigned busy;
  int unsigned trees;
  setup(CTRL_CORR_ONLY);
  cpcs = '{hash_cpc(PC_LIST_NEXT)};
  outcomes = '{DEMAND_MISS};
  train_sample(cpcs, outcomes, BUSY_USES);
  snapshot_events();

  node = NODE_BASE;
  commit(PC_LIST_NEXT - 4, insn_lui(A0, node[31:12]), node, '0);
  for (int round = 0; round < BUSY_ROUNDS; round++) begin
    records = 0;
    for (int load = 0; load <= BUSY_INSIDE; load++) begin
      if (load > 0) begin
        commit_filler(BUSY_SPACING);
        records += BUSY_SPACING;
      end
      commit(PC_LIST_NEXT, insn_ld(A0, A0, 8), node + 64'h1040, node + 8);
      node += 64'h1040;
      records++;
    end
    commit_filler(TREE_WINDOW - records);
    u_core.drain();
    cycles(QUIET_CYCLES);
  end

  event_delta(EV_TRIGGER_BUSY, busy);
  event_delta(EV_TREE_RECORDED, trees);
  check(busy == BUSY_USES * BUSY_INSIDE, $sformatf(
        "EV_TRIGGER_BUSY %0d for %0d triggers inside open trees", busy, BUSY_USES * BUSY_INSIDE));
  check(trees == BUSY_USES, $sformatf(
        "EV_TREE_RECORDED %0d for %0d opened trees", trees, BUSY_USES));
  check_model_exact(EV_TRIGGER_BUSY);
  check_model_exact(EV_TREE_RECORDED);
endtask

task automatic run_model_test(input string name, output logic found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "trigger_busy": test_trigger_busy();
    default: found = 1'b0;
  endcase
endtask
