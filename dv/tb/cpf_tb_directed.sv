module cpf_tb_directed
  import cpf_pkg::*;
  import cpf_tb_directed_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT,
    parameter int unsigned CT_ENTRIES   = CT_ENTRIES_DEFAULT,
    parameter int unsigned NODE_ENTRIES = NODE_ENTRIES_DEFAULT
);

  import "DPI-C" function int cpf_tb_header_reg(
    input  int offset,
    output int reset_value,
    output int writable,
    output int access
  );

  localparam int unsigned ACCESS_RW = 0;
  localparam int unsigned ACCESS_RO = 1;
  localparam int unsigned ACCESS_WO = 2;
  localparam int unsigned LATENCY_LIMIT = 12;
  localparam int unsigned REQUEST_TIMEOUT = 200;
  localparam int unsigned QUIET_CYCLES = 100;

  // program counters of the synthetic loops
  localparam logic [63:0] PC_GATHER_SETUP = CODE_BASE + 64'h000;
  localparam logic [63:0] PC_GATHER_ROOT = CODE_BASE + 64'h010;
  localparam logic [63:0] PC_GATHER_OVERWRITE = CODE_BASE + 64'h014;
  localparam logic [63:0] PC_GATHER_SHIFT = CODE_BASE + 64'h018;
  localparam logic [63:0] PC_GATHER_ADD = CODE_BASE + 64'h01C;
  localparam logic [63:0] PC_GATHER_TARGET = CODE_BASE + 64'h020;
  localparam logic [63:0] PC_GATHER_STEP = CODE_BASE + 64'h024;
  localparam logic [63:0] PC_GATHER_BRANCH = CODE_BASE + 64'h028;
  localparam logic [63:0] PC_LIST_VAL = CODE_BASE + 64'h100;
  localparam logic [63:0] PC_LIST_NEXT = CODE_BASE + 64'h104;
  localparam logic [63:0] PC_LIST_BRANCH = CODE_BASE + 64'h108;
  localparam logic [63:0] PC_HOP_ROOT = CODE_BASE + 64'h200;
  localparam logic [63:0] PC_HOP_SHIFT = CODE_BASE + 64'h204;
  localparam logic [63:0] PC_HOP_ADD = CODE_BASE + 64'h208;
  localparam logic [63:0] PC_HOP_BRANCH = CODE_BASE + 64'h20C;
  localparam logic [63:0] PC_FILLER = CODE_BASE + 64'h300;

  // flipping pc bits 2 and 12 keeps the cpc and changes the tag
  localparam logic [63:0] PC_ALIAS = PC_GATHER_ROOT ^ 64'h1004;

  logic clk;
  logic rst_n;

  logic [COMMIT_WIDTH-1:0] core_cpf_commit_valid_s0;
  cpf_commit_t [COMMIT_WIDTH-1:0] core_cpf_commit_s0;
  logic [1:0] l1_cpf_demand_valid_s0;
  cpf_demand_t [1:0] l1_cpf_demand_s0;
  logic l1_cpf_fill_valid_s0;
  cpf_fill_t l1_cpf_fill_s0;
  logic cpf_dtlb_req_valid_s10;
  logic dtlb_cpf_req_ready_s10;
  cpf_tlb_req_t cpf_dtlb_req_s10;
  logic dtlb_cpf_rsp_valid_s11;
  cpf_tlb_rsp_t dtlb_cpf_rsp_s11;
  logic cpf_l1_req_valid_s12;
  logic l1_cpf_req_ready_s12;
  cpf_request_t cpf_l1_req_s12;
  logic cpf_l1_req_cancel_s12;
  logic l1_cpf_feedback_valid_s0;
  cpf_feedback_t l1_cpf_feedback_s0;
  logic l2_cpf_feedback_valid_s0;
  cpf_feedback_t l2_cpf_feedback_s0;
  logic [PRESSURE_W-1:0] mem_cpf_pressure_s0;
  logic apb_cpf_psel_s0;
  logic apb_cpf_penable_s0;
  logic apb_cpf_pwrite_s0;
  logic [APB_ADDR_W-1:0] apb_cpf_paddr_s0;
  logic [APB_DATA_W-1:0] apb_cpf_pwdata_s0;
  logic [APB_DATA_W-1:0] cpf_apb_prdata_s0;
  logic cpf_apb_pready_s0;
  logic cpf_apb_pslverr_s0;

  string test_name;
  string fail_reason;
  longint unsigned edge_count;
  longint unsigned watchdog_cycles;
  logic [63:0] gather_base;
  logic [ASID_W-1:0] run_asid;
  logic [PRIV_W-1:0] run_priv;
  int unsigned trigger_serial;
  int unsigned event_snapshot[NUM_EVENTS];
  logic [63:0] list_nodes[$];

  cpf_top #(
      .COMMIT_WIDTH(COMMIT_WIDTH),
      .CT_ENTRIES  (CT_ENTRIES),
      .NODE_ENTRIES(NODE_ENTRIES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .core_cpf_commit_valid_s0(core_cpf_commit_valid_s0),
      .core_cpf_commit_s0(core_cpf_commit_s0),
      .l1_cpf_demand_valid_s0(l1_cpf_demand_valid_s0),
      .l1_cpf_demand_s0(l1_cpf_demand_s0),
      .l1_cpf_fill_valid_s0(l1_cpf_fill_valid_s0),
      .l1_cpf_fill_s0(l1_cpf_fill_s0),
      .cpf_dtlb_req_valid_s10(cpf_dtlb_req_valid_s10),
      .dtlb_cpf_req_ready_s10(dtlb_cpf_req_ready_s10),
      .cpf_dtlb_req_s10(cpf_dtlb_req_s10),
      .dtlb_cpf_rsp_valid_s11(dtlb_cpf_rsp_valid_s11),
      .dtlb_cpf_rsp_s11(dtlb_cpf_rsp_s11),
      .cpf_l1_req_valid_s12(cpf_l1_req_valid_s12),
      .l1_cpf_req_ready_s12(l1_cpf_req_ready_s12),
      .cpf_l1_req_s12(cpf_l1_req_s12),
      .cpf_l1_req_cancel_s12(cpf_l1_req_cancel_s12),
      .l1_cpf_feedback_valid_s0(l1_cpf_feedback_valid_s0),
      .l1_cpf_feedback_s0(l1_cpf_feedback_s0),
      .l2_cpf_feedback_valid_s0(l2_cpf_feedback_valid_s0),
      .l2_cpf_feedback_s0(l2_cpf_feedback_s0),
      .mem_cpf_pressure_s0(mem_cpf_pressure_s0),
      .apb_cpf_psel_s0(apb_cpf_psel_s0),
      .apb_cpf_penable_s0(apb_cpf_penable_s0),
      .apb_cpf_pwrite_s0(apb_cpf_pwrite_s0),
      .apb_cpf_paddr_s0(apb_cpf_paddr_s0),
      .apb_cpf_pwdata_s0(apb_cpf_pwdata_s0),
      .cpf_apb_prdata_s0(cpf_apb_prdata_s0),
      .cpf_apb_pready_s0(cpf_apb_pready_s0),
      .cpf_apb_pslverr_s0(cpf_apb_pslverr_s0)
  );

  cpf_tb_monitor #(
      .COMMIT_WIDTH(COMMIT_WIDTH)
  ) u_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .core_cpf_commit_valid_s0(core_cpf_commit_valid_s0),
      .core_cpf_commit_s0(core_cpf_commit_s0),
      .l1_cpf_demand_valid_s0(l1_cpf_demand_valid_s0),
      .l1_cpf_demand_s0(l1_cpf_demand_s0),
      .l1_cpf_fill_valid_s0(l1_cpf_fill_valid_s0),
      .l1_cpf_fill_s0(l1_cpf_fill_s0),
      .cpf_dtlb_req_valid_s10(cpf_dtlb_req_valid_s10),
      .dtlb_cpf_req_ready_s10(dtlb_cpf_req_ready_s10),
      .cpf_dtlb_req_s10(cpf_dtlb_req_s10),
      .dtlb_cpf_rsp_valid_s11(dtlb_cpf_rsp_valid_s11),
      .dtlb_cpf_rsp_s11(dtlb_cpf_rsp_s11),
      .cpf_l1_req_valid_s12(cpf_l1_req_valid_s12),
      .l1_cpf_req_ready_s12(l1_cpf_req_ready_s12),
      .cpf_l1_req_s12(cpf_l1_req_s12),
      .cpf_l1_req_cancel_s12(cpf_l1_req_cancel_s12),
      .l1_cpf_feedback_valid_s0(l1_cpf_feedback_valid_s0),
      .l1_cpf_feedback_s0(l1_cpf_feedback_s0),
      .l2_cpf_feedback_valid_s0(l2_cpf_feedback_valid_s0),
      .l2_cpf_feedback_s0(l2_cpf_feedback_s0),
      .mem_cpf_pressure_s0(mem_cpf_pressure_s0),
      .apb_cpf_psel_s0(apb_cpf_psel_s0),
      .apb_cpf_penable_s0(apb_cpf_penable_s0),
      .apb_cpf_pwrite_s0(apb_cpf_pwrite_s0),
      .apb_cpf_paddr_s0(apb_cpf_paddr_s0),
      .apb_cpf_pwdata_s0(apb_cpf_pwdata_s0),
      .cpf_apb_prdata_s0(cpf_apb_prdata_s0),
      .cpf_apb_pready_s0(cpf_apb_pready_s0),
      .cpf_apb_pslverr_s0(cpf_apb_pslverr_s0)
  );

  cpf_tb_refmodel #(
      .COMMIT_WIDTH(COMMIT_WIDTH),
      .CT_ENTRIES  (CT_ENTRIES),
      .NODE_ENTRIES(NODE_ENTRIES)
  ) u_refmodel (
      .*
  );

  cpf_tb_directed_core #(
      .COMMIT_WIDTH(COMMIT_WIDTH)
  ) u_core (
      .clk(clk),
      .core_cpf_commit_valid_s0(core_cpf_commit_valid_s0),
      .core_cpf_commit_s0(core_cpf_commit_s0),
      .l1_cpf_demand_valid_s0(l1_cpf_demand_valid_s0),
      .l1_cpf_demand_s0(l1_cpf_demand_s0)
  );

  cpf_tb_directed_dtlb u_dtlb (
      .clk(clk),
      .cpf_dtlb_req_valid_s10(cpf_dtlb_req_valid_s10),
      .dtlb_cpf_req_ready_s10(dtlb_cpf_req_ready_s10),
      .cpf_dtlb_req_s10(cpf_dtlb_req_s10),
      .dtlb_cpf_rsp_valid_s11(dtlb_cpf_rsp_valid_s11),
      .dtlb_cpf_rsp_s11(dtlb_cpf_rsp_s11)
  );

  cpf_tb_directed_l1 u_l1 (
      .clk(clk),
      .cpf_l1_req_valid_s12(cpf_l1_req_valid_s12),
      .l1_cpf_req_ready_s12(l1_cpf_req_ready_s12),
      .cpf_l1_req_s12(cpf_l1_req_s12),
      .cpf_l1_req_cancel_s12(cpf_l1_req_cancel_s12),
      .l1_cpf_fill_valid_s0(l1_cpf_fill_valid_s0),
      .l1_cpf_fill_s0(l1_cpf_fill_s0)
  );

  cpf_tb_directed_apb u_apb (
      .clk(clk),
      .apb_cpf_psel_s0(apb_cpf_psel_s0),
      .apb_cpf_penable_s0(apb_cpf_penable_s0),
      .apb_cpf_pwrite_s0(apb_cpf_pwrite_s0),
      .apb_cpf_paddr_s0(apb_cpf_paddr_s0),
      .apb_cpf_pwdata_s0(apb_cpf_pwdata_s0),
      .cpf_apb_prdata_s0(cpf_apb_prdata_s0),
      .cpf_apb_pready_s0(cpf_apb_pready_s0),
      .cpf_apb_pslverr_s0(cpf_apb_pslverr_s0)
  );

  // clock, 533 MHz rounded to a 2 ns period
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) edge_count <= edge_count + 1;

  initial begin
    mem_cpf_pressure_s0 = '0;
  end

  // feedback events, one a cycle on each level
  cpf_feedback_t feedback_queue[2][$];

  always @(posedge clk) begin
    if (feedback_queue[0].size() != 0) begin
      l1_cpf_feedback_valid_s0 <= 1'b1;
      l1_cpf_feedback_s0 <= feedback_queue[0].pop_front();
    end else begin
      l1_cpf_feedback_valid_s0 <= 1'b0;
      l1_cpf_feedback_s0 <= '0;
    end
    if (feedback_queue[1].size() != 0) begin
      l2_cpf_feedback_valid_s0 <= 1'b1;
      l2_cpf_feedback_s0 <= feedback_queue[1].pop_front();
    end else begin
      l2_cpf_feedback_valid_s0 <= 1'b0;
      l2_cpf_feedback_s0 <= '0;
    end
  end

  // Tasks are kept out of line, because copying each task's body into every
  // caller made the test process one C++ function of half a million lines.
  // They read and drive testbench signals, which Verilator reports as IMPURE.
  // verilator lint_off IMPURE

  // result reporting
  function automatic void fail(input string reason);
    if (fail_reason == "") fail_reason = reason;
    $display("%s: check failed at edge %0d: %s", test_name, edge_count, reason);
  endfunction

  function automatic void check(input logic condition, input string reason);
    if (!condition) fail(reason);
  endfunction

  // The model checks its drop counts against all 37 counters, read once the
  // block has gone quiet. A test that has already failed skips the reads,
  // because the watchdog can end it in the middle of an APB access.
  task automatic finish_test();
    /*verilator no_inline_task*/
    logic [31:0] data;
    if (fail_reason == "") begin
      cycles(QUIET_CYCLES);
      for (int code = 0; code < NUM_EVENTS; code++) begin
        reg_read(reg_event(cpf_event_e'(code)), data);
      end

      // the model takes the last read at the edge that ends it
      cycles(1);
    end
    u_refmodel.finish_check();
    if ((fail_reason == "") && (u_monitor.error_count != 0)) begin
      fail($sformatf(
           "monitor reported %0d errors, first: %s", u_monitor.error_count, u_monitor.first_error));
    end
    if ((fail_reason == "") && (u_refmodel.error_count != 0)) begin
      fail($sformatf(
           "reference model reported %0d errors, first: %s",
           u_refmodel.error_count,
           u_refmodel.first_error
           ));
    end
    if (fail_reason == "") begin
      $display("%s: PASS", test_name);
      $finish;
    end else begin
      $display("%s: FAIL %s", test_name, fail_reason);
      $fatal(1, "test failed");
    end
  endtask

  task automatic stop_if_failed();
    /*verilator no_inline_task*/
    if (fail_reason != "") finish_test();
  endtask

  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 400000;
    repeat (watchdog_cycles) @(posedge clk);
    fail($sformatf("watchdog expired after %0d cycles", watchdog_cycles));
    finish_test();
  end

  task automatic cycles(input int unsigned count);
    /*verilator no_inline_task*/
    repeat (count) @(posedge clk);
  endtask

  // edge at which a record pushed now is sampled, pushes happen between edges
  function automatic longint unsigned sample_edge_of_push();
    return edge_count + 2;
  endfunction

  task automatic apply_reset(input int unsigned hold_cycles);
    /*verilator no_inline_task*/
    @(posedge clk);
    #0.3;
    rst_n = 1'b0;
    u_core.clear();
    u_l1.clear();
    u_dtlb.pending.delete();
    u_dtlb.pending_due.delete();
    u_dtlb.response_delay = 0;
    feedback_queue[0].delete();
    feedback_queue[1].delete();
    u_dtlb.probe_log.delete();
    u_core.set_context('0, PRIV_M);

    // a request or probe taken at the first edge of the reset is void for the block
    @(posedge clk);
    #0.1;
    u_l1.clear();
    u_dtlb.pending.delete();
    u_dtlb.pending_due.delete();
    u_dtlb.probe_log.delete();
    cycles(hold_cycles - 1);
    @(negedge clk);
    rst_n = 1'b1;
    cycles(2);
    @(negedge clk);
  endtask

  // register access
  task automatic reg_write(input logic [APB_ADDR_W-1:0] offset, input logic [31:0] data);
    /*verilator no_inline_task*/
    logic slverr;
    u_apb.write(offset, data, slverr);
    check(!slverr, $sformatf("PSLVERR on write of 0x%08h to 0x%03h", data, offset));
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] offset, output logic [31:0] data);
    /*verilator no_inline_task*/
    logic slverr;
    u_apb.read(offset, data, slverr);
    check(!slverr, $sformatf("PSLVERR on read of 0x%03h", offset));
  endtask

  task automatic read_event(input cpf_event_e code, output int unsigned value);
    /*verilator no_inline_task*/
    logic [31:0] data;
    reg_read(reg_event(code), data);
    value = data;
  endtask

  task automatic snapshot_events();
    /*verilator no_inline_task*/
    for (int code = 0; code < NUM_EVENTS; code++) begin
      read_event(cpf_event_e'(code), event_snapshot[code]);
    end
  endtask

  task automatic event_delta(input cpf_event_e code, output int unsigned delta);
    /*verilator no_inline_task*/
    int unsigned value;
    read_event(code, value);
    delta = value - event_snapshot[code];
  endtask

  task automatic print_events();
    /*verilator no_inline_task*/
    int unsigned value;
    string line;
    line = "";
    for (int code = 0; code < NUM_EVENTS; code++) begin
      read_event(cpf_event_e'(code), value);
      if (value != 0) line = {line, $sformatf(" %s=%0d", cpf_event_e'(code), value)};
    end
    $display("%s: counters%s", test_name, line);
  endtask

  // header and specification views of one register
  function automatic logic header_reg(input int unsigned offset, output logic [31:0] reset_value,
                                      output logic [31:0] writable, output int unsigned access);
    int   reset_word;
    int   mask_word;
    int   kind;
    logic found;
    found = cpf_tb_header_reg(int'(offset), reset_word, mask_word, kind) != 0;
    reset_value = reset_word;
    writable = mask_word;
    access = kind;
    return found;
  endfunction

  // offsets the register table of the specification maps
  function automatic logic spec_mapped(input int unsigned offset);
    if (offset[1:0] != 2'b00) return 1'b0;
    if (offset <= REG_COUNTER_CLEAR) return 1'b1;
    if ((offset >= REG_WIN_BASE_LO) && (offset < REG_WIN_BASE_LO + 16 * NUM_WINDOWS)) return 1'b1;
    if ((offset >= REG_EVENT) && (offset < REG_EVENT + 4 * NUM_EVENTS)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic check_registers_at_reset();
    /*verilator no_inline_task*/
    logic [31:0] expected;
    logic [31:0] writable;
    logic [31:0] data;
    int unsigned access;
    logic slverr;
    logic mapped;
    for (int unsigned offset = 0; offset < 4096; offset += 4) begin
      mapped = header_reg(offset, expected, writable, access);
      if (mapped != spec_mapped(offset)) begin
        fail($sformatf("header and specification disagree on offset 0x%03h", offset));
      end else if (mapped) begin
        u_apb.read(APB_ADDR_W'(offset), data, slverr);
        if (slverr) begin
          fail($sformatf("PSLVERR reading mapped offset 0x%03h", offset));
        end else if (data !== expected) begin
          fail($sformatf(
               "offset 0x%03h reads 0x%08h after reset, header reset value 0x%08h",
               offset,
               data,
               expected
               ));
        end
      end
    end
  endtask

  // synthetic program helpers
  task automatic commit(input logic [63:0] pc, input logic [31:0] word, input logic [63:0] value,
                        input logic [63:0] addr);
    /*verilator no_inline_task*/
    u_core.insn(pc, word, word[11:7], word[19:15], word[24:20], value, addr);
  endtask

  task automatic commit_filler(input int unsigned count);
    /*verilator no_inline_task*/
    for (int unsigned i = 0; i < count; i++) begin
      commit(PC_FILLER + 64'(4 * (i % 16)), insn_nop(), '0, '0);
    end
  endtask

  // one epoch of demand misses selects the given loads as targets, then epochs stop
  task automatic train_sample(input logic [CPC_W-1:0] cpcs[$], input cpf_outcome_e outcomes[$],
                              input int unsigned use_count = 15);
    /*verilator no_inline_task*/
    reg_write(REG_EPOCH, (32'(use_count) << 16) | 32'(8 * cpcs.size()));
    for (int round = 0; round < 8; round++) begin
      foreach (cpcs[i]) begin
        u_core.demand(cpcs[i], 64'h0000_0000_1000_0000 + 64'($urandom_range(1 << 20)) * 64,
                      outcomes[i]);
      end
    end
    u_core.drain();
    cycles(QUIET_CYCLES);
    reg_write(REG_EPOCH, (32'(use_count) << 16) | 32'h0000_FFFF);
  endtask

  task automatic start_context(input logic [ASID_W-1:0] asid, input logic [PRIV_W-1:0] priv);
    /*verilator no_inline_task*/
    run_asid = asid;
    run_priv = priv;
    u_core.event_record(REC_CONTEXT_SWITCH, asid, priv);
  endtask

  task automatic check_training();
    /*verilator no_inline_task*/
    int unsigned edges;
    print_events();
    read_event(EV_EDGE_WRITTEN, edges);
    if (edges == 0) begin
      fail("training recorded no correlation edge (EV_EDGE_WRITTEN is 0)");
      finish_test();
    end
  endtask

  // ld a0,0(a1); slli a2,a0,3; add a3,a2,a4; ld a5,0(a3); addi a1,a1,64; bne a1,a6
  task automatic gather_iteration(input int unsigned index, input logic [63:0] value,
                                  input logic overwrite);
    /*verilator no_inline_task*/
    logic [63:0] pointer;
    logic [63:0] scaled;
    logic [63:0] target;
    pointer = INDEX_BASE + 64'(index) * 64;
    scaled  = overwrite ? 64'h0000_0000_0001_0000 : value << 3;
    target  = gather_base + scaled;
    commit(PC_GATHER_ROOT, insn_ld(A0, A1, 0), value, pointer);
    if (overwrite) commit(PC_GATHER_OVERWRITE, insn_lui(A0, 20'h00002), 64'h2000, '0);
    commit(PC_GATHER_SHIFT, insn_slli(A2, A0, 3), scaled, '0);
    commit(PC_GATHER_ADD, insn_add(A3, A2, A4), target, '0);
    commit(PC_GATHER_TARGET, insn_ld(A5, A3, 0), 64'($urandom), target);
    commit(PC_GATHER_STEP, insn_addi(A1, A1, 64), pointer + 64, '0);
    commit(PC_GATHER_BRANCH, insn_bne(A1, A6, -24), '0, '0);
  endtask

  task automatic set_gather_base(input logic [63:0] base);
    /*verilator no_inline_task*/
    gather_base = base;
    commit(PC_GATHER_SETUP, insn_lui(A4, base[31:12]), base, '0);
  endtask

  task automatic train_gather(input logic [63:0] base, input int unsigned iterations,
                              input logic friendly, input logic overwrite);
    /*verilator no_inline_task*/
    logic [CPC_W-1:0] cpcs[$];
    cpf_outcome_e outcomes[$];
    cpcs = '{hash_cpc(PC_GATHER_ROOT), hash_cpc(PC_GATHER_TARGET)};
    outcomes = '{friendly ? DEMAND_PREFETCH_HIT : DEMAND_MISS, DEMAND_MISS};
    train_sample(cpcs, outcomes);
    set_gather_base(base);
    commit(PC_GATHER_SETUP + 4, insn_lui(A1, INDEX_BASE[31:12]), INDEX_BASE, '0);
    commit(PC_GATHER_SETUP + 8, insn_lui(A6, 20'hFFFFF), 64'hFFFF_FFFF_FFFF_F000, '0);
    for (int unsigned i = 0; i < iterations; i++) begin
      gather_iteration(i, 64'($urandom_range(8191, 512)), overwrite);
    end
    u_core.drain();
    cycles(2 * QUIET_CYCLES);
  endtask

  task automatic setup(input logic [31:0] ctrl);
    /*verilator no_inline_task*/
    apply_reset(5);
    reg_write(REG_CTRL, ctrl);
    u_core.lanes_per_cycle = (COMMIT_WIDTH < 4) ? COMMIT_WIDTH : 4;
    start_context(ASID_A, PRIV_U);
    trigger_serial = 0;
  endtask

  // a demand beat of the gather root whose index word is value; returns the expected line
  task automatic trigger_gather(input logic [63:0] value, output logic [PLINE_W-1:0] expected);
    /*verilator no_inline_task*/
    logic [63:0] pointer;
    logic [PLINE_W-1:0] pline;
    trigger_serial++;
    pointer = INDEX_BASE + 64'h0100_0000 + 64'(trigger_serial) * 64;
    pline   = u_dtlb.physical_line(pointer);
    u_l1.write_word({pline, 6'd0}, value);
    u_l1.push_fill(u_l1.demand_beat(pline, '0, hash_cpc(PC_GATHER_ROOT), run_asid, run_priv), 0);
    expected = u_dtlb.physical_line(gather_base + (value << 3));
  endtask

  function automatic logic [63:0] fresh_index();
    return 64'($urandom_range(1 << 24, 1 << 12));
  endfunction

  // first issued transfer of a line after an edge, or -1
  function automatic int find_transfer(input logic [PLINE_W-1:0] pline,
                                       input longint unsigned after_edge);
    foreach (u_l1.transfers[i]) begin
      if ((u_l1.transfers[i].pline == pline) && !u_l1.transfers[i].cancel &&
          (u_l1.transfers[i].accept_edge > after_edge)) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int count_transfers(input logic [PLINE_W-1:0] pline,
                                         input longint unsigned after_edge);
    int count;
    count = 0;
    foreach (u_l1.transfers[i]) begin
      if ((u_l1.transfers[i].pline == pline) && !u_l1.transfers[i].cancel &&
          (u_l1.transfers[i].accept_edge > after_edge)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int issued_after(input longint unsigned after_edge);
    int count;
    count = 0;
    foreach (u_l1.transfers[i]) begin
      if (!u_l1.transfers[i].cancel && (u_l1.transfers[i].accept_edge > after_edge)) count++;
    end
    return count;
  endfunction

  // first edge at which a request for the line was presented, or 0 on timeout
  task automatic wait_presented(input logic [PLINE_W-1:0] pline, input int unsigned timeout,
                                output longint unsigned present_edge);
    /*verilator no_inline_task*/
    present_edge = 0;
    for (int unsigned i = 0; i < timeout; i++) begin
      @(posedge clk);
      if (cpf_l1_req_valid_s12 && (cpf_l1_req_s12.pline == pline)) begin
        present_edge = edge_count + 1;
        break;
      end
    end
  endtask

  task automatic expect_request(input logic [PLINE_W-1:0] pline, input string what);
    /*verilator no_inline_task*/
    int index;
    index = -1;
    for (int unsigned i = 0; (i < REQUEST_TIMEOUT) && (index < 0); i++) begin
      @(posedge clk);
      index = find_transfer(pline, 0);
    end
    check(index >= 0, $sformatf(
          "%s: no request for line 0x%013h within %0d cycles", what, pline, REQUEST_TIMEOUT));
  endtask

  task automatic expect_no_request(input logic [PLINE_W-1:0] pline, input longint unsigned after,
                                   input string what);
    /*verilator no_inline_task*/
    cycles(QUIET_CYCLES);
    check(find_transfer(pline, after) < 0, $sformatf(
          "%s: request for line 0x%013h issued", what, pline));
  endtask

  // linked list in memory, next pointer at offset 8
  task automatic build_list(input int unsigned length, input logic [63:0] region);
    /*verilator no_inline_task*/
    logic [63:0] node;
    list_nodes.delete();
    for (int unsigned i = 0; i <= length; i++) begin
      node = region + 64'(i) * 64'h1040;
      list_nodes.push_back(node);
    end
    for (int unsigned i = 0; i < length; i++) begin
      u_l1.write_word({u_dtlb.physical_line(list_nodes[i]), 6'd8}, list_nodes[i+1]);
      u_l1.write_word({u_dtlb.physical_line(list_nodes[i]), 6'd0}, 64'(i));
    end
  endtask

  // ld a5,0(a0) optional; ld a0,8(a0); bne a0,zero
  task automatic train_list(input int unsigned iterations, input logic with_value,
                            input logic value_target = 1'b0);
    /*verilator no_inline_task*/
    logic [CPC_W-1:0] cpcs[$];
    cpf_outcome_e outcomes[$];
    cpcs = '{hash_cpc(PC_LIST_NEXT)};
    outcomes = '{DEMAND_MISS};
    if (value_target) begin
      cpcs.push_back(hash_cpc(PC_LIST_VAL));
      outcomes.push_back(DEMAND_MISS);
    end

    // p->val comes first in the loop, so a small use count lets p->next root the later trees
    train_sample(cpcs, outcomes, value_target ? 2 : 15);
    build_list(iterations, NODE_BASE);
    commit(PC_LIST_VAL - 4, insn_lui(A0, list_nodes[0][31:12]), list_nodes[0], '0);
    for (int unsigned i = 0; i < iterations; i++) begin
      if (with_value) commit(PC_LIST_VAL, insn_ld(A5, A0, 0), 64'(i), list_nodes[i]);
      commit(PC_LIST_NEXT, insn_ld(A0, A0, 8), list_nodes[i+1], list_nodes[i] + 8);
      commit(PC_LIST_BRANCH, insn_bne(A0, X0, with_value ? -8 : -4), '0, '0);
    end
    u_core.drain();
    cycles(2 * QUIET_CYCLES);
  endtask

  // demand beat of the list producer at the head of a fresh list
  task automatic trigger_list(input int unsigned length, input logic [63:0] region);
    /*verilator no_inline_task*/
    logic [PLINE_W-1:0] pline;
    build_list(length, region);
    pline = u_dtlb.physical_line(list_nodes[0]);
    u_l1.push_fill(u_l1.demand_beat(pline, 6'd8, hash_cpc(PC_LIST_NEXT), run_asid, run_priv), 0);
  endtask

  function automatic logic [63:0] list_region(input int unsigned serial);
    return NODE_BASE + 64'h0100_0000 + 64'(serial) * 64'h0010_0000;
  endfunction

  // self-feeding table walk: ld t0,0(a0); slli t1,t0,6; add a0,t1,a4
  function automatic logic [63:0] hop_entry(input logic [63:0] index);
    return TABLE_BASE + (index << 6);
  endfunction

  task automatic train_hop(input int unsigned iterations);
    /*verilator no_inline_task*/
    logic [CPC_W-1:0] cpcs[$];
    cpf_outcome_e outcomes[$];
    logic [63:0] index;
    logic [63:0] next;
    cpcs = '{hash_cpc(PC_HOP_ROOT)};
    outcomes = '{DEMAND_MISS};
    train_sample(cpcs, outcomes);
    commit(PC_HOP_ROOT - 4, insn_lui(A4, TABLE_BASE[31:12]), TABLE_BASE, '0);
    index = 1;
    commit(PC_HOP_ROOT - 8, insn_addi(A0, A4, 64), hop_entry(index), '0);
    for (int unsigned i = 0; i < iterations; i++) begin
      next = 64'($urandom_range(4095, 1));
      commit(PC_HOP_ROOT, insn_ld(T0, A0, 0), next, hop_entry(index));
      commit(PC_HOP_SHIFT, insn_slli(T1, T0, 6), next << 6, '0);
      commit(PC_HOP_ADD, insn_add(A0, T1, A4), hop_entry(next), '0);
      commit(PC_HOP_BRANCH, insn_bne(T0, X0, -12), '0, '0);
      index = next;
    end
    u_core.drain();
    cycles(2 * QUIET_CYCLES);
  endtask

  `include "cpf_tb_directed_coverage.svh"
  `include "cpf_tb_directed_revision.svh"
  `include "cpf_tb_directed_baseline.svh"
  `include "cpf_tb_directed_tests.svh"
  `include "cpf_tb_directed_mutants.svh"
  `include "cpf_tb_directed_demanded.svh"
  `include "cpf_tb_directed_random.svh"
  `include "cpf_tb_directed_model.svh"
  `include "cpf_tb_directed_shadow.svh"
  `include "cpf_tb_directed_usefulness.svh"
  `include "cpf_tb_directed_hop.svh"
  `include "cpf_tb_directed_lead.svh"
  `include "cpf_tb_directed_table.svh"
  `include "cpf_tb_directed_early.svh"

  // a falling edge before the first clock edge resets every flop, whatever its random start
  initial begin
    logic found;
    rst_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
    fail_reason = "";
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "none";
      fail("no +TEST given");
      finish_test();
    end
    run_random_test(test_name, found);
    if (!found) run_mutant_test(test_name, found);
    if (!found) run_demanded_test(test_name, found);
    if (!found) run_model_test(test_name, found);
    if (!found) run_shadow_test(test_name, found);
    if (!found) run_usefulness_test(test_name, found);
    if (!found) run_hop_test(test_name, found);
    if (!found) run_lead_test(test_name, found);
    if (!found) run_table_test(test_name, found);
    if (!found) run_early_test(test_name, found);
    if (!found) run_test(test_name);
    finish_test();
  end

endmodule
