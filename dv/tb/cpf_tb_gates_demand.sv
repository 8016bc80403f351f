// Written without the design package, so that Icarus runs it on the netlist
// and Verilator on the RTL with the same stimulus. Record layouts are spelled
// out as field widths in the order of the packed structs of the package.
`timescale 1ns / 1ps

module cpf_tb_gates_demand;

  localparam int unsigned COMMIT_WIDTH = 8;
  localparam int unsigned LANES_PER_CYCLE = 4;
  localparam int unsigned LATENCY_LIMIT = 12;
  localparam int unsigned REQUEST_TIMEOUT = 200;
  localparam int unsigned QUIET_CYCLES = 100;
  localparam int unsigned TRAIN_ITERATIONS = 300;
  localparam int unsigned QUEUE_DEPTH = 4096;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  // field widths
  localparam int unsigned XLEN = 64;
  localparam int unsigned PA_W = 56;
  localparam int unsigned LINE_W = 512;
  localparam int unsigned LINE_OFF_W = 6;
  localparam int unsigned PLINE_W = PA_W - LINE_OFF_W;
  localparam int unsigned PAGE_OFF_W = 12;
  localparam int unsigned SV48_VA_W = 48;
  localparam int unsigned VPN_W = SV48_VA_W - PAGE_OFF_W;
  localparam int unsigned PPN_W = PA_W - PAGE_OFF_W;
  localparam int unsigned REG_W = 5;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned PRIV_W = 2;
  localparam int unsigned CPC_W = 10;
  localparam int unsigned REQUESTER_W = 3;
  localparam int unsigned LOAD_ID_W = 7;
  localparam int unsigned PRESSURE_W = 2;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // record widths
  localparam int unsigned COMMIT_REC_W = 2 + XLEN + 32 + 3 * REG_W + XLEN + XLEN + PRIV_W + ASID_W;
  localparam int unsigned DEMAND_REC_W = CPC_W + XLEN + 2;
  localparam int unsigned FILL_REC_W = LINE_W + PLINE_W + 1 + 1 + REQUESTER_W + 1 + 2 +
      LINE_OFF_W + CPC_W + ASID_W + PRIV_W;
  localparam int unsigned TLB_REQ_W = VPN_W + ASID_W + PRIV_W;
  localparam int unsigned TLB_RSP_W = 2 + PPN_W;
  localparam int unsigned REQUEST_W = PLINE_W + 1 + REQUESTER_W + LOAD_ID_W + ASID_W;
  localparam int unsigned FEEDBACK_W = 1 + REQUESTER_W + LOAD_ID_W;

  // encodings
  localparam logic [1:0] REC_INSN = 2'd0;
  localparam logic [1:0] REC_CONTEXT_SWITCH = 2'd3;
  localparam logic [1:0] DEMAND_MISS = 2'd1;
  localparam logic [1:0] FILL_FROM_MEMORY = 2'd2;
  localparam logic [1:0] TLB_HIT = 2'd0;
  localparam logic [REQUESTER_W-1:0] REQ_CORR_DEMAND = 3'd0;
  localparam logic [PRIV_W-1:0] PRIV_U = 2'd0;
  localparam logic [PRIV_W-1:0] PRIV_M = 2'd3;
  localparam logic [ASID_W-1:0] ASID_A = 16'h0011;

  // registers
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_EPOCH = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_EVENT = 12'h100;
  localparam logic [31:0] CTRL_CORR_ONLY = 32'h0000_0003;
  localparam int unsigned EV_ISSUED = 27;
  localparam int unsigned EV_EDGE_WRITTEN = 30;

  // integer registers
  localparam logic [REG_W-1:0] A0 = 5'd10;
  localparam logic [REG_W-1:0] A1 = 5'd11;
  localparam logic [REG_W-1:0] A2 = 5'd12;
  localparam logic [REG_W-1:0] A3 = 5'd13;
  localparam logic [REG_W-1:0] A4 = 5'd14;
  localparam logic [REG_W-1:0] A5 = 5'd15;
  localparam logic [REG_W-1:0] A6 = 5'd16;

  // synthetic gather loop, as in the directed testbench
  localparam logic [63:0] CODE_BASE = 64'h0000_0000_0001_0000;
  localparam logic [63:0] INDEX_BASE = 64'h0000_0000_2000_0000;
  localparam logic [63:0] TARGET_BASE = 64'h0000_0000_4000_0000;
  localparam logic [63:0] SAMPLE_BASE = 64'h0000_0000_1000_0000;
  localparam logic [63:0] PC_GATHER_SETUP = CODE_BASE + 64'h000;
  localparam logic [63:0] PC_GATHER_ROOT = CODE_BASE + 64'h010;
  localparam logic [63:0] PC_GATHER_SHIFT = CODE_BASE + 64'h018;
  localparam logic [63:0] PC_GATHER_ADD = CODE_BASE + 64'h01C;
  localparam logic [63:0] PC_GATHER_TARGET = CODE_BASE + 64'h020;
  localparam logic [63:0] PC_GATHER_STEP = CODE_BASE + 64'h024;
  localparam logic [63:0] PC_GATHER_BRANCH = CODE_BASE + 64'h028;
  localparam logic [PPN_W-1:0] PPN_OFFSET = 44'h0_0000_8000;

  // index word of the trigger line, above every index of the training loop
  localparam logic [63:0] TRIGGER_INDEX = 64'h0000_0000_0001_2345;
  localparam logic [63:0] TRIGGER_POINTER = INDEX_BASE + 64'h0100_0040;

  logic clk;
  logic rst_n;
  logic [COMMIT_WIDTH-1:0] core_cpf_commit_valid_s0;
  logic [COMMIT_WIDTH*COMMIT_REC_W-1:0] core_cpf_commit_s0;
  logic [1:0] l1_cpf_demand_valid_s0;
  logic [2*DEMAND_REC_W-1:0] l1_cpf_demand_s0;
  logic l1_cpf_fill_valid_s0;
  logic [FILL_REC_W-1:0] l1_cpf_fill_s0;
  wire cpf_dtlb_req_valid_s10;
  logic dtlb_cpf_req_ready_s10;
  wire [TLB_REQ_W-1:0] cpf_dtlb_req_s10;
  logic dtlb_cpf_rsp_valid_s11;
  logic [TLB_RSP_W-1:0] dtlb_cpf_rsp_s11;
  wire cpf_l1_req_valid_s12;
  logic l1_cpf_req_ready_s12;
  wire [REQUEST_W-1:0] cpf_l1_req_s12;
  wire cpf_l1_req_cancel_s12;
  logic l1_cpf_feedback_valid_s0;
  logic [FEEDBACK_W-1:0] l1_cpf_feedback_s0;
  logic l2_cpf_feedback_valid_s0;
  logic [FEEDBACK_W-1:0] l2_cpf_feedback_s0;
  logic [PRESSURE_W-1:0] mem_cpf_pressure_s0;
  logic apb_cpf_psel_s0;
  logic apb_cpf_penable_s0;
  logic apb_cpf_pwrite_s0;
  logic [APB_ADDR_W-1:0] apb_cpf_paddr_s0;
  logic [APB_DATA_W-1:0] apb_cpf_pwdata_s0;
  wire [APB_DATA_W-1:0] cpf_apb_prdata_s0;
  wire cpf_apb_pready_s0;
  wire cpf_apb_pslverr_s0;

  cpf_top u_dut (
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

  // record queues of the core model
  logic [COMMIT_REC_W-1:0] commit_queue[QUEUE_DEPTH];
  logic [DEMAND_REC_W-1:0] demand_queue[QUEUE_DEPTH];
  int unsigned commit_head;
  int unsigned commit_tail;
  int unsigned demand_head;
  int unsigned demand_tail;

  logic [ASID_W-1:0] core_asid;
  logic [PRIV_W-1:0] core_priv;
  logic [31:0] random_state;
  int unsigned cycle_count;
  int unsigned error_count;

  // fill beat and dtlb response queued for the next cycle
  logic fill_pending;
  logic [FILL_REC_W-1:0] fill_beat;
  logic probe_accepted;
  logic [VPN_W-1:0] probe_vpn;

  // request seen in the current cycle
  logic request_seen;
  logic [PLINE_W-1:0] request_line;
  logic [REQUESTER_W-1:0] request_requester;
  logic [ASID_W-1:0] request_asid;
  logic request_cancel;
  logic apb_ready;
  logic apb_slverr;
  logic [APB_DATA_W-1:0] apb_rdata;

  // clock, 2 ns period
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("gates_demand: FAIL watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  function automatic logic [31:0] next_random(input logic [31:0] state);
    logic [31:0] value;
    value = state ^ (state << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    return value;
  endfunction

  function automatic logic [CPC_W-1:0] hash_cpc(input logic [63:0] pc);
    return pc[10:1] ^ pc[20:11] ^ pc[30:21] ^ pc[40:31] ^ {3'b000, pc[47:41]};
  endfunction

  function automatic logic [PLINE_W-1:0] physical_line(input logic [63:0] address);
    logic [PPN_W-1:0] ppn;
    ppn = {{(PPN_W - VPN_W) {1'b0}}, address[SV48_VA_W-1:PAGE_OFF_W]} + PPN_OFFSET;
    return {ppn, address[PAGE_OFF_W-1:LINE_OFF_W]};
  endfunction

  // rv64 encodings
  function automatic logic [31:0] insn_i(input logic [6:0] opcode, input logic [2:0] funct3,
                                         input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1,
                                         input logic [11:0] imm);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] insn_ld(input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1);
    return insn_i(7'b0000011, 3'd3, rd, rs1, 12'd0);
  endfunction

  function automatic logic [31:0] insn_addi(input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1,
                                            input logic [11:0] imm);
    return insn_i(7'b0010011, 3'd0, rd, rs1, imm);
  endfunction

  function automatic logic [31:0] insn_slli(input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1,
                                            input logic [5:0] shamt);
    return insn_i(7'b0010011, 3'd1, rd, rs1, {6'd0, shamt});
  endfunction

  function automatic logic [31:0] insn_add(input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1,
                                           input logic [REG_W-1:0] rs2);
    return {7'b0000000, rs2, rs1, 3'd0, rd, 7'b0110011};
  endfunction

  function automatic logic [31:0] insn_lui(input logic [REG_W-1:0] rd, input logic [19:0] upper);
    return {upper, rd, 7'b0110111};
  endfunction

  function automatic logic [31:0] insn_bne(input logic [REG_W-1:0] rs1, input logic [REG_W-1:0] rs2,
                                           input logic [12:0] imm);
    return {imm[12], imm[10:5], rs2, rs1, 3'd1, imm[4:1], imm[11], 7'b1100011};
  endfunction

  // core model
  task automatic push_commit(input logic [1:0] kind, input logic [63:0] pc, input logic [31:0] word,
                             input logic [63:0] value, input logic [63:0] addr);
    logic [REG_W-1:0] rd;
    logic [REG_W-1:0] rs1;
    logic [REG_W-1:0] rs2;
    rd = (kind == REC_INSN) ? word[11:7] : '0;
    rs1 = (kind == REC_INSN) ? word[19:15] : '0;
    rs2 = (kind == REC_INSN) ? word[24:20] : '0;
    commit_queue[commit_tail%QUEUE_DEPTH] = {
      kind, pc, word, rd, rs1, rs2, value, addr, core_priv, core_asid
    };
    commit_tail++;
  endtask

  task automatic commit(input logic [63:0] pc, input logic [31:0] word, input logic [63:0] value,
                        input logic [63:0] addr);
    push_commit(REC_INSN, pc, word, value, addr);
  endtask

  task automatic start_context(input logic [ASID_W-1:0] asid, input logic [PRIV_W-1:0] priv);
    core_asid = asid;
    core_priv = priv;
    push_commit(REC_CONTEXT_SWITCH, 64'h0000_0000_0000_0100, 32'h0000_0073, '0, '0);
  endtask

  task automatic demand(input logic [CPC_W-1:0] cpc, input logic [63:0] addr,
                        input logic [1:0] outcome);
    demand_queue[demand_tail%QUEUE_DEPTH] = {cpc, addr, outcome};
    demand_tail++;
  endtask

  // One rising edge. The caller sets its inputs before the call, the core,
  // DTLB and fill inputs are driven here, and the outputs are read once they
  // have settled ahead of the edge, so that both simulators order events alike.
  task automatic cycle();
    core_cpf_commit_valid_s0 = '0;
    core_cpf_commit_s0 = '0;
    for (int lane = 0; lane < LANES_PER_CYCLE; lane++) begin
      if (commit_head != commit_tail) begin
        core_cpf_commit_valid_s0[lane] = 1'b1;
        core_cpf_commit_s0[lane*COMMIT_REC_W+:COMMIT_REC_W] = commit_queue[commit_head%QUEUE_DEPTH];
        commit_head++;
      end
    end

    l1_cpf_demand_valid_s0 = '0;
    l1_cpf_demand_s0 = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (demand_head != demand_tail) begin
        l1_cpf_demand_valid_s0[lane] = 1'b1;
        l1_cpf_demand_s0[lane*DEMAND_REC_W+:DEMAND_REC_W] = demand_queue[demand_head%QUEUE_DEPTH];
        demand_head++;
      end
    end

    // a probe accepted at one edge is answered at the next
    dtlb_cpf_rsp_valid_s11 = probe_accepted;
    dtlb_cpf_rsp_s11 = probe_accepted ?
        {TLB_HIT, {{(PPN_W - VPN_W) {1'b0}}, probe_vpn} + PPN_OFFSET} : '0;

    l1_cpf_fill_valid_s0 = fill_pending;
    l1_cpf_fill_s0 = fill_pending ? fill_beat : '0;
    fill_pending = 1'b0;

    #0.5;
    if ($isunknown(
            cpf_dtlb_req_valid_s10
        ) || $isunknown(
            cpf_l1_req_valid_s12
        ) || $isunknown(
            cpf_apb_pready_s0
        )) begin
      $display("gates_demand: FAIL a valid or ready output is unknown before edge %0d",
               cycle_count + 1);
      $fatal(1);
    end
    probe_accepted = cpf_dtlb_req_valid_s10 && dtlb_cpf_req_ready_s10;
    probe_vpn = cpf_dtlb_req_s10[TLB_REQ_W-1-:VPN_W];
    request_seen = cpf_l1_req_valid_s12;
    request_line = cpf_l1_req_s12[REQUEST_W-1-:PLINE_W];
    request_requester = cpf_l1_req_s12[ASID_W+LOAD_ID_W+:REQUESTER_W];
    request_asid = cpf_l1_req_s12[ASID_W-1:0];
    request_cancel = cpf_l1_req_cancel_s12;
    apb_ready = cpf_apb_pready_s0;
    apb_slverr = cpf_apb_pslverr_s0;
    apb_rdata = cpf_apb_prdata_s0;

    @(posedge clk);
    cycle_count++;
    @(negedge clk);
  endtask

  task automatic cycles(input int unsigned count);
    repeat (count) cycle();
  endtask

  task automatic drain();
    while ((commit_head != commit_tail) || (demand_head != demand_tail)) cycle();
    cycle();
  endtask

  // apb3: setup, then access until PREADY
  task automatic apb_transfer(input logic write, input logic [APB_ADDR_W-1:0] offset,
                              input logic [APB_DATA_W-1:0] wdata,
                              output logic [APB_DATA_W-1:0] rdata);
    apb_cpf_psel_s0 = 1'b1;
    apb_cpf_penable_s0 = 1'b0;
    apb_cpf_pwrite_s0 = write;
    apb_cpf_paddr_s0 = offset;
    apb_cpf_pwdata_s0 = wdata;
    cycle();
    apb_cpf_penable_s0 = 1'b1;
    cycle();
    while (!apb_ready) cycle();
    rdata = apb_rdata;
    if (apb_slverr !== 1'b0) begin
      $display("gates_demand: error PSLVERR at offset 0x%03h", offset);
      error_count++;
    end
    apb_cpf_psel_s0 = 1'b0;
    apb_cpf_penable_s0 = 1'b0;
    apb_cpf_pwrite_s0 = 1'b0;
    apb_cpf_paddr_s0 = '0;
    apb_cpf_pwdata_s0 = '0;
  endtask

  task automatic reg_write(input logic [APB_ADDR_W-1:0] offset, input logic [31:0] data);
    logic [31:0] unused;
    apb_transfer(1'b1, offset, data, unused);
  endtask

  task automatic read_event(input int unsigned code, output logic [31:0] data);
    apb_transfer(1'b0, REG_EVENT + APB_ADDR_W'(4 * code), '0, data);
  endtask

  // one epoch of demand misses of the root and the target selects both
  task automatic train_sample();
    reg_write(REG_EPOCH, (32'd15 << 16) | 32'd16);
    for (int round = 0; round < 8; round++) begin
      demand(hash_cpc(PC_GATHER_ROOT), SAMPLE_BASE + 64'(round) * 64'h1_0040, DEMAND_MISS);
      demand(hash_cpc(PC_GATHER_TARGET), SAMPLE_BASE + 64'(round) * 64'h1_0040 + 64'h8000_0000,
             DEMAND_MISS);
    end
    drain();
    cycles(QUIET_CYCLES);
    reg_write(REG_EPOCH, (32'd15 << 16) | 32'h0000_FFFF);
  endtask

  // ld a0,0(a1); slli a2,a0,3; add a3,a2,a4; ld a5,0(a3); addi a1,a1,64; bne a1,a6
  task automatic gather_iteration(input int unsigned index, input logic [63:0] value);
    logic [63:0] pointer;
    logic [63:0] scaled;
    logic [63:0] target;
    pointer = INDEX_BASE + 64'(index) * 64;
    scaled = value << 3;
    target = TARGET_BASE + scaled;
    random_state = next_random(random_state);
    commit(PC_GATHER_ROOT, insn_ld(A0, A1), value, pointer);
    commit(PC_GATHER_SHIFT, insn_slli(A2, A0, 6'd3), scaled, '0);
    commit(PC_GATHER_ADD, insn_add(A3, A2, A4), target, '0);
    commit(PC_GATHER_TARGET, insn_ld(A5, A3), {32'd0, random_state}, target);
    commit(PC_GATHER_STEP, insn_addi(A1, A1, 12'd64), pointer + 64, '0);
    commit(PC_GATHER_BRANCH, insn_bne(A1, A6, -13'sd24), '0, '0);
  endtask

  task automatic train_gather();
    logic [63:0] value;
    train_sample();
    commit(PC_GATHER_SETUP, insn_lui(A4, TARGET_BASE[31:12]), TARGET_BASE, '0);
    commit(PC_GATHER_SETUP + 4, insn_lui(A1, INDEX_BASE[31:12]), INDEX_BASE, '0);
    commit(PC_GATHER_SETUP + 8, insn_lui(A6, 20'hFFFFF), 64'hFFFF_FFFF_FFFF_F000, '0);
    for (int unsigned i = 0; i < TRAIN_ITERATIONS; i++) begin
      random_state = next_random(random_state);
      value = 64'd512 + 64'(random_state % 32'd7680);
      gather_iteration(i, value);
    end
    drain();
    cycles(2 * QUIET_CYCLES);
  endtask

  initial begin
    logic [31:0] data;
    logic [PLINE_W-1:0] trigger_line;
    logic [PLINE_W-1:0] expected_line;
    int unsigned fill_cycle;
    int unsigned present_cycle;
    int unsigned latency;
    logic found;

    commit_head = 0;
    commit_tail = 0;
    demand_head = 0;
    demand_tail = 0;
    core_asid = '0;
    core_priv = PRIV_M;
    random_state = 32'h1234_5678;
    cycle_count = 0;
    error_count = 0;
    fill_pending = 1'b0;
    fill_beat = '0;
    probe_accepted = 1'b0;
    probe_vpn = '0;
    core_cpf_commit_valid_s0 = '0;
    core_cpf_commit_s0 = '0;
    l1_cpf_demand_valid_s0 = '0;
    l1_cpf_demand_s0 = '0;
    l1_cpf_fill_valid_s0 = 1'b0;
    l1_cpf_fill_s0 = '0;
    dtlb_cpf_req_ready_s10 = 1'b1;
    dtlb_cpf_rsp_valid_s11 = 1'b0;
    dtlb_cpf_rsp_s11 = '0;
    l1_cpf_req_ready_s12 = 1'b1;
    l1_cpf_feedback_valid_s0 = 1'b0;
    l1_cpf_feedback_s0 = '0;
    l2_cpf_feedback_valid_s0 = 1'b0;
    l2_cpf_feedback_s0 = '0;
    mem_cpf_pressure_s0 = '0;
    apb_cpf_psel_s0 = 1'b0;
    apb_cpf_penable_s0 = 1'b0;
    apb_cpf_pwrite_s0 = 1'b0;
    apb_cpf_paddr_s0 = '0;
    apb_cpf_pwdata_s0 = '0;

    // reset, released between edges
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    @(negedge clk);
    cycles(5);
    rst_n = 1'b1;
    cycles(3);

    // correlation engine only, trained on the gather loop
    reg_write(REG_CTRL, CTRL_CORR_ONLY);
    start_context(ASID_A, PRIV_U);
    train_gather();
    read_event(EV_EDGE_WRITTEN, data);
    $display("gates_demand: training wrote %0d correlation edges by cycle %0d", data, cycle_count);
    if (data == 0) begin
      $display("gates_demand: error training recorded no correlation edge");
      error_count++;
    end

    // demand beat of the root whose index word is TRIGGER_INDEX
    trigger_line = physical_line(TRIGGER_POINTER);
    expected_line = physical_line(TARGET_BASE + (TRIGGER_INDEX << 3));
    fill_beat = '0;
    fill_beat[FILL_REC_W-1-:LINE_W] = {{(LINE_W - 64) {1'b0}}, TRIGGER_INDEX};
    fill_beat[FILL_REC_W-LINE_W-1-:PLINE_W] = trigger_line;
    fill_beat[FILL_REC_W-LINE_W-PLINE_W-1] = 1'b1;
    fill_beat[LINE_OFF_W+CPC_W+ASID_W+PRIV_W+:2] = FILL_FROM_MEMORY;
    fill_beat[ASID_W+PRIV_W+:CPC_W] = hash_cpc(PC_GATHER_ROOT);
    fill_beat[PRIV_W+:ASID_W] = ASID_A;
    fill_beat[PRIV_W-1:0] = PRIV_U;
    fill_pending = 1'b1;
    cycle();
    fill_cycle = cycle_count;

    // the edge that raises valid is one before the first edge that samples it
    found = 1'b0;
    present_cycle = 0;
    for (int unsigned i = 0; (i < REQUEST_TIMEOUT) && !found; i++) begin
      cycle();
      if (request_seen) begin
        $display(
            "gates_demand: cycle %0d request line 0x%013h requester %0d asid 0x%04h cancel %0d",
            cycle_count - fill_cycle, request_line, request_requester, request_asid,
            request_cancel);
        if (request_line == expected_line) begin
          found = 1'b1;
          present_cycle = cycle_count;
        end
      end
    end

    if (!found) begin
      $display("gates_demand: error no request for line 0x%013h within %0d cycles", expected_line,
               REQUEST_TIMEOUT);
      error_count++;
    end else begin
      latency = present_cycle - 1 - fill_cycle;
      $display("gates_demand: request for line 0x%013h, fill-to-request latency %0d cycles",
               request_line, latency);
      if (latency > LATENCY_LIMIT) begin
        $display("gates_demand: error latency %0d cycles, limit %0d", latency, LATENCY_LIMIT);
        error_count++;
      end
      if ((request_requester != REQ_CORR_DEMAND) || (request_asid != ASID_A) ||
          request_cancel) begin
        $display("gates_demand: error request carries requester %0d, asid 0x%04h, cancel %0d",
                 request_requester, request_asid, request_cancel);
        error_count++;
      end
    end

    cycles(QUIET_CYCLES);
    read_event(EV_ISSUED, data);
    $display("gates_demand: %0d requests issued by cycle %0d", data, cycle_count);

    if (error_count != 0) begin
      $display("gates_demand: FAIL %0d errors", error_count);
      $fatal(1);
    end
    $display("gates_demand: PASS");
    $finish;
  end

endmodule
