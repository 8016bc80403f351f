module cpf_tb_top
  import cpf_pkg::*;
  import cpf_tb_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT,
    parameter int unsigned CT_ENTRIES   = CT_ENTRIES_DEFAULT,
    parameter int unsigned NODE_ENTRIES = NODE_ENTRIES_DEFAULT
);

  // 533 MHz
  localparam int HALF_PERIOD_PS = 938;
  localparam int RESET_CYCLES = 8;
  localparam int NOISE_WARMUP = 50000;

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
  ) u_refmodel (.*);

  // environment
  cpf_tb_trace trace;
  cpf_tb_dtlb dtlb;
  cpf_tb_hier hier;
  cpf_tb_core core;
  cpf_tb_rng port_rng;

  string trace_path;
  string kernel = "unknown";
  string noise_name = "none";
  longint unsigned seed = 1;
  bit noise = 0;
  int corr = 1;
  longint max_cycles = 4_000_000;
  longint stall_cycles = 20_000;
  int score_window = 2000;
  int req_ready_permille = 1000;
  int drain_cycles = 2000;
  string pf_log = "";

  bit running = 0;
  longint cycle = 0;
  int errors = 0;
  bit req_waiting = 0;
  cpf_request_t req_held;
  bit [31:0] event_count[NUM_EVENTS];

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_PS) clk = ~clk;
  end

  task automatic drive_idle();
    core_cpf_commit_valid_s0 = '0;
    core_cpf_commit_s0 = '0;
    l1_cpf_demand_valid_s0 = '0;
    l1_cpf_demand_s0 = '0;
    l1_cpf_fill_valid_s0 = 1'b0;
    l1_cpf_fill_s0 = '0;
    dtlb_cpf_req_ready_s10 = 1'b0;
    dtlb_cpf_rsp_valid_s11 = 1'b0;
    dtlb_cpf_rsp_s11 = '0;
    l1_cpf_req_ready_s12 = 1'b0;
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
  endtask

  // apb3 driver
  task automatic apb_access(input bit write, input int unsigned addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    int waited = 0;
    @(negedge clk);
    apb_cpf_psel_s0 = 1'b1;
    apb_cpf_penable_s0 = 1'b0;
    apb_cpf_pwrite_s0 = write;
    apb_cpf_paddr_s0 = APB_ADDR_W'(addr);
    apb_cpf_pwdata_s0 = wdata;
    @(negedge clk);
    apb_cpf_penable_s0 = 1'b1;
    #1;
    while (cpf_apb_pready_s0 !== 1'b1) begin
      waited++;
      if (waited > 100_000) $fatal(1, "APB access to 0x%03x never completed", addr);
      @(negedge clk);
      #1;
    end
    rdata = cpf_apb_prdata_s0;
    error = cpf_apb_pslverr_s0;
    @(negedge clk);
    apb_cpf_psel_s0 = 1'b0;
    apb_cpf_penable_s0 = 1'b0;
    apb_cpf_pwrite_s0 = 1'b0;
  endtask

  task automatic apb_write(input int unsigned addr, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb_access(1'b1, addr, data, unused, error);
    if (error !== 1'b0) $fatal(1, "APB write of 0x%08x to 0x%03x failed", data, addr);
  endtask

  task automatic apb_read(input int unsigned addr, output logic [31:0] data);
    logic error;
    apb_access(1'b0, addr, 32'h0, data, error);
    if (error !== 1'b0) $fatal(1, "APB read of 0x%03x failed", addr);
  endtask

  // +regs=OFFSET:VALUE,... in hex, written in order after reset
  task automatic write_registers(input string list);
    int start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        int unsigned offset;
        logic [31:0] value;
        if ($sscanf(list.substr(start, i - 1), "%h:%h", offset, value) != 2)
          $fatal(1, "bad +regs entry '%s'", list.substr(start, i - 1));
        apb_write(offset, value);
        start = i + 1;
      end
    end
  endtask

  // request port checks the environment relies on
  function automatic void check_request();
    if (cpf_l1_req_cancel_s12 && !cpf_l1_req_valid_s12) begin
      errors++;
      $error("cycle %0d: request cancel without valid", cycle);
    end
    if (req_waiting && (!cpf_l1_req_valid_s12 || cpf_l1_req_s12 != req_held)) begin
      errors++;
      $error("cycle %0d: presented request withdrawn or changed before it was accepted", cycle);
    end
  endfunction

  function automatic void accept_request();
    cpf_request_t req = cpf_l1_req_s12;
    longint unsigned vline;
    bit scored = 0;
    bit any_load = 0;
    if (cpf_l1_req_cancel_s12) begin
      hier.cancelled++;
      return;
    end
    if (!dtlb.hit_ppn.exists(longint'(req.pline) >> 6)) begin
      errors++;
      $error("cycle %0d: request for line 0x%0x whose page no DTLB probe hit", cycle, req.pline);
    end
    if (req.asid != '0) begin
      errors++;
      $error("cycle %0d: request of ASID 0x%0x, current is 0", cycle, req.asid);
    end
    if (cpf_requester_engine(req.requester) == ENGINE_CORR) begin
      vline = hier.reverse_line(longint'(req.pline));
      scored = trace.target_lines.ahead(vline, core.head, score_window);
      any_load = trace.load_lines.ahead(vline, core.head, score_window);
    end
    void'(hier.accept(req, cycle, core.head, core.measuring(), core.committed >= NOISE_WARMUP,
                      scored, any_load));
  endfunction

  // the environment runs at the falling edge: it reads what the block
  // presented after the rising edge and drives what the next one samples
  function automatic void step();
    cpf_fill_t fill;
    cpf_feedback_t event_out;
    cpf_tlb_rsp_t rsp;
    bit req_ready;

    cycle++;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles without reaching the end", cycle);
    if (!core.finished && cycle - core.last_commit_cycle > stall_cycles)
      $fatal(1, "watchdog: no commit for %0d cycles at record %0d", stall_cycles, core.head);

    hier.begin_cycle(cycle);
    core.step(cycle);

    core_cpf_commit_valid_s0 = '0;
    core_cpf_commit_s0 = '0;
    foreach (core.commit_lane[lane]) begin
      core_cpf_commit_valid_s0[lane] = 1'b1;
      core_cpf_commit_s0[lane] = core.commit_lane[lane];
    end
    l1_cpf_demand_valid_s0 = '0;
    l1_cpf_demand_s0 = '0;
    foreach (core.demand_lane[lane]) begin
      l1_cpf_demand_valid_s0[lane] = 1'b1;
      l1_cpf_demand_s0[lane] = core.demand_lane[lane];
    end

    l1_cpf_fill_valid_s0 = hier.next_beat(cycle, fill);
    l1_cpf_fill_s0 = fill;

    check_request();
    req_ready = hier.ready() &&
        (req_ready_permille >= 1000 || port_rng.below(1000) < req_ready_permille);
    l1_cpf_req_ready_s12 = req_ready;
    if (cpf_l1_req_valid_s12 && req_ready) accept_request();
    req_waiting = cpf_l1_req_valid_s12 && !req_ready;
    req_held = cpf_l1_req_s12;

    dtlb_cpf_req_ready_s10 = dtlb.ready();
    if (cpf_dtlb_req_valid_s10 && dtlb_cpf_req_ready_s10) dtlb.probe(cpf_dtlb_req_s10, cycle);
    dtlb_cpf_rsp_valid_s11 = dtlb.response(cycle, rsp);
    dtlb_cpf_rsp_s11 = rsp;

    hier.lookup_l2(cycle);

    l1_cpf_feedback_valid_s0 = hier.next_feedback(1'b0, event_out);
    l1_cpf_feedback_s0 = event_out;
    l2_cpf_feedback_valid_s0 = hier.next_feedback(1'b1, event_out);
    l2_cpf_feedback_s0 = event_out;
    mem_cpf_pressure_s0 = hier.pressure(cycle);
  endfunction

  always @(negedge clk) begin
    if (running) step();
  end

  function automatic string percent(longint part, longint whole);
    if (whole == 0) return "na";
    return $sformatf("%0.2f", 100.0 * real'(part) / real'(whole));
  endfunction

  // one line per accepted request, for looking into a run
  function automatic void write_pf_log();
    int fd = $fopen(pf_log, "w");
    $fdisplay(fd,
              "# cycle head engine level pline vline state late in_flight measured scored any_load requester load_id");
    foreach (hier.pf[id]) begin
      cpf_tb_pf_t p = hier.pf[id];
      $fdisplay(fd, "%0d %0d %0d %0d %0x %0x %s %0d %0d %0d %0d %0d %0d %0d", p.cycle, p.head,
                p.engine, p.level, p.pline, hier.reverse_line(p.pline), p.state.name(), p.late,
                p.in_flight, p.measured, p.scored, p.any_load, p.requester, p.load_id);
    end
    $fclose(fd);
  endfunction

  function automatic void report();
    int issued[NUM_ENGINES];
    int used[NUM_ENGINES];
    int late[NUM_ENGINES];
    int redundant[NUM_ENGINES];
    int unused_evicted[NUM_ENGINES];
    int scored = 0;
    int any_load = 0;
    int corr_after_warm = 0;
    int measured_instructions = core.marker_commit[CPF_TB_MARK_END] -
        core.marker_commit[CPF_TB_MARK_MEASURE];
    longint measured_cycles = core.marker_cycle[CPF_TB_MARK_END] -
        core.marker_cycle[CPF_TB_MARK_MEASURE];
    int after_warm_instructions = core.committed - NOISE_WARMUP;
    string targets = "";
    string line;

    foreach (issued[e]) begin
      issued[e] = 0;
      used[e] = 0;
      late[e] = 0;
      redundant[e] = 0;
      unused_evicted[e] = 0;
    end
    foreach (hier.pf[id]) begin
      cpf_tb_pf_t p = hier.pf[id];
      if (p.engine == ENGINE_CORR && p.after_warm) corr_after_warm++;
      if (!p.measured) continue;
      issued[p.engine]++;
      if (p.state == PF_USED) used[p.engine]++;
      if (p.state == PF_USED && p.late) late[p.engine]++;
      if (p.state == PF_REDUNDANT) redundant[p.engine]++;
      if (p.state == PF_UNUSED) unused_evicted[p.engine]++;
      if (p.engine == ENGINE_CORR && p.scored) scored++;
      if (p.engine == ENGINE_CORR && p.any_load) any_load++;
    end
    foreach (trace.target_pc[k])
      targets = {targets, k == 0 ? "" : ",", $sformatf("%0x", trace.target_pc[k])};

    foreach (trace.target_pc[k]) begin
      $display("CPF_TARGET kernel=%s corr=%0d noise=%s pc=%0x model_misses=%0d misses=%0d", kernel,
               corr, noise_name, trace.target_pc[k], trace.target_misses_model[k],
               core.target_misses_pc[trace.target_pc[k]]);
    end
    line = "CPF_EVENTS";
    foreach (event_count[e]) line = {line, $sformatf(" %0s=%0d", cpf_event_e'(e), event_count[e])};
    $display("%s", line);

    line = $sformatf("CPF_RESULT test=top_trace kernel=%s seed=%0d corr=%0d noise=%s", kernel, seed,
                     corr, noise_name);
    line = {line, $sformatf(" commit_width=%0d ct_entries=%0d node_entries=%0d", COMMIT_WIDTH,
                            CT_ENTRIES, NODE_ENTRIES)};
    line = {line, $sformatf(" instructions=%0d cycles=%0d measured_instructions=%0d", core.committed,
                            cycle, measured_instructions)};
    line = {line, $sformatf(" measured_cycles=%0d ipc=%0.3f", measured_cycles,
                            measured_cycles > 0 ? real'(measured_instructions) / real'(measured_cycles) : 0.0)};
    line = {line, $sformatf(" targets=%s target_misses=%0d target_late=%0d", targets,
                            core.target_misses, core.target_late)};
    line = {line, $sformatf(" loads=%0d load_misses=%0d", core.measured_loads, core.measured_misses)};
    line = {line, $sformatf(" prefetch_hits=%0d", core.measured_prefetch_hits)};
    line = {line, $sformatf(" corr_issued=%0d corr_used=%0d corr_late=%0d corr_redundant=%0d",
                            issued[ENGINE_CORR], used[ENGINE_CORR], late[ENGINE_CORR],
                            redundant[ENGINE_CORR])};
    line = {line, $sformatf(" corr_unused_evicted=%0d corr_accuracy=%s", unused_evicted[ENGINE_CORR],
                            percent(longint'(used[ENGINE_CORR]), longint'(issued[ENGINE_CORR])))};
    line = {line, $sformatf(" corr_scored=%0d corr_score=%s score_window=%0d", scored,
                            percent(longint'(scored), longint'(issued[ENGINE_CORR])), score_window)};
    line = {line, $sformatf(" corr_any_load=%0d", any_load)};
    line = {line, $sformatf(" corr_after_50k=%0d instructions_after_50k=%0d corr_per_kilo_after_50k=%0.3f",
                            corr_after_warm, after_warm_instructions,
                            after_warm_instructions > 0 ?
                                1000.0 * real'(corr_after_warm) / real'(after_warm_instructions) : 0.0)};
    line = {line, $sformatf(" stride_issued=%0d stride_used=%0d stream_issued=%0d stream_used=%0d",
                            issued[ENGINE_STRIDE], used[ENGINE_STRIDE], issued[ENGINE_STREAM],
                            used[ENGINE_STREAM])};
    line = {line, $sformatf(" spatial_issued=%0d spatial_used=%0d cancelled=%0d dram_lines=%0d",
                            issued[ENGINE_SPATIAL], used[ENGINE_SPATIAL], hier.cancelled,
                            hier.dram_lines)};
    line = {line, $sformatf(" branches=%0d mispredicts=%0d tlb_probes=%0d errors=%0d", core.branches,
                            core.mispredicts, dtlb.probes, errors)};
    line = {line, $sformatf(" monitor_errors=%0d refmodel_unpredicted=%0d refmodel_mismatches=%0d",
                            u_monitor.error_count, u_refmodel.unpredicted_count,
                            u_refmodel.drop_mismatch_count + longint'(u_refmodel.register_count))};
    $display("%s", line);
  endfunction

  initial begin
    automatic string tlb_mode = "offset";
    string alias_pair;
    logic [31:0] id;
    automatic int pressure = -1;
    automatic string reg_writes;

    // a real falling edge, so the asynchronous reset acts before the first
    // clock edge whatever the random initial state of rst_n
    drive_idle();
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;

    if (!$value$plusargs("trace=%s", trace_path)) $fatal(1, "no +trace=<file>");
    void'($value$plusargs("kernel=%s", kernel));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("corr=%d", corr));
    void'($value$plusargs("noise=%s", noise_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("stall_cycles=%d", stall_cycles));
    void'($value$plusargs("score_window=%d", score_window));
    void'($value$plusargs("req_ready=%d", req_ready_permille));
    void'($value$plusargs("pressure=%d", pressure));
    void'($value$plusargs("tlb_mode=%s", tlb_mode));
    void'($value$plusargs("pf_log=%s", pf_log));
    if (noise_name == "random_values") noise = 1;
    else if (noise_name != "none" && noise_name != "") $fatal(1, "unknown +noise=%s", noise_name);
    else noise_name = "none";

    trace = new(seed);
    trace.load(trace_path);
    trace.select_targets();
    dtlb = new(seed);
    dtlb.offset_mode = tlb_mode != "identity";
    void'($value$plusargs("tlb_miss=%d", dtlb.miss_permille));
    void'($value$plusargs("tlb_fault=%d", dtlb.fault_permille));
    void'($value$plusargs("tlb_ready=%d", dtlb.ready_permille));
    if ($value$plusargs("tlb_alias=%s", alias_pair)) begin
      dtlb.alias_enable = 1;
      void'($sscanf(alias_pair, "%h:%h", dtlb.alias_vpn, dtlb.alias_target_vpn));
    end
    hier = new(trace, dtlb, seed, noise);
    hier.pressure_force = pressure;
    core = new(trace, hier, COMMIT_WIDTH, noise, seed);
    port_rng = new(seed ^ 64'h706f_7274);
    $display("top_trace: %s, %0d records, replay %0d to %0d, measured from %0d, %0d target loads",
             trace_path, trace.rec.size(), trace.marker[CPF_TB_MARK_WARMUP],
             trace.marker[CPF_TB_MARK_END], trace.marker[CPF_TB_MARK_MEASURE],
             trace.target_pc.size());

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    apb_read(CPF_REG_ID, id);
    if (id !== CPF_ID_VALUE) $fatal(1, "ID register reads 0x%08x, expected 0x%08x", id, CPF_ID_VALUE);
    if (corr == 0) apb_write(CPF_REG_CTRL, CPF_CTRL_RESET & ~(32'h1 << CPF_CTRL_ENGINE_BIT));
    if ($value$plusargs("regs=%s", reg_writes)) write_registers(reg_writes);

    @(negedge clk);
    running = 1;
    wait (core.finished);
    repeat (drain_cycles) @(posedge clk);

    foreach (event_count[e]) apb_read(CPF_REG_EVENT + 4 * e, event_count[e]);

    // the model takes the last read at the edge that ends it
    @(posedge clk);
    u_refmodel.finish_check();
    report();
    if (pf_log != "") write_pf_log();
    if (errors > 0) $fatal(1, "top_trace: %0d errors", errors);
    if (u_monitor.error_count > 0)
      $fatal(1, "top_trace: monitor reported %0d errors, first: %s", u_monitor.error_count,
             u_monitor.first_error);
    if (u_refmodel.error_count > 0)
      $fatal(1, "top_trace: reference model reported %0d errors, first: %s",
             u_refmodel.error_count, u_refmodel.first_error);
    if (core.marker_commit[CPF_TB_MARK_END] <= core.marker_commit[CPF_TB_MARK_MEASURE])
      $fatal(1, "top_trace: no measured region");
    $finish;
  end

endmodule
