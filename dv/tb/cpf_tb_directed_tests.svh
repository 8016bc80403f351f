// reset

task automatic test_reset_alone();
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic slverr;
  longint unsigned release_edge;
  apply_reset(5);
  check_registers_at_reset();

  // a read set up during reset completes only after the synchronized release
  @(posedge clk);
  #0.3;
  rst_n = 1'b0;
  cycles(3);
  fork
    u_apb.read(REG_THETA, data, slverr);
  join_none
  cycles(4);
  check(!cpf_apb_pready_s0, "PREADY high during reset");
  @(negedge clk);
  rst_n = 1'b1;
  release_edge = edge_count;
  wait (!u_apb.busy);
  check(u_apb.complete_edge == release_edge + 4, $sformatf(
        "read in progress at release completed at edge %0d, expected %0d",
        u_apb.complete_edge,
        release_edge + 4
        ));
  check(!slverr && (data == 32'h0020_0404), $sformatf(
        "read in progress at release returned 0x%08h", data));
  cycles(4);
  check_registers_at_reset();
endtask

task automatic test_reset_mid_traffic();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  int unsigned value;
  setup(CTRL_ALL);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  u_l1.ready_mode = u_l1.READY_NEVER;
  for (int i = 0; i < 6; i++) begin
    trigger_gather(fresh_index(), expected);
    cycles(3);
  end
  for (int i = 0; i < 40; i++) u_core.demand(10'h155, 64'h3000_0000 + 64'(i) * 64, DEMAND_MISS);
  cycles(14);
  check(cpf_l1_req_valid_s12, "no request presented before the reset");

  // assertion mid-cycle, the outputs held until the next edge
  @(posedge clk);
  #0.7;
  rst_n = 1'b0;
  #0.1;
  check(cpf_l1_req_valid_s12, "request withdrawn between clock edges");
  @(posedge clk);
  #0.1;
  check(!cpf_l1_req_valid_s12 && !cpf_dtlb_req_valid_s10 && !cpf_apb_pready_s0,
        "outputs not idle after the first edge after the reset");
  u_core.clear();
  u_l1.clear();
  u_dtlb.pending.delete();
  cycles(8);
  @(negedge clk);
  rst_n = 1'b1;
  u_l1.ready_mode = u_l1.READY_ALWAYS;
  cycles(3);
  check_registers_at_reset();

  // tables are empty after reset
  run_asid = ASID_A;
  run_priv = PRIV_U;
  u_core.event_record(REC_CONTEXT_SWITCH, ASID_A, PRIV_U);
  trigger_gather(fresh_index(), expected);
  cycles(QUIET_CYCLES);
  check(u_l1.issued_count() == 0, "request issued after reset from pre-reset training");
  read_event(EV_CHAIN_START, value);
  check(value == 0, $sformatf("EV_CHAIN_START %0d after reset with empty tables", value));
endtask

// inputs sampled at the second edge after release are ignored, at the third they are seen
task automatic test_first_access_after_reset();
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic slverr;
  int unsigned busy_before;
  int unsigned busy_after;
  logic [63:0] pc_ignored;
  logic [63:0] pc_seen;
  logic [PLINE_W-1:0] pline;
  pc_ignored = CODE_BASE + 64'h400;
  pc_seen = CODE_BASE + 64'h480;

  @(posedge clk);
  #0.3;
  rst_n = 1'b0;
  u_core.clear();
  u_l1.clear();
  cycles(5);
  @(negedge clk);
  rst_n = 1'b1;

  // driven at the first edge, sampled at the second
  u_core.event_record(REC_CONTEXT_SWITCH, ASID_B, PRIV_U);
  u_core.demand(hash_cpc(pc_ignored), 64'h1100_0000, DEMAND_MISS);
  u_core.demand(hash_cpc(pc_ignored), 64'h1100_1000, DEMAND_MISS);
  pline = u_dtlb.physical_line(64'h1100_2000);
  u_l1.push_fill(u_l1.demand_beat(pline, '0, hash_cpc(pc_ignored), ASID_B, PRIV_U), 0);
  fork
    u_apb.read(REG_ID, data, slverr);
  join_none
  @(negedge clk);

  // driven at the second edge, sampled at the third
  u_core.demand(hash_cpc(pc_seen), 64'h1200_0000, DEMAND_MISS);
  u_core.demand(hash_cpc(pc_seen), 64'h1200_1000, DEMAND_MISS);
  wait (!u_apb.busy);
  check(!slverr && (data == 32'h4350_4601), $sformatf(
        "ID read in the first sampled cycle returned 0x%08h", data));
  check(u_apb.wait_cycles == 1, $sformatf(
        "%0d wait states for an access set up in reset, expected 1", u_apb.wait_cycles));
  reg_write(REG_CTRL, CTRL_CORR_ONLY);

  // fill the default epoch of 2048 accesses
  for (int i = 0; i < 2; i++) begin
    u_core.demand(hash_cpc(pc_ignored), 64'h1100_3000 + 64'(i) * 64'h1000, DEMAND_MISS);
    u_core.demand(hash_cpc(pc_seen), 64'h1200_3000 + 64'(i) * 64'h1000, DEMAND_MISS);
  end
  for (int i = 0; i < 2042; i++) begin
    u_core.demand(hash_cpc(CODE_BASE + 64'h500), 64'h1300_0000 + 64'($urandom_range(1 << 20)) * 64,
                  DEMAND_HIT);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);

  // a second root while a tree is open counts EV_TRIGGER_BUSY only for a candidate
  run_asid = ASID_B;
  run_priv = PRIV_U;
  read_event(EV_TRIGGER_BUSY, busy_before);
  commit(pc_ignored, insn_ld(A0, A1, 0), 64'h10, 64'h1100_4000);
  commit(pc_ignored, insn_ld(A0, A1, 0), 64'h10, 64'h1100_4000);
  commit_filler(140);
  u_core.drain();
  cycles(QUIET_CYCLES);
  read_event(EV_TRIGGER_BUSY, busy_after);
  check(busy_after == busy_before,
        "demand accesses sampled at the second edge after release were counted");
  commit(pc_seen, insn_ld(A0, A1, 0), 64'h10, 64'h1200_4000);
  commit(pc_seen, insn_ld(A0, A1, 0), 64'h10, 64'h1200_4000);
  commit_filler(140);
  u_core.drain();
  cycles(QUIET_CYCLES);
  read_event(EV_TRIGGER_BUSY, busy_before);
  check(busy_before == busy_after + 1, $sformatf(
        "demand accesses sampled at the third edge after release were not seen (EV_TRIGGER_BUSY %0d -> %0d)",
        busy_after,
        busy_before
        ));
endtask

typedef struct packed {
  logic request_valid;
  cpf_request_t request;
  logic request_cancel;
  logic probe_valid;
  cpf_tlb_req_t probe;
  logic apb_ready;
  logic apb_error;
  logic [APB_DATA_W-1:0] apb_data;
} reset_outputs_t;

function automatic reset_outputs_t reset_outputs();
  reset_outputs_t outputs;
  outputs.request_valid = cpf_l1_req_valid_s12;
  outputs.request = cpf_l1_req_s12;
  outputs.request_cancel = cpf_l1_req_cancel_s12;
  outputs.probe_valid = cpf_dtlb_req_valid_s10;
  outputs.probe = cpf_dtlb_req_s10;
  outputs.apb_ready = cpf_apb_pready_s0;
  outputs.apb_error = cpf_apb_pslverr_s0;
  outputs.apb_data = cpf_apb_prdata_s0;
  return outputs;
endfunction

function automatic logic outputs_idle();
  return !cpf_l1_req_valid_s12 && !cpf_l1_req_cancel_s12 && !cpf_dtlb_req_valid_s10 &&
      !cpf_apb_pready_s0 && !cpf_apb_pslverr_s0 && (cpf_apb_prdata_s0 == '0);
endfunction

// Drops rst_n now, between two edges. No output may move before the next edge (edge r), and
// every output must be idle from it to the release, which comes hold_cycles edges later.
task automatic reset_between_edges(input string what, input int unsigned hold_cycles,
                                   output longint unsigned reset_edge,
                                   output longint unsigned release_edge);
  /*verilator no_inline_task*/
  reset_outputs_t previous;
  logic held;
  logic idle;
  previous = reset_outputs();
  reset_edge = edge_count + 1;
  rst_n = 1'b0;

  // sampled every 100 ps up to the edge
  held = 1'b1;
  #0.05;
  while (edge_count < reset_edge) begin
    held = held && (reset_outputs() == previous);
    #0.1;
  end
  check(held, $sformatf("%s: an output changed between the fall of rst_n and edge r", what));

  // the block keeps no record of what it had out or what it hands over at edge r
  u_l1.clear();
  u_dtlb.pending.delete();
  u_dtlb.pending_due.delete();
  u_dtlb.probe_log.delete();
  idle = outputs_idle();
  for (int unsigned i = 1; i < hold_cycles; i++) begin
    @(negedge clk);
    idle = idle && outputs_idle();
    @(posedge clk);
    #0.1;
    idle = idle && outputs_idle();
  end
  check(idle, $sformatf("%s: an output not idle between edge r and the release", what));
  @(negedge clk);
  rst_n = 1'b1;
  release_edge = edge_count;
endtask

// a THETA access with zero wait states whose access phase holds the fall of rst_n
task automatic apb_reset_in_access(input logic write, input logic [31:0] wdata, input string what,
                                   output logic [31:0] rdata, output logic slverr,
                                   output longint unsigned reset_edge);
  /*verilator no_inline_task*/
  longint unsigned release_edge;
  logic in_access;
  fork
    u_apb.transfer(write, REG_THETA, wdata, rdata, slverr);
  join_none
  in_access = 1'b0;
  for (int i = 0; (i < 8) && !in_access; i++) begin
    @(posedge clk);
    #0.1;
    in_access = apb_cpf_psel_s0 && apb_cpf_penable_s0;
  end
  check(in_access && cpf_apb_pready_s0, $sformatf(
        "%s: no access phase with PREADY high to reset in", what));
  #0.6;
  reset_between_edges(what, 4, reset_edge, release_edge);
  wait (!u_apb.busy);
  check(u_apb.complete_edge == reset_edge, $sformatf(
        "%s: completed at edge %0d, edge r is %0d", what, u_apb.complete_edge, reset_edge));
  check(!slverr, $sformatf("%s: PSLVERR", what));
  cycles(3);
endtask

// Outputs hold from the fall of rst_n to edge r and are idle from it: a request and a probe
// presented against low ready, a CTRL write held by the request, and THETA accesses that
// complete at edge r.
task automatic test_reset_withdraw_edge();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  logic [31:0] data;
  logic [31:0] theta;
  logic slverr;
  logic ctrl_slverr;
  logic in_access;
  longint unsigned reset_edge;
  longint unsigned release_edge;
  int unsigned waited;
  setup(CTRL_ALL);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();

  // a request held at the port, then a probe held behind it
  u_l1.ready_mode = u_l1.READY_NEVER;
  trigger_gather(fresh_index(), expected);
  waited = 0;
  while (!cpf_l1_req_valid_s12 && (waited < REQUEST_TIMEOUT)) begin
    @(posedge clk);
    waited++;
  end
  check(cpf_l1_req_valid_s12, "no request presented before the reset");
  u_dtlb.ready_enable = 1'b0;
  for (int i = 0; i < 4; i++) begin
    trigger_gather(fresh_index(), expected);
    cycles(3);
  end
  waited = 0;
  while (!cpf_dtlb_req_valid_s10 && (waited < REQUEST_TIMEOUT)) begin
    @(posedge clk);
    waited++;
  end
  check(cpf_dtlb_req_valid_s10, "no probe presented before the reset");

  // a CTRL write held while the request is presented
  fork
    u_apb.write(REG_CTRL, CTRL_CORR_ONLY, ctrl_slverr);
  join_none
  in_access = 1'b0;
  for (int i = 0; (i < 8) && !in_access; i++) begin
    @(posedge clk);
    #0.1;
    in_access = apb_cpf_psel_s0 && apb_cpf_penable_s0;
  end
  cycles(2);
  check(u_apb.busy && !cpf_apb_pready_s0, "CTRL write not held by the presented request");
  stop_if_failed();

  @(posedge clk);
  #0.7;
  check(cpf_l1_req_valid_s12 && cpf_dtlb_req_valid_s10 && u_apb.busy,
        "request, probe and CTRL write not all in progress at the reset");
  u_core.clear();
  reset_between_edges("request, probe and held write", 6, reset_edge, release_edge);
  u_l1.ready_mode = u_l1.READY_ALWAYS;
  u_dtlb.ready_enable = 1'b1;

  // the held write completes after the release, taken at the first sampled edge
  wait (!u_apb.busy);
  check(u_apb.complete_edge == release_edge + 4, $sformatf(
        "CTRL write in progress at the reset completed at edge %0d, expected %0d",
        u_apb.complete_edge,
        release_edge + 4
        ));
  check(!ctrl_slverr, "PSLVERR on the CTRL write in progress at the reset");
  reg_read(REG_CTRL, data);
  check(data == CTRL_CORR_ONLY, $sformatf(
        "CTRL reads 0x%08h after the write in progress at the reset, expected 0x%08h",
        data,
        CTRL_CORR_ONLY
        ));
  cycles(QUIET_CYCLES);
  check(u_l1.issued_count() == 0, "request issued after the reset");
  check(u_dtlb.probe_log.size() == 0, "DTLB probed after the reset");

  // a read that completes at edge r returns the data presented
  theta = 32'h0033_0505;
  reg_write(REG_THETA, theta);
  apb_reset_in_access(1'b0, '0, "THETA read", data, slverr, reset_edge);
  check(data == theta, $sformatf(
        "THETA read completing at edge r returned 0x%08h, expected 0x%08h", data, theta));
  reg_read(REG_THETA, data);
  check(data == 32'h0020_0404, $sformatf("THETA reads 0x%08h after the reset", data));

  // a write that completes at edge r has no effect
  apb_reset_in_access(1'b1, 32'h0044_0606, "THETA write", data, slverr, reset_edge);
  reg_read(REG_THETA, data);
  check(data == 32'h0020_0404, $sformatf(
        "THETA reads 0x%08h after a write that completed at edge r", data));
endtask

// a reset pulse inside one low phase of the clock, with no rising edge in it
task automatic test_reset_short_pulse();
  /*verilator no_inline_task*/
  logic [31:0] expected;
  logic [31:0] writable;
  logic [31:0] data;
  int unsigned access;
  int unsigned moved;
  fail_reason = "";
  apply_reset(5);

  // every writable field away from its reset value
  moved = 0;
  for (int unsigned offset = 0; offset < 4096; offset += 4) begin
    if (header_reg(
            offset, expected, writable, access
        ) && (access == ACCESS_RW) && (writable != 0)) begin
      reg_write(APB_ADDR_W'(offset), ~expected & writable);
      reg_read(APB_ADDR_W'(offset), data);
      check(data == (~expected & writable), $sformatf(
            "offset 0x%03h reads 0x%08h before the pulse, wrote 0x%08h",
            offset,
            data,
            ~expected & writable
            ));
      moved++;
    end
  end
  check(moved != 0, "no writable register found to move from its reset value");

  @(negedge clk);
  #0.2;
  rst_n = 1'b0;
  #0.5;
  rst_n = 1'b1;
  check(!clk, "clock rose during the reset pulse");

  cycles(3);
  check_registers_at_reset();
endtask

// registers

task automatic test_regs_reset();
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic [31:0] previous;
  logic slverr;
  int unsigned unmapped[$];
  fail_reason = "";
  apply_reset(5);
  check_registers_at_reset();

  unmapped = '{12'h028, 12'h03C, 12'h080, 12'h0FC, 12'h194, 12'hFFC};
  foreach (unmapped[i]) begin
    u_apb.read(APB_ADDR_W'(unmapped[i]), data, slverr);
    check(slverr, $sformatf("no PSLVERR reading unmapped offset 0x%03h", unmapped[i]));
    check(data == 0, $sformatf("unmapped offset 0x%03h read 0x%08h", unmapped[i], data));
    u_apb.write(APB_ADDR_W'(unmapped[i]), 32'hFFFF_FFFF, slverr);
    check(slverr, $sformatf("no PSLVERR writing unmapped offset 0x%03h", unmapped[i]));
  end

  u_apb.write(REG_ID, 32'h0000_0000, slverr);
  check(slverr, "no PSLVERR writing the read-only ID");
  reg_read(REG_ID, data);
  check(data == 32'h4350_4601, $sformatf("ID changed to 0x%08h by a refused write", data));
  reg_read(reg_event(EV_ISSUED), previous);
  u_apb.write(reg_event(EV_ISSUED), 32'h1234_5678, slverr);
  check(slverr, "no PSLVERR writing the read-only EVENT27");
  reg_read(reg_event(EV_ISSUED), data);
  check(data == previous, $sformatf("EVENT27 changed to 0x%08h by a refused write", data));
endtask

task automatic test_regs_rw();
  /*verilator no_inline_task*/
  logic [31:0] expected;
  logic [31:0] writable;
  logic [31:0] data;
  logic [31:0] patterns[$];
  int unsigned access;
  fail_reason = "";
  apply_reset(5);
  for (int unsigned offset = 0; offset < 12'h100; offset += 4) begin
    if (header_reg(offset, expected, writable, access) && (access == ACCESS_RW)) begin
      patterns = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_5A5A, 32'h5A5A_A5A5, $urandom};
      foreach (patterns[i]) begin
        reg_write(APB_ADDR_W'(offset), patterns[i]);
        reg_read(APB_ADDR_W'(offset), data);
        check(data == (patterns[i] & writable), $sformatf(
              "offset 0x%03h wrote 0x%08h, read 0x%08h, expected 0x%08h",
              offset,
              patterns[i],
              data,
              patterns[i] & writable
              ));
      end
      reg_write(APB_ADDR_W'(offset), expected);
    end
  end

  // counter clear is write-only and reads zero
  reg_write(REG_COUNTER_CLEAR, 32'h1);
  reg_read(REG_COUNTER_CLEAR, data);
  check(data == 0, $sformatf("COUNTER_CLEAR read 0x%08h", data));
  check_registers_at_reset();
endtask

// latency

task automatic measure_latency_demand(output int latency);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  longint unsigned present_edge;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  trigger_gather(fresh_index(), expected);
  wait_presented(expected, REQUEST_TIMEOUT, present_edge);
  latency = -1;
  if (present_edge == 0) begin
    fail($sformatf("no request for line 0x%013h after the demand beat", expected));
  end else begin
    latency = fill_to_request(present_edge);
    check_requester(REQ_CORR_DEMAND, "demand-beat request");
    $display("%s measured demand fill-to-request latency %0d cycles", test_name, latency);
    $display("CPF_RESULT test=latency name=%s trigger=demand latency=%0d", test_name, latency);
  end
endtask

task automatic measure_latency_hop(output int latency);
  /*verilator no_inline_task*/
  logic [63:0] first;
  logic [63:0] second;
  logic [63:0] third;
  logic [PLINE_W-1:0] pline;
  longint unsigned present_edge;
  setup(CTRL_CORR_ONLY);
  train_hop(300);
  check_training();

  // three entries, each naming the next
  first  = 64'h0000_0123;
  second = 64'h0000_0456;
  third  = 64'h0000_0789;
  u_l1.write_word({u_dtlb.physical_line(hop_entry(first)), 6'd0}, second);
  u_l1.write_word({u_dtlb.physical_line(hop_entry(second)), 6'd0}, third);
  u_l1.auto_fill = 1'b0;
  pline = u_dtlb.physical_line(hop_entry(64'h0000_0abc));
  u_l1.write_word({pline, 6'd0}, first);
  u_l1.push_fill(u_l1.demand_beat(pline, '0, hash_cpc(PC_HOP_ROOT), run_asid, run_priv), 0);
  wait_presented(u_dtlb.physical_line(hop_entry(first)), REQUEST_TIMEOUT, present_edge);
  latency = -1;
  if (present_edge == 0) begin
    fail("no hop request after the demand beat");
    return;
  end
  cycles(QUIET_CYCLES);
  u_l1.push_fill(u_l1.prefetch_beat(u_dtlb.physical_line(hop_entry(first)), REQ_CORR_HOP), 0);
  wait_presented(u_dtlb.physical_line(hop_entry(second)), REQUEST_TIMEOUT, present_edge);
  if (present_edge == 0) begin
    fail("no request after the hop fill (continuation lost)");
  end else begin
    latency = fill_to_request(present_edge);
    check_requester(REQ_CORR_HOP, "hop request");
    $display("%s measured hop fill-to-request latency %0d cycles", test_name, latency);
    $display("CPF_RESULT test=latency name=%s trigger=hop latency=%0d", test_name, latency);
  end
endtask

task automatic measure_latency_baseline(output int latency);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  logic [PLINE_W-1:0] stride_line;
  logic [63:0] value;
  longint unsigned present_edge;
  int stride_index;
  setup(CTRL_CORR_STRIDE);
  train_gather(TARGET_BASE, 300, 1'b1, 1'b0);
  check_training();
  latency = -1;

  // stride misses of the friendly root bring a stride prefetch
  u_l1.auto_fill = 1'b0;
  for (int i = 0; i < 16; i++) begin
    u_core.demand(hash_cpc(PC_GATHER_ROOT), INDEX_BASE + 64'h0200_0000 + 64'(i) * 64, DEMAND_MISS);
    cycles(4);
  end
  cycles(QUIET_CYCLES);
  stride_index = -1;
  foreach (u_l1.transfers[i]) begin
    if ((stride_index < 0) && !u_l1.transfers[i].cancel &&
        (u_l1.transfers[i].requester == REQ_STRIDE) && (u_l1.transfers[i].level == LEVEL_L1)) begin
      stride_index = i;
    end
  end
  if (stride_index < 0) begin
    fail(
        "baseline-prefetch path: no stride prefetch from a friendly producer to carry the trigger");
    return;
  end

  stride_line = u_l1.transfers[stride_index].pline;
  value = fresh_index();
  u_l1.write_word({stride_line, 6'd0}, value);
  expected = u_dtlb.physical_line(gather_base + (value << 3));
  u_l1.push_fill(u_l1.prefetch_beat(stride_line, REQ_STRIDE), 0);
  wait_presented(expected, REQUEST_TIMEOUT, present_edge);
  if (present_edge == 0) begin
    fail("baseline-prefetch path: no correlation request after the stride prefetch fill");
    cycles(QUIET_CYCLES);
    print_events();
  end else begin
    latency = fill_to_request(present_edge);
    check_requester(REQ_CORR_FRIENDLY, "friendly-producer request");
    $display("%s measured baseline fill-to-request latency %0d cycles", test_name, latency);
    $display("CPF_RESULT test=latency name=%s trigger=baseline latency=%0d", test_name, latency);
  end
endtask

// counted from the edge that samples the beat to the edge that raises valid, which is one
// less than the edge that first samples valid high
function automatic int fill_to_request(input longint unsigned present_edge);
  return int'(present_edge - 1 - u_l1.fill_edges[$]);
endfunction

// requester of the request presented now
task automatic check_requester(input cpf_requester_e expected, input string what);
  /*verilator no_inline_task*/
  check(cpf_l1_req_s12.requester == expected, $sformatf(
        "%s carries requester %0d, expected %0d", what, cpf_l1_req_s12.requester, expected));
endtask

task automatic check_latency(input string what, input int latency);
  /*verilator no_inline_task*/
  if (latency >= 0) begin
    check(latency <= LATENCY_LIMIT, $sformatf(
          "%s fill-to-request latency %0d cycles, limit %0d", what, latency, LATENCY_LIMIT));
  end
endtask

task automatic test_latency_demand();
  /*verilator no_inline_task*/
  int latency;
  measure_latency_demand(latency);
  check_latency("demand", latency);
endtask

task automatic test_latency_hop();
  /*verilator no_inline_task*/
  int latency;
  measure_latency_hop(latency);
  check_latency("hop", latency);
endtask

task automatic test_latency_baseline();
  /*verilator no_inline_task*/
  int latency;
  measure_latency_baseline(latency);
  check_latency("baseline", latency);
endtask

task automatic test_dr10_latency();
  /*verilator no_inline_task*/
  int demand_latency;
  int hop_latency;
  int baseline_latency;
  string first_failure;
  measure_latency_demand(demand_latency);
  check_latency("demand", demand_latency);
  first_failure = fail_reason;
  measure_latency_hop(hop_latency);
  check_latency("hop", hop_latency);
  if (first_failure == "") first_failure = fail_reason;
  measure_latency_baseline(baseline_latency);
  check_latency("baseline", baseline_latency);
  if (first_failure == "") first_failure = fail_reason;
  fail_reason = first_failure;
  $display("%s measured latencies: demand %0d, hop %0d, baseline %0d", test_name, demand_latency,
           hop_latency, baseline_latency);
endtask

// design review cases

task automatic test_dr1_asid();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] pline;
  longint unsigned switch_edge;
  int unsigned context_before;
  int unsigned context_after;
  setup(CTRL_CORR_ONLY);

  // one binary trained under two address spaces
  train_list(200, 1'b0);
  start_context(ASID_B, PRIV_U);
  for (int unsigned i = 0; i < 200; i++) begin
    commit(PC_LIST_NEXT, insn_ld(A0, A0, 8), list_nodes[i+1], list_nodes[i] + 8);
    commit(PC_LIST_BRANCH, insn_bne(A0, X0, -4), '0, '0);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
  start_context(ASID_A, PRIV_U);
  u_core.drain();
  cycles(10);
  check_training();

  // a hop of A in flight across the switch to B
  u_l1.auto_fill = 1'b0;
  trigger_list(4, list_region(1));
  expect_request(u_dtlb.physical_line(list_nodes[1]), "ASID A trigger");
  stop_if_failed();
  read_event(EV_CONTEXT, context_before);
  start_context(ASID_B, PRIV_U);
  switch_edge = sample_edge_of_push();
  u_core.drain();
  u_l1.push_fill(u_l1.prefetch_beat(u_dtlb.physical_line(list_nodes[1]), REQ_CORR_HOP), 0);

  // a demand beat of A arriving after the switch
  pline = u_dtlb.physical_line(list_region(2));
  build_list(4, list_region(2));
  u_l1.push_fill(u_l1.demand_beat(pline, 6'd8, hash_cpc(PC_LIST_NEXT), ASID_A, PRIV_U), 2);

  // a supervisor beat aliasing the user entry of B
  build_list(4, list_region(3));
  pline = u_dtlb.physical_line(list_region(3));
  u_l1.push_fill(u_l1.demand_beat(pline, 6'd8, hash_cpc(PC_LIST_NEXT), ASID_B, PRIV_S), 4);
  cycles(2 * QUIET_CYCLES);
  foreach (u_l1.transfers[i]) begin
    if (!u_l1.transfers[i].cancel && (u_l1.transfers[i].accept_edge >= switch_edge)) begin
      fail($sformatf(
           "request for line 0x%013h (ASID 0x%04h) issued after the switch to B",
           u_l1.transfers[i].pline,
           u_l1.transfers[i].asid
           ));
    end
  end
  read_event(EV_CONTEXT, context_after);
  check(context_after > context_before, "EV_CONTEXT did not count the beat of the old ASID");

  // the same beat in the right context still triggers
  build_list(4, list_region(4));
  pline = u_dtlb.physical_line(list_region(4));
  u_l1.push_fill(u_l1.demand_beat(pline, 6'd8, hash_cpc(PC_LIST_NEXT), ASID_B, PRIV_U), 0);
  expect_request(u_dtlb.physical_line(list_nodes[1]), "ASID B trigger after the switch");
endtask

task automatic test_dr2_window_hold();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] first_line;
  logic [PLINE_W-1:0] expected;
  logic slverr;
  longint unsigned present_edge;
  longint unsigned accept_edge;
  int unsigned window_drops;
  int first_index;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  snapshot_events();

  // R1 presented with ready low, candidates keep coming behind it
  u_l1.ready_mode = u_l1.READY_NEVER;
  trigger_gather(fresh_index(), first_line);
  wait_presented(first_line, REQUEST_TIMEOUT, present_edge);
  if (present_edge == 0) begin
    fail("R1 never presented");
    return;
  end
  for (int i = 0; i < 3; i++) begin
    trigger_gather(fresh_index(), expected);
    cycles(4);
  end
  fork
    u_apb.write(reg_window(0, REG_WIN_LIMIT_HI), 32'h0000_0FFF, slverr);
  join_none
  fork
    for (int i = 0; i < 12; i++) begin
      trigger_gather(fresh_index(), expected);
      cycles(4);
    end
  join_none
  cycles(30);
  check(u_apb.busy, "window write completed while R1 was still presented");

  u_l1.ready_mode = u_l1.READY_ALWAYS;
  wait (!u_apb.busy);
  cycles(1);
  first_index = find_transfer(first_line, 0);
  if (first_index < 0) begin
    check(u_l1.transfers.size() != 0 && u_l1.transfers[0].cancel,
          "R1 neither accepted nor cancelled before the write completed");
    accept_edge = (u_l1.transfers.size() != 0) ? u_l1.transfers[0].accept_edge : 0;
  end else begin
    accept_edge = u_l1.transfers[first_index].accept_edge;
  end
  check(!slverr, "PSLVERR on the held window write");
  check(u_apb.complete_edge <= accept_edge + 2, $sformatf(
        "held write completed at edge %0d, R1 left at edge %0d", u_apb.complete_edge, accept_edge));
  cycles(2 * QUIET_CYCLES);
  check(issued_after(u_apb.complete_edge) == 0, $sformatf(
        "%0d requests issued after window 0 was disabled", issued_after(u_apb.complete_edge)));
  event_delta(EV_WINDOW, window_drops);
  check(window_drops != 0, "no EV_WINDOW drop for the candidates queued behind R1");
endtask

task automatic test_dr3_phys_dup();
  /*verilator no_inline_task*/
  logic [63:0] value;
  logic [PLINE_W-1:0] first_line;
  logic [PLINE_W-1:0] second_line;
  int unsigned duplicates;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  snapshot_events();

  // two virtual pages of one physical page
  value = fresh_index();
  u_dtlb.map_page(gather_base + ((value + 512) << 3), u_dtlb.translate(
                  gather_base[47:12] + 36'((value << 3) >> 12)));
  u_l1.ready_mode = u_l1.READY_NEVER;
  trigger_gather(value, first_line);
  cycles(2);
  trigger_gather(value + 512, second_line);
  check(first_line == second_line, "test setup: the two targets do not share a physical line");
  cycles(QUIET_CYCLES);
  u_l1.ready_mode = u_l1.READY_ALWAYS;
  cycles(QUIET_CYCLES);
  check(count_transfers(first_line, 0) == 1, $sformatf(
        "%0d requests for the shared physical line 0x%013h",
        count_transfers(
            first_line, 0
        ),
        first_line
        ));
  event_delta(EV_DUP_QUEUE, duplicates);
  check(duplicates != 0, "no EV_DUP_QUEUE drop for the second translation of the line");
endtask

task automatic zero_confidence_trigger_run(input string what);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  int unsigned probation_before;
  int unsigned probation_after;
  int unsigned zero_before;
  int unsigned zero_after;
  logic [PLINE_W-1:0] probation_line;
  logic probation_seen;
  logic issued;
  probation_seen = 1'b0;
  issued = 1'b0;
  for (int i = 0; (i < 18) && !issued; i++) begin
    read_event(EV_PROBATION, probation_before);
    read_event(EV_ZERO_CONFIDENCE, zero_before);
    trigger_gather(fresh_index(), expected);
    cycles(QUIET_CYCLES / 2);
    read_event(EV_PROBATION, probation_after);
    read_event(EV_ZERO_CONFIDENCE, zero_after);
    if (find_transfer(expected, 0) >= 0) begin
      issued = 1'b1;
      check(probation_seen, $sformatf("%s: issued at zero confidence before any probation", what));
      check(probation_after == probation_before, $sformatf("%s: a probation result was issued", what
            ));
    end else if (probation_after != probation_before) begin
      probation_seen = 1'b1;
      probation_line = expected;
    end else begin
      check(zero_after == zero_before + 1, $sformatf(
            "%s: trigger %0d neither issued, counted as zero confidence nor probation", what, i));
    end
  end
  check(probation_seen, $sformatf("%s: no probation chain within 17 zero-confidence triggers", what
        ));
  check(issued, $sformatf("%s: confidence not restored by a passing probation", what));
  if (probation_seen) begin
    check(find_transfer(probation_line, 0) < 0, $sformatf("%s: probation line issued", what));
  end
endtask

task automatic drive_to_zero(input string what, input logic use_fault);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  logic [63:0] value;
  int unsigned zero_before;
  int unsigned zero_after;
  logic reached;
  reached = 1'b0;
  read_event(EV_ZERO_CONFIDENCE, zero_before);
  for (int i = 0; (i < 6) && !reached; i++) begin
    if (use_fault) begin
      value = fresh_index();
      u_dtlb.set_status(gather_base + (value << 3), TLB_FAULT);
    end else begin
      value = 64'h1000_0000_0000_0000 + fresh_index();
    end
    trigger_gather(value, expected);
    cycles(QUIET_CYCLES / 2);
    check(find_transfer(expected, 0) < 0, $sformatf("%s: request issued", what));
    read_event(EV_ZERO_CONFIDENCE, zero_after);
    reached = zero_after != zero_before;
  end
  check(reached, $sformatf("%s: confidence not at zero after 5 drops", what));
endtask

task automatic test_dr5_confidence();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  logic [63:0] value;
  int unsigned count;
  setup(CTRL_CORR_ONLY);
  train_gather(64'h0, 300, 1'b0, 1'b0);
  check_training();
  snapshot_events();

  // null plus an offset and dtlb misses change nothing
  for (int i = 0; i < 5; i++) begin
    trigger_gather(64'(i + 1), expected);
    cycles(QUIET_CYCLES / 2);
  end
  event_delta(EV_FIRST_PAGE, count);
  check(count == 5, $sformatf("EV_FIRST_PAGE %0d for 5 first-page results", count));
  for (int i = 0; i < 5; i++) begin
    value = fresh_index();
    u_dtlb.set_status(gather_base + (value << 3), TLB_MISS);
    trigger_gather(value, expected);
    cycles(QUIET_CYCLES / 2);
  end
  event_delta(EV_TLB_MISS, count);
  check(count == 5, $sformatf("EV_TLB_MISS %0d for 5 misses", count));
  trigger_gather(fresh_index(), expected);
  expect_request(expected, "after first-page results and DTLB misses");
  stop_if_failed();

  // non-canonical results reach zero, probation restores
  drive_to_zero("non-canonical results", 1'b0);
  event_delta(EV_NONCANONICAL, count);
  check(count != 0, "no EV_NONCANONICAL drop");
  zero_confidence_trigger_run("after non-canonical results");

  // dtlb faults reach zero too
  drive_to_zero("DTLB faults", 1'b1);
  event_delta(EV_TLB_FAULT, count);
  check(count != 0, "no EV_TLB_FAULT drop");
  zero_confidence_trigger_run("after DTLB faults");
endtask

task automatic test_dr7_merged_target();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] pline;
  setup(CTRL_CORR_ONLY);
  train_list(200, 1'b1);
  check_training();
  u_l1.auto_fill = 1'b0;

  // p->val owns the MSHR, p->next merged into it
  build_list(4, list_region(1));
  pline = u_dtlb.physical_line(list_nodes[0]);
  u_l1.push_fill(u_l1.demand_beat(pline, 6'd0, hash_cpc(PC_LIST_VAL), run_asid, run_priv), 0);
  cycles(QUIET_CYCLES / 2);
  check(u_l1.issued_count() == 0, "the p->val beat started a chain");
  u_l1.push_fill(u_l1.demand_beat(pline, 6'd8, hash_cpc(PC_LIST_NEXT), run_asid, run_priv), 0);
  expect_request(u_dtlb.physical_line(list_nodes[1]), "second target beat");
endtask

task automatic test_dr8_tracker();
  /*verilator no_inline_task*/
  int unsigned full_before;
  int unsigned full_after;
  int unsigned demoted;
  setup(CTRL_CORR_ONLY);
  reg_write(REG_TRACKER, 32'd1000);
  train_list(200, 1'b0);
  check_training();
  snapshot_events();
  u_l1.auto_fill = 1'b0;

  // sixteen hops demoted to l2 allocate nothing
  mem_cpf_pressure_s0 = 2'd3;
  for (int i = 0; i < 16; i++) begin
    trigger_list(2, list_region(100 + i));
    cycles(8);
  end
  cycles(QUIET_CYCLES);
  foreach (u_l1.transfers[i]) begin
    check(u_l1.transfers[i].level == LEVEL_L2, "request at pressure 3 not demoted to L2");
  end
  event_delta(EV_HOP_DEMOTED, demoted);
  check(demoted == 16, $sformatf("EV_HOP_DEMOTED %0d for 16 demoted hops", demoted));
  mem_cpf_pressure_s0 = 2'd0;

  // sixteen l1 hops the l1 drops silently fill the tracker, the seventeenth is refused
  read_event(EV_TRACKER_FULL, full_before);
  for (int i = 0; i < 16; i++) begin
    trigger_list(2, list_region(200 + i));
    cycles(8);
  end
  cycles(QUIET_CYCLES / 2);
  read_event(EV_TRACKER_FULL, full_after);
  check(
      full_after == full_before, $sformatf(
      "EV_TRACKER_FULL %0d with 16 live entries (demoted hops allocated)", full_after - full_before
      ));
  trigger_list(2, list_region(300));
  cycles(QUIET_CYCLES / 2);
  read_event(EV_TRACKER_FULL, full_after);
  check(full_after == full_before + 1, "a seventeenth allocation was not refused and counted");

  // entries age out after tracker_age
  cycles(1100);
  read_event(EV_TRACKER_FULL, full_before);
  for (int i = 0; i < 16; i++) begin
    trigger_list(2, list_region(400 + i));
    cycles(8);
  end
  cycles(QUIET_CYCLES / 2);
  read_event(EV_TRACKER_FULL, full_after);
  check(full_after == full_before, "tracker entries of dropped prefetches did not age out");
endtask

// A hop line's tracker entry is expired by a lower tracker_age written while it is live, so
// the prefetch beat of the line continues nothing. The first round keeps the reset value and
// shows that the same beat would have continued the walk.
task automatic test_tracker_age_lowered();
  /*verilator no_inline_task*/
  logic [63:0] head;
  logic [63:0] first;
  logic [63:0] second;
  logic [PLINE_W-1:0] head_line;
  logic [PLINE_W-1:0] first_line;
  logic [PLINE_W-1:0] second_line;
  longint unsigned present_edge;
  longint unsigned beat_edge;
  int unsigned wait_before;
  logic [31:0] limit;
  setup(CTRL_CORR_ONLY);
  train_hop(300);
  check_training();
  u_l1.auto_fill = 1'b0;

  for (int round = 0; round < 2; round++) begin
    head = 64'h0000_0abc + 64'(round) * 64'h0100;
    first = 64'h0000_0123 + 64'(round) * 64'h0100;
    second = 64'h0000_0456 + 64'(round) * 64'h0100;
    head_line = u_dtlb.physical_line(hop_entry(head));
    first_line = u_dtlb.physical_line(hop_entry(first));
    second_line = u_dtlb.physical_line(hop_entry(second));
    u_l1.write_word({head_line, 6'd0}, first);
    u_l1.write_word({first_line, 6'd0}, second);

    // the hop request allocates the tracker entry of the first line
    u_l1.push_fill(u_l1.demand_beat(head_line, '0, hash_cpc(PC_HOP_ROOT), run_asid, run_priv), 0);
    wait_presented(first_line, REQUEST_TIMEOUT, present_edge);
    if (present_edge == 0) begin
      fail($sformatf("round %0d: no hop request after the demand beat", round));
      return;
    end

    wait_before = $urandom_range(76, 40);
    cycles(wait_before);
    if (round == 1) begin
      limit = 32'($urandom_range(15, 0));
      reg_write(REG_TRACKER, limit);
      $display("%s measured tracker_age %0d written %0d cycles after the hop request", test_name,
               limit, wait_before);
      cycles(20);
    end

    beat_edge = edge_count;
    u_l1.push_fill(u_l1.prefetch_beat(first_line, REQ_CORR_HOP), 0);
    if (round == 0) begin
      wait_presented(second_line, REQUEST_TIMEOUT, present_edge);
      check(present_edge != 0, "the hop fill at the reset tracker_age continued nothing");
    end else begin
      cycles(QUIET_CYCLES);
      check(count_transfers(second_line, beat_edge) == 0,
            "the hop fill continued the walk after tracker_age expired its entry");
      check(issued_after(beat_edge) == 0, $sformatf(
            "%0d requests issued after the hop fill of an expired entry", issued_after(beat_edge)));
    end
  end
endtask

task automatic test_dr12_demotion();
  /*verilator no_inline_task*/
  int unsigned demoted;
  int unsigned previous;
  setup(CTRL_CORR_ONLY);
  train_list(200, 1'b0);
  check_training();
  snapshot_events();
  u_l1.auto_fill = 1'b0;
  mem_cpf_pressure_s0 = 2'd3;
  trigger_list(6, list_region(1));
  expect_request(u_dtlb.physical_line(list_nodes[1]), "demoted hop");
  stop_if_failed();
  previous = u_l1.transfers.size();
  check(u_l1.transfers[$].level == LEVEL_L2, "hop at pressure 3 not demoted to L2");

  // an l1 fill of the line must not continue the discarded chain
  u_l1.push_fill(u_l1.prefetch_beat(u_dtlb.physical_line(list_nodes[1]), REQ_CORR_HOP), 0);
  cycles(QUIET_CYCLES);
  check(u_l1.transfers.size() == previous, "the demoted hop continued its chain");
  event_delta(EV_HOP_DEMOTED, demoted);
  check(demoted == 1, $sformatf("EV_HOP_DEMOTED %0d for one demoted hop", demoted));
endtask

// corner cases

task automatic test_corner_overwrite();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  int unsigned edges;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b1);
  print_events();
  read_event(EV_EDGE_WRITTEN, edges);
  check(edges == 0, $sformatf("%0d edges written through an overwritten register", edges));
  trigger_gather(fresh_index(), expected);
  cycles(QUIET_CYCLES);
  check(u_l1.issued_count() == 0, "request from an edge through the overwritten producer");
endtask

task automatic test_corner_self_feeding();
  /*verilator no_inline_task*/
  int unsigned hops;
  setup(CTRL_CORR_ONLY);
  train_list(200, 1'b0);
  check_training();
  u_l1.auto_fill = 1'b1;
  trigger_list(20, list_region(1));
  cycles(60 * CHAIN_BUDGET);
  hops = 0;
  for (int i = 1; i <= 20; i++) begin
    if (count_transfers(u_dtlb.physical_line(list_nodes[i]), 0) != 0) hops++;
  end
  $display("%s measured %0d hop requests for one trigger", test_name, hops);
  check(hops <= CHAIN_BUDGET, $sformatf(
        "%0d requests from one trigger, budget %0d", hops, CHAIN_BUDGET));
  check(hops == CHAIN_BUDGET, $sformatf(
        "chain stopped after %0d of %0d operations", hops, CHAIN_BUDGET));
  check(u_l1.issued_count() == hops, "requests outside the list were issued");
endtask

task automatic test_corner_abort();
  /*verilator no_inline_task*/
  logic [CPC_W-1:0] cpcs[$];
  cpf_outcome_e outcomes[$];
  logic [PLINE_W-1:0] expected;
  int unsigned aborts;
  int unsigned edges;
  setup(CTRL_CORR_ONLY);
  cpcs = '{hash_cpc(PC_GATHER_ROOT), hash_cpc(PC_GATHER_TARGET)};
  outcomes = '{DEMAND_MISS, DEMAND_MISS};
  train_sample(cpcs, outcomes);
  set_gather_base(TARGET_BASE);
  snapshot_events();

  // a trap, a flush and an asid switch each cut a tree after its add
  for (int round = 0; round < 3; round++) begin
    logic [63:0] value;
    value = 64'($urandom_range(4095, 512));
    commit(PC_GATHER_ROOT, insn_ld(A0, A1, 0), value, INDEX_BASE);
    commit(PC_GATHER_SHIFT, insn_slli(A2, A0, 3), value << 3, '0);
    commit(PC_GATHER_ADD, insn_add(A3, A2, A4), gather_base + (value << 3), '0);
    case (round)
      0: u_core.event_record(REC_TRAP, ASID_A, PRIV_S);
      1: u_core.event_record(REC_FLUSH, ASID_A, PRIV_U);
      default: u_core.event_record(REC_CONTEXT_SWITCH, ASID_B, PRIV_U);
    endcase
    commit(PC_GATHER_TARGET, insn_ld(A5, A3, 0), 64'h0, gather_base + (value << 3));
    commit_filler(140);
    u_core.event_record(REC_CONTEXT_SWITCH, ASID_A, PRIV_U);
    commit_filler(140);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
  print_events();
  event_delta(EV_TREE_ABORT, aborts);
  event_delta(EV_EDGE_WRITTEN, edges);
  check(aborts >= 3, $sformatf("EV_TREE_ABORT %0d for three aborted trees", aborts));
  check(edges == 0, $sformatf("%0d edges written from aborted trees", edges));
  trigger_gather(fresh_index(), expected);
  cycles(QUIET_CYCLES);
  check(u_l1.issued_count() == 0, "request from an aborted tree");
endtask

task automatic test_corner_base_change();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  logic [63:0] value;
  logic [63:0] old_base;
  longint unsigned change_edge;
  int unsigned unconfident;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  old_base = gather_base;
  trigger_gather(fresh_index(), expected);
  expect_request(expected, "trained base");
  stop_if_failed();
  snapshot_events();

  // a new base value is committed; the stale one must not be used
  set_gather_base(TARGET_BASE + 64'h1000_0000);
  change_edge = sample_edge_of_push();
  u_core.drain();
  cycles(10);
  value = fresh_index();
  trigger_gather(value, expected);
  cycles(QUIET_CYCLES);
  check(find_transfer(u_dtlb.physical_line(old_base + (value << 3)), change_edge) < 0,
        "request with the stale base after the base register changed");
  event_delta(EV_SOURCE_UNCONFIDENT, unconfident);
  check(unconfident != 0, "no EV_SOURCE_UNCONFIDENT for the changed base");

  // consumer commits retrain the prediction
  for (int unsigned i = 0; i < 20; i++) begin
    gather_iteration(1000 + i, 64'($urandom_range(4095, 512)), 1'b0);
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
  trigger_gather(fresh_index(), expected);
  expect_request(expected, "retrained base");
endtask

task automatic test_corner_alias();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  int unsigned aliases;
  setup(CTRL_CORR_ONLY);
  check((hash_cpc(PC_ALIAS) == hash_cpc(PC_GATHER_ROOT)) && (hash_pctag(PC_ALIAS) != hash_pctag(
        PC_GATHER_ROOT)), "test setup: alias PC does not share the cPC");
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  trigger_gather(fresh_index(), expected);
  expect_request(expected, "before the alias");
  stop_if_failed();
  snapshot_events();

  // a second hot load with the same cpc and another tag
  commit(PC_ALIAS, insn_ld(A7, A6, 0), 64'h40, INDEX_BASE + 64'h0800_0000);
  u_core.drain();
  cycles(20);
  trigger_gather(fresh_index(), expected);
  cycles(QUIET_CYCLES);
  check(find_transfer(expected, 0) < 0, "chain started from an aliased entry");
  event_delta(EV_ALIAS, aliases);
  check(aliases != 0, "EV_ALIAS not counted");
endtask

// flush, context and privilege

task automatic kill_inflight(input string what, input cpf_rec_kind_e kind,
                             input logic [ASID_W-1:0] asid, input logic [PRIV_W-1:0] priv);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] hop_line;
  longint unsigned kill_edge;
  int presented;

  // one hop issued and waiting for its fill, more chains queued behind a stalled port
  u_l1.auto_fill  = 1'b0;
  u_l1.ready_mode = u_l1.READY_ALWAYS;
  trigger_list(4, list_region(10 + trigger_serial));
  trigger_serial++;
  hop_line = u_dtlb.physical_line(list_nodes[1]);
  expect_request(hop_line, {what, ": first hop"});
  stop_if_failed();
  u_l1.ready_mode = u_l1.READY_NEVER;
  for (int i = 0; i < 5; i++) begin
    trigger_list(4, list_region(20 + trigger_serial));
    trigger_serial++;
    cycles(3);
  end
  cycles(20);
  presented = cpf_l1_req_valid_s12;
  check(presented != 0, {what, ": no request presented before the event"});

  if (kind == REC_INSN) begin
    u_core.set_context(asid, priv);
    commit(PC_FILLER, insn_nop(), '0, '0);
  end else begin
    u_core.event_record(kind, asid, priv);
  end
  kill_edge = sample_edge_of_push();
  run_asid  = asid;
  run_priv  = priv;
  cycles(8);
  u_l1.push_fill(u_l1.prefetch_beat(hop_line, REQ_CORR_HOP), 0);
  u_l1.ready_mode = u_l1.READY_ALWAYS;
  cycles(2 * QUIET_CYCLES);
  check(issued_after(kill_edge + 3) == 0, $sformatf(
        "%s: %0d requests issued after the event took effect", what, issued_after(kill_edge + 3)));
  foreach (u_l1.transfers[i]) begin
    if (u_l1.transfers[i].accept_edge > kill_edge + 3) begin
      check(u_l1.transfers[i].cancel, {what, ": presented request not cancelled"});
    end
  end
endtask

task automatic test_flush_ctx_inflight();
  /*verilator no_inline_task*/
  int unsigned flushed;
  setup(CTRL_CORR_ONLY);
  train_list(200, 1'b0);
  check_training();
  snapshot_events();
  kill_inflight("flush", REC_FLUSH, ASID_A, PRIV_U);
  event_delta(EV_FLUSHED, flushed);
  check(flushed != 0, "EV_FLUSHED not counted for discarded work");
  u_core.event_record(REC_CONTEXT_SWITCH, ASID_A, PRIV_U);
  cycles(10);
  run_asid = ASID_A;
  kill_inflight("context switch", REC_CONTEXT_SWITCH, ASID_B, PRIV_U);
endtask

task automatic test_priv_change();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  setup(CTRL_CORR_ONLY);
  start_context(ASID_A, PRIV_S);
  train_list(200, 1'b0);
  check_training();
  kill_inflight("return to user mode", REC_INSN, ASID_A, PRIV_U);

  // supervisor beats now start nothing
  build_list(4, list_region(90));
  u_l1.push_fill(u_l1.demand_beat(
                 u_dtlb.physical_line(list_nodes[0]), 6'd8, hash_cpc(PC_LIST_NEXT), ASID_A, PRIV_S),
                 0);
  cycles(QUIET_CYCLES);
  check(find_transfer(u_dtlb.physical_line(list_nodes[1]), 0) < 0,
        "supervisor beat started a chain after the return to user mode");
endtask

task automatic test_hop_duplicate();
  /*verilator no_inline_task*/
  int unsigned hops;
  setup(CTRL_CORR_ONLY);
  train_list(400, 1'b1, 1'b1);
  check_training();
  u_l1.auto_fill = 1'b1;
  trigger_list(10, list_region(1));
  cycles(30 * CHAIN_BUDGET);
  hops = 0;
  for (int i = 1; i <= 10; i++) begin
    if ((hops == i - 1) && (find_transfer(u_dtlb.physical_line(list_nodes[i]), 0) >= 0)) hops++;
  end
  $display("%s measured %0d consecutive node lines for one trigger", test_name, hops);
  check(hops >= 3, $sformatf(
        "chain stopped after %0d hops when p->val and p->next share a line", hops));
endtask

task automatic test_dtlb_miss_fault();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  logic [63:0] value;
  int unsigned misses;
  int unsigned faults;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  snapshot_events();
  value = fresh_index();
  u_dtlb.set_status(gather_base + (value << 3), TLB_MISS);
  trigger_gather(value, expected);
  cycles(QUIET_CYCLES);
  value = fresh_index();
  u_dtlb.set_status(gather_base + (value << 3), TLB_FAULT);
  trigger_gather(value, expected);
  cycles(QUIET_CYCLES);
  check(u_l1.issued_count() == 0, "request issued after a DTLB miss or fault");
  event_delta(EV_TLB_MISS, misses);
  event_delta(EV_TLB_FAULT, faults);
  check(misses == 1, $sformatf("EV_TLB_MISS %0d, expected 1", misses));
  check(faults == 1, $sformatf("EV_TLB_FAULT %0d, expected 1", faults));
  check(u_dtlb.count_status(TLB_MISS) == 1 && u_dtlb.count_status(TLB_FAULT) == 1,
        "probe count differs from the two dropped candidates");
  trigger_gather(fresh_index(), expected);
  expect_request(expected, "after the miss and the fault");
endtask

task automatic test_queue_full_ready_low();
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] expected;
  logic [PLINE_W-1:0] lines[$];
  int unsigned full;
  int unsigned issued;
  int unsigned starts;
  int unsigned duplicates;
  setup(CTRL_CORR_ONLY);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();
  snapshot_events();
  u_l1.ready_mode = u_l1.READY_NEVER;
  for (int i = 0; i < 40; i++) begin
    trigger_gather(fresh_index(), expected);
    lines.push_back(expected);
    cycles(4);
  end
  cycles(1000);
  u_l1.ready_mode = u_l1.READY_ALWAYS;
  cycles(2 * QUIET_CYCLES);

  foreach (lines[i]) begin
    check(count_transfers(lines[i], 0) <= 1, $sformatf(
          "line 0x%013h issued %0d times", lines[i], count_transfers(lines[i], 0)));
  end
  event_delta(EV_QUEUE_FULL, full);
  event_delta(EV_ISSUED, issued);
  event_delta(EV_CHAIN_START, starts);
  event_delta(EV_DUP_QUEUE, duplicates);
  print_events();
  check(full != 0, "no EV_QUEUE_FULL with 40 candidates behind a stalled port");
  check(issued == u_l1.issued_count(), $sformatf(
        "EV_ISSUED %0d, port saw %0d", issued, u_l1.issued_count()));
  check(u_l1.issued_count() + full + duplicates == starts, $sformatf(
        "%0d issued + %0d queue-full + %0d duplicate differs from %0d chain starts",
        u_l1.issued_count(),
        full,
        duplicates,
        starts
        ));
  check(u_l1.issued_count() <= QUEUE_ENTRIES, $sformatf(
        "%0d requests left a %0d-entry queue", u_l1.issued_count(), QUEUE_ENTRIES));
endtask

task automatic test_noise();
  /*verilator no_inline_task*/
  logic [63:0] value;
  logic [63:0] pointer;
  logic [PLINE_W-1:0] pline;
  int unsigned issued_start;
  longint unsigned measured_start;
  int unsigned issued;
  longint unsigned instructions;
  setup(CTRL_ALL);
  train_gather(TARGET_BASE, 300, 1'b0, 1'b0);
  check_training();

  // every loaded value random, every root load a miss
  issued_start   = 0;
  measured_start = 0;
  for (int unsigned i = 0; u_core.committed_count < 70000; i++) begin
    value   = {$urandom, $urandom};
    pointer = INDEX_BASE + 64'h0400_0000 + 64'(i) * 64;
    gather_iteration(i + 4096, value, 1'b0);
    pline = u_dtlb.physical_line(pointer);
    u_l1.write_word({pline, 6'd0}, value);
    u_l1.push_fill(u_l1.demand_beat(pline, '0, hash_cpc(PC_GATHER_ROOT), run_asid, run_priv), 0);
    u_core.demand(hash_cpc(PC_GATHER_TARGET), {$urandom, $urandom} & 64'h0000_7FFF_FFFF_FFC0,
                  DEMAND_MISS);
    while (u_core.commit_queue.size() > 64) @(posedge clk);
    if ((measured_start == 0) && (u_core.committed_count >= 50000)) begin
      measured_start = u_core.committed_count;
      issued_start   = u_l1.issued_count();
    end
  end
  u_core.drain();
  cycles(QUIET_CYCLES);
  issued = u_l1.issued_count() - issued_start;
  instructions = u_core.committed_count - measured_start;
  $display("%s measured %0d requests in %0d instructions after the first 50000", test_name, issued,
           instructions);
  check(issued * 1000 < instructions, $sformatf(
        "%0d requests in %0d noisy instructions, limit 1 per 1000", issued, instructions));
endtask

task automatic run_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "reset_alone": test_reset_alone();
    "reset_mid_traffic": test_reset_mid_traffic();
    "first_access_after_reset": test_first_access_after_reset();
    "reset_short_pulse": test_reset_short_pulse();
    "reset_withdraw_edge": test_reset_withdraw_edge();
    "regs_reset": test_regs_reset();
    "regs_rw": test_regs_rw();
    "latency_demand": test_latency_demand();
    "latency_hop": test_latency_hop();
    "latency_baseline": test_latency_baseline();
    "dr1_asid": test_dr1_asid();
    "dr2_window_hold": test_dr2_window_hold();
    "dr3_phys_dup": test_dr3_phys_dup();
    "dr5_confidence": test_dr5_confidence();
    "dr7_merged_target": test_dr7_merged_target();
    "dr8_tracker": test_dr8_tracker();
    "tracker_age_lowered": test_tracker_age_lowered();
    "dr10_latency": test_dr10_latency();
    "dr12_demotion": test_dr12_demotion();
    "corner_overwrite": test_corner_overwrite();
    "corner_self_feeding": test_corner_self_feeding();
    "corner_abort": test_corner_abort();
    "corner_base_change": test_corner_base_change();
    "corner_alias": test_corner_alias();
    "flush_ctx_inflight": test_flush_ctx_inflight();
    "priv_change": test_priv_change();
    "hop_duplicate": test_hop_duplicate();
    "dtlb_miss_fault": test_dtlb_miss_fault();
    "queue_full_ready_low": test_queue_full_ready_low();
    "noise": test_noise();
    "decode_classes": test_decode_classes();
    "table_full_set": test_table_full_set();
    "sp_replacement": test_sp_replacement();
    "asid_map_full": test_asid_map_full();
    "window_at_response": test_window_at_response();
    "late_drop": test_late_drop();
    "late_held": test_late_held();
    "requester_ids": test_requester_ids();
    "requester_throttle": test_requester_throttle();
    "shadow_recover": test_shadow_recover();
    "extractor_backpressure": test_extractor_backpressure();
    "hop_hash_collision": test_hop_hash_collision();
    "hop_sibling_issued": test_hop_sibling_issued();
    "hop_filter_collision": test_hop_filter_collision();
    "hop_after_late": test_hop_after_late();
    "dr2_window_second_entry": test_dr2_window_second_entry();
    "spatial_replay": test_spatial_replay();
    "stride_stale_trigger": test_stride_stale_trigger();
    "spatial_disabled": test_spatial_disabled();
    "baseline_degree_zero": test_baseline_degree_zero();
    "theta_cov_edge": test_theta_cov_edge();
    "accuracy_l1_used": test_accuracy_l1_used();
    "tracker_alloc_overlap": test_tracker_alloc_overlap();
    "tracker_dup_dead_response": test_tracker_dup_dead_response();
    "tracker_miss_held": test_tracker_miss_held();
    "line_buffer_order": test_line_buffer_order();
    "friendly_fault_kept": test_friendly_fault_kept();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
