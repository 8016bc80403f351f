module tb_detector;
  import cpf_pkg::*;

  parameter int unsigned COMMIT_WIDTH = 8;
  parameter int unsigned NODE_ENTRIES = 16;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned DRAIN_CYCLES = 2000;

  import "DPI-C" function void model_init(
    input int width,
    input int nodes
  );
  import "DPI-C" function void model_set_enable(input int value);
  import "DPI-C" function int model_busy();
  import "DPI-C" function void model_outputs(
    input int use_valid,
    input int use_index,
    input int edge_valid,
    input int key_cpc,
    input int key_pctag,
    input int key_ctx,
    input int key_priv,
    input int is_load,
    input int p_width,
    input int p_sign,
    input int p_friendly,
    input int p_level,
    input int s_cpc,
    input int s_pctag,
    input int s_op,
    input int s_word,
    input int s_operand,
    input int s_chain_second,
    input int s_imm,
    input int s_sp,
    input int s_width,
    input int s_sign,
    input int s_target,
    input int sp_valid,
    input int sp_cpc,
    input int sp_pctag,
    input int sp_reg,
    input int sp_ctx,
    input int ev_drop,
    input int ev_abort,
    input int ev_busy,
    input int ev_recorded,
    input int ev_edge,
    input int ev_other
  );
  import "DPI-C" function void model_lane(
    input int valid,
    input int kind,
    input int op,
    input int imm_form,
    input int word_form,
    input int width,
    input int sign,
    input int rd_write,
    input int rs1_used,
    input int rs2_used,
    input int rd,
    input int rs1,
    input int rs2,
    input int imm,
    input int cpc,
    input int pctag,
    input int ctx,
    input int priv,
    input int cand_hit,
    input int cand_idx,
    input int producer,
    input int friendly,
    input int target,
    input int level
  );
  import "DPI-C" function void model_cycle_end(
    input int invalidate,
    input int invalidate_ctx
  );
  import "DPI-C" function longint model_stat(input int which);
  import "DPI-C" function int model_finish();

  logic clk;
  logic rst_n;
  cpf_cfg_t cfg;
  cpf_lane_t [COMMIT_WIDTH-1:0] lane;
  cpf_control_t control;
  logic use_valid;
  logic [CAND_IDX_W-1:0] use_index;
  logic edge_valid;
  cpf_edge_t edge_out;
  logic [SP_IDX_W-1:0] edge_sp_index;
  cpf_sp_key_t sp_lookup_key;
  logic sp_valid;
  cpf_sp_key_t sp_key;
  logic [SP_IDX_W-1:0] sp_index;
  cpf_events_t events;

  cpf_corr_detector #(
      .COMMIT_WIDTH(COMMIT_WIDTH),
      .NODE_ENTRIES(NODE_ENTRIES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(cfg),
      .ingest_all_lane_s2(lane),
      .ingest_all_control_s2(control),
      .detector_sample_use_valid_s3(use_valid),
      .detector_sample_use_index_s3(use_index),
      .detector_table_edge_valid_s4(edge_valid),
      .detector_table_edge_s4(edge_out),
      .detector_table_sp_index_s4(edge_sp_index),
      .detector_sp_lookup_key_s3(sp_lookup_key),
      .detector_sp_alloc_valid_s4(sp_valid),
      .detector_sp_alloc_key_s4(sp_key),
      .sp_detector_alloc_index_s4(sp_index),
      .detector_regs_events(events)
  );

  // source predictor stand-in, answers from the key alone
  assign sp_index = SP_IDX_W'(sp_key.cpc ^ (sp_key.cpc >> 3) ^ (sp_key.cpc >> 6) ^
                              CPC_W'(sp_key.pctag) ^ CPC_W'(sp_key.reg_index) ^ CPC_W'(sp_key.ctx));

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // seeded generator
  longint unsigned rng_state;

  function automatic int unsigned rnd(input int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'(rng_state % 64'(range));
  endfunction

  // program under test
  cpf_lane_t program_q[$];
  int invalidate_at[$];
  int invalidate_ctx_at[$];
  int lanes_per_cycle;
  int cycle;
  int sent;
  logic [CTX_W-1:0] cur_ctx;
  logic [PRIV_W-1:0] cur_priv;
  int next_cpc;
  bit dense;

  function automatic cpf_lane_t blank();
    cpf_lane_t l;
    l = '0;
    l.valid = 1'b1;
    l.kind = REC_INSN;
    l.ctx = cur_ctx;
    l.priv = cur_priv;
    l.cpc = CPC_W'(next_cpc);
    l.pctag = PCTAG_W'(next_cpc * 7);
    next_cpc = next_cpc + 1;
    l.width = cpf_width_e'(rnd(4));
    l.sign = rnd(2) == 1;
    l.value = {rnd(32'hffffffff), rnd(32'hffffffff)};
    return l;
  endfunction

  function automatic cpf_lane_t ld(input int rd, input int rs1, input int imm, input bit target,
                                   input int cpc = -1);
    cpf_lane_t l;
    l = blank();
    if (cpc >= 0) l.cpc = CPC_W'(cpc);
    if (cpc >= 0) l.pctag = PCTAG_W'(cpc * 7);
    l.op = OP_LOAD;
    l.rd = REG_W'(rd);
    l.rd_write = rd != 0;
    l.rs1 = REG_W'(rs1);
    l.rs1_used = 1'b1;
    l.imm = IMM_W'(imm);
    l.target = target;
    l.cand_hit = target;
    l.level = cpf_level_e'(rnd(2));
    return l;
  endfunction

  function automatic cpf_lane_t root_ld(input int rd, input int rs1, input int imm,
                                        input int cpc = -1);
    cpf_lane_t l;
    l = ld(rd, rs1, imm, 1'b0, cpc);
    l.producer = 1'b1;
    l.cand_hit = 1'b1;
    l.cand_idx = CAND_IDX_W'(rnd(CAND_ENTRIES));
    l.friendly = rnd(2) == 1;
    l.level = cpf_level_e'(rnd(2));
    return l;
  endfunction

  function automatic cpf_lane_t alu(input cpf_op_e op, input int rd, input int rs1, input int rs2,
                                    input bit imm_form, input int imm);
    cpf_lane_t l;
    l = blank();
    l.op = op;
    l.rd = REG_W'(rd);
    l.rd_write = rd != 0;
    l.rs1 = REG_W'(rs1);
    l.rs1_used = 1'b1;
    l.rs2 = REG_W'(rs2);
    l.rs2_used = !imm_form;
    l.imm_form = imm_form;
    l.word_form = rnd(4) == 0;
    l.imm = IMM_W'(imm);
    return l;
  endfunction

  function automatic cpf_lane_t other(input int rd);
    cpf_lane_t l;
    l = blank();
    l.op = OP_OTHER;
    l.rd = REG_W'(rd);
    l.rd_write = rd != 0;
    return l;
  endfunction

  function automatic cpf_lane_t nop();
    cpf_lane_t l;
    l = blank();
    l.op = OP_NONE;
    l.rs1 = REG_W'(rnd(8));
    l.rs1_used = 1'b1;
    return l;
  endfunction

  function automatic cpf_lane_t event_record(input cpf_rec_kind_e kind);
    cpf_lane_t l;
    l = '0;
    l.valid = 1'b1;
    l.kind = kind;
    l.ctx = cur_ctx;
    l.priv = cur_priv;
    return l;
  endfunction

  task automatic push(input cpf_lane_t l);
    program_q.push_back(l);
  endtask

  task automatic fillers(input int count);
    for (int i = 0; i < count; i++) begin
      push(nop());
    end
  endtask

  // random commit stream
  task automatic random_program(input int count);
    for (int i = 0; i < count; i++) begin
      int pick;
      cpf_lane_t l;

      pick = int'(rnd(1000));
      if (pick < 3) begin
        cpf_rec_kind_e kind;
        kind = cpf_rec_kind_e'(1 + rnd(3));
        if (kind == REC_CONTEXT_SWITCH) begin
          cur_ctx = CTX_W'(rnd(ASID_MAP_ENTRIES));
          if (rnd(2) == 0) begin
            invalidate_at.push_back(sent + program_q.size());
            invalidate_ctx_at.push_back(int'(cur_ctx));
          end
        end
        l = event_record(kind);
        if (kind == REC_TRAP && rnd(2) == 0) cur_priv = (cur_priv == PRIV_U) ? PRIV_S : PRIV_U;
      end else if (pick < 4) begin
        cur_priv = (cur_priv == PRIV_U) ? PRIV_S : PRIV_U;
        l = nop();
      end else if ((pick < 150) && !dense) begin
        l = nop();
      end else if (pick < 250) begin
        l = other(int'(rnd(8)));
      end else if (pick < 520) begin
        if (rnd(60) == 0) begin
          l = root_ld(int'(rnd(8)), int'(rnd(8)), int'(rnd(4096)), int'(rnd(16)));
        end else begin
          l = ld(int'(rnd(8)), int'(rnd(8)), int'(rnd(4096)), rnd(3) == 0, int'(rnd(64)));
          l.producer = 1'b0;
        end
      end else if (pick < 570) begin
        l = ld(0, int'(rnd(8)), int'(rnd(4096)), rnd(2) == 0, int'(rnd(64)));
        l.op = OP_FP_LOAD;
      end else begin
        cpf_op_e op;
        op = cpf_op_e'(int'(OP_ADD) + rnd(8));
        l = alu(op, int'(rnd(8)), int'(rnd(8)), int'(rnd(8)), rnd(2) == 0, int'(rnd(4096)));
        l.cpc = CPC_W'(rnd(64));
      end
      if (l.valid && (l.kind == REC_INSN) && (l.op != OP_LOAD)) begin
        l.producer = rnd(8) == 0;
      end
      l.friendly = rnd(2) == 0;
      push(l);
    end
  endtask

  // drive one cycle of lanes from the program
  task automatic drive_cycle(input int width);
    int n;
    logic invalidate;
    logic [CTX_W-1:0] invalidate_ctx;

    invalidate = 1'b0;
    invalidate_ctx = '0;
    n = (width > int'(program_q.size())) ? int'(program_q.size()) : width;
    lane = '0;
    for (int i = 0; i <= n; i++) begin
      while ((invalidate_at.size() != 0) && (invalidate_at[0] <= sent) &&
             ((i < n) || (n == 0))) begin
        invalidate = 1'b1;
        invalidate_ctx = CTX_W'(invalidate_ctx_at[0]);
        void'(invalidate_at.pop_front());
        void'(invalidate_ctx_at.pop_front());
      end
      if (i < n) begin
        lane[i] = program_q.pop_front();
        sent++;
      end
    end

    control = '0;
    for (int i = 0; i < n; i++) begin
      control.trap |= lane[i].kind == REC_TRAP;
      control.flush |= lane[i].kind == REC_FLUSH;
      control.context_switch |= lane[i].kind == REC_CONTEXT_SWITCH;
      control.ctx  = lane[i].ctx;
      control.priv = lane[i].priv;
    end
    control.invalidate = invalidate;
    control.invalidate_ctx = invalidate_ctx;

    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      model_lane(int'(lane[i].valid), int'(lane[i].kind), int'(lane[i].op), int'(lane[i].imm_form),
                 int'(lane[i].word_form), int'(lane[i].width), int'(lane[i].sign),
                 int'(lane[i].rd_write), int'(lane[i].rs1_used), int'(lane[i].rs2_used),
                 int'(lane[i].rd), int'(lane[i].rs1), int'(lane[i].rs2), int'(lane[i].imm),
                 int'(lane[i].cpc), int'(lane[i].pctag), int'(lane[i].ctx), int'(lane[i].priv),
                 int'(lane[i].cand_hit), int'(lane[i].cand_idx), int'(lane[i].producer),
                 int'(lane[i].friendly), int'(lane[i].target), int'(lane[i].level));
    end
    model_cycle_end(int'(invalidate), int'(invalidate_ctx));
  endtask

  task automatic observe();
    int other_events;

    other_events = 0;
    for (int code = 0; code < NUM_EVENTS; code++) begin
      if (!(code inside {EV_COMMIT_DROP, EV_TREE_ABORT, EV_TRIGGER_BUSY, EV_TREE_RECORDED,
                         EV_EDGE_WRITTEN})) begin
        other_events += int'(events[code]);
      end
    end
    model_outputs(int'(use_valid), int'(use_index), int'(edge_valid), int'(edge_out.key.cpc),
                  int'(edge_out.key.pctag), int'(edge_out.key.ctx), int'(edge_out.key.priv),
                  int'(edge_out.producer.is_load), int'(edge_out.producer.width),
                  int'(edge_out.producer.sign), int'(edge_out.producer.friendly),
                  int'(edge_out.producer.level), int'(edge_out.succ.cpc), int'(edge_out.succ.pctag),
                  int'(edge_out.succ.op), int'(edge_out.succ.word_form),
                  int'(edge_out.succ.operand), int'(edge_out.succ.chain_second),
                  int'(edge_out.succ.imm), int'(edge_sp_index), int'(edge_out.succ.width),
                  int'(edge_out.succ.sign), int'(edge_out.succ.target), int'(sp_valid),
                  int'(sp_key.cpc), int'(sp_key.pctag), int'(sp_key.reg_index), int'(sp_key.ctx),
                  int'(events[EV_COMMIT_DROP]), int'(events[EV_TREE_ABORT]),
                  int'(events[EV_TRIGGER_BUSY]), int'(events[EV_TREE_RECORDED]),
                  int'(events[EV_EDGE_WRITTEN]), other_events);
  endtask

  // run the program, random lane counts unless a width is forced
  task automatic run_program(input int forced_width);
    while (program_q.size() != 0) begin
      @(negedge clk);
      observe();
      drive_cycle((forced_width > 0) ? forced_width : int'(1 + rnd(COMMIT_WIDTH)));
      cycle++;
    end
  endtask

  task automatic drain();
    int idle;

    idle = 0;
    while (idle < 4) begin
      @(negedge clk);
      observe();
      fillers(COMMIT_WIDTH);
      drive_cycle(COMMIT_WIDTH);
      cycle++;
      idle = (model_busy() != 0) ? 0 : idle + 1;
      if (cycle > int'(WATCHDOG_CYCLES)) begin
        $display("TEST %s FAIL (watchdog at cycle %0d)", test_name, cycle);
        $finish;
      end
    end
  endtask

  // directed cases
  task automatic test_overwrite();
    push(root_ld(10, 11, 0));
    push(alu(OP_ADD, 12, 10, 0, 1'b1, 16));
    push(other(10));
    push(ld(13, 10, 8, 1'b1));
    push(ld(14, 12, 0, 1'b1));
    push(alu(OP_ADD, 15, 14, 5, 1'b0, 0));
    push(ld(16, 15, 4, 1'b1));
    push(alu(OP_SUB, 17, 0, 16, 1'b0, 0));
    push(ld(18, 17, 0, 1'b1));
    push(alu(OP_XOR, 19, 16, 17, 1'b0, 0));
    push(alu(OP_AND, 20, 16, 16, 1'b0, 0));
    push(ld(21, 20, 0, 1'b1));
    push(alu(OP_OR, 22, 21, 0, 1'b0, 0));
    push(ld(23, 22, 0, 1'b1));
    fillers(130);
    run_program(0);
    drain();
  endtask

  task automatic test_chain();
    push(root_ld(10, 10, 8, 100));
    for (int i = 0; i < 40; i++) begin
      cpf_lane_t l;
      l = ld(10, 10, 8, 1'b1, 100);
      push(l);
      push(ld(11, 10, 0, 1'b0));
      fillers(1);
    end
    fillers(16);
    run_program(0);
    drain();
  endtask

  task automatic test_abort(input cpf_rec_kind_e kind);
    for (int position = 0; position < 3; position++) begin
      push(root_ld(5, 6, 0));
      push(alu(OP_ADD, 7, 5, 0, 1'b1, 64));
      push(ld(8, 7, 0, 1'b1));
      fillers(20 + 30 * position);
      if (kind == REC_CONTEXT_SWITCH) begin
        cur_ctx = cur_ctx + 1'b1;
        invalidate_at.push_back(sent + program_q.size());
        invalidate_ctx_at.push_back(int'(cur_ctx));
      end
      push(event_record(kind));
      if (kind == REC_TRAP) cur_priv = PRIV_S;
      push(ld(9, 8, 0, 1'b1));
      fillers(20);
      if (kind == REC_TRAP) begin
        push(event_record(REC_TRAP));
        cur_priv = PRIV_U;
      end
      fillers(150);
      run_program(0);
      drain();
    end
  endtask

  task automatic test_burst();
    push(root_ld(1, 2, 0));
    for (int i = 0; i < 160; i++) begin
      if ((i % 20 == 5) && (i < 120)) push(ld(3 + (i % 7), 1, i, 1'b1));
      else if (i == 126) push(ld(12, 1, i, 1'b1));
      else push(other(20 + (i % 8)));
    end
    run_program(COMMIT_WIDTH);
    drain();
  endtask

  task automatic test_full();
    push(root_ld(1, 2, 0));
    for (int i = 0; i < 40; i++) begin
      push(alu(OP_ADD, 2 + (i % 6), 1, 0, 1'b1, i));
      push(ld(8 + (i % 6), 2 + (i % 6), 0, 1'b1));
    end
    fillers(100);
    run_program(0);
    drain();
  endtask

  task automatic test_invalidate();
    for (int delay = 0; delay < 120; delay += 5) begin
      push(root_ld(5, 6, 0));
      for (int i = 0; i < 6; i++) begin
        push(ld(7 + i, 5 + (i != 0 ? 1 + i : 0), 0, 1'b1));
      end
      fillers(122 + delay);
      invalidate_at.push_back(sent + program_q.size() - 1);
      invalidate_ctx_at.push_back(int'(cur_ctx));
      fillers(60);
      run_program(COMMIT_WIDTH);
      drain();
    end
  endtask

  task automatic test_random(input int count);
    dense = (seed % 2) == 0;
    for (int round = 0; round < count; round++) begin
      random_program(400);
      run_program(((seed % 2) == 0) ? COMMIT_WIDTH : 0);
      if (rnd(4) == 0) drain();
    end
    drain();
  endtask

  string test_name;
  int seed;
  int errors;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    model_init(COMMIT_WIDTH, NODE_ENTRIES);
    cycle = 0;
    sent = 0;
    next_cpc = 200;
    cur_ctx = CTX_W'(rnd(ASID_MAP_ENTRIES));
    cur_priv = PRIV_U;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.engine_enable = '1;
    lane = '0;
    control = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (test_name)
      "overwrite": test_overwrite();
      "chain": test_chain();
      "trap": test_abort(REC_TRAP);
      "flush": test_abort(REC_FLUSH);
      "asid": test_abort(REC_CONTEXT_SWITCH);
      "burst": test_burst();
      "full": test_full();
      "invalidate": test_invalidate();
      "random": test_random(60);
      default: begin
        $display("tb: unknown test %s", test_name);
        $finish;
      end
    endcase

    errors = model_finish();

    // per-test expectations on top of the model comparison
    case (test_name)
      "overwrite": if (model_stat(1) != 1 || (NODE_ENTRIES >= 16 && model_stat(5) != 10)) errors++;
      "chain": if (model_stat(1) != 1 || model_stat(4) != 1) errors++;
      "trap", "flush", "asid": if (model_stat(2) != 3 || model_stat(1) != 0) errors++;
      "burst": begin
        if (model_stat(1) != 1) errors++;
        if ((COMMIT_WIDTH == 8) && (model_stat(6) != 1)) errors++;
      end
      "full": if (model_stat(4) != 1) errors++;
      "invalidate": if (model_stat(2) == 0 || model_stat(1) == 0) errors++;
      default: if (model_stat(1) == 0 || model_stat(2) == 0) errors++;
    endcase

    $display("tb: %s seed %0d width %0d nodes %0d: %0d cycles", test_name, seed, COMMIT_WIDTH,
             NODE_ENTRIES, cycle);
    $display("tb: trees %0d recorded %0d aborted %0d full %0d dropped %0d, edges %0d, drops %0d",
             model_stat(0), model_stat(1), model_stat(2), model_stat(4), model_stat(6), model_stat(
             5), model_stat(3));
    if (errors == 0 && cycle <= int'(WATCHDOG_CYCLES)) $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL (%0d errors)", test_name, errors);
    $finish;
  end

  // watchdog
  initial begin
    #(10 * (WATCHDOG_CYCLES + DRAIN_CYCLES));
    $display("TEST %s FAIL (watchdog)", test_name);
    $finish;
  end

endmodule
