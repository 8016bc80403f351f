module tb_executor;
  import cpf_pkg::*;
  import executor_model_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic rst_n;
  cpf_cfg_t cfg;
  cpf_control_t control;
  logic start_valid;
  cpf_start_t start;
  cpf_ct_lookup_t start_lookup_value;
  logic start_ready;
  logic [CT_LOOKUP_PORTS-1:0] lookup_valid;
  cpf_ct_lookup_t [CT_LOOKUP_PORTS-1:0] lookup;
  cpf_ct_result_t [CT_LOOKUP_PORTS-1:0] lookup_result;
  logic [SP_ENTRIES-1:0] sp_confident;
  cpf_sp_consumer_t [SP_ENTRIES-1:0] sp_owner;
  logic [SP_ENTRIES-1:0][XLEN-1:0] sp_prediction;
  logic [CHAIN_CONTEXTS-1:0] candidate_valid;
  cpf_candidate_t [CHAIN_CONTEXTS-1:0] candidate;
  logic [CHAIN_CONTEXTS-1:0] candidate_ready;
  cpf_events_t events;
  int cycle;

  // the extractor registers the start's lookup beside it
  function automatic cpf_ct_lookup_t start_lookup(input cpf_start_t presented);
    cpf_ct_lookup_t lookup;
    lookup = '0;
    lookup.key.ctx = presented.ctx;
    lookup.key.priv = presented.priv;
    if (presented.slot_valid) begin
      lookup.key.cpc   = presented.slot[presented.second].succ.cpc;
      lookup.key.pctag = presented.slot[presented.second].succ.pctag;
    end else begin
      lookup.by_index = 1'b1;
      lookup.index = presented.index;
      lookup.key.cpc = presented.cpc;
      lookup.key.pctag = presented.pctag;
    end
    return lookup;
  endfunction

  assign start_lookup_value = start_lookup(start);

  cpf_chain_executor dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(cfg),
      .ingest_all_control_s2(control),
      .extractor_executor_start_valid_s2(start_valid),
      .extractor_executor_start_s2(start),
      .extractor_executor_start_lookup_s2(start_lookup_value),
      .executor_extractor_start_ready_s2(start_ready),
      .executor_table_lookup_valid_s3(lookup_valid),
      .executor_table_lookup_s3(lookup),
      .table_executor_result_s3(lookup_result),
      .sp_executor_confident_s3(sp_confident),
      .sp_executor_owner_s3(sp_owner),
      .sp_executor_prediction_s3(sp_prediction),
      .executor_arbiter_valid_s8(candidate_valid),
      .executor_arbiter_candidate_s8(candidate),
      .arbiter_executor_ready_s8(candidate_ready),
      .executor_regs_events(events)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // the table and the extractor hand over the slot that continues, the one with the higher count
  // and slot 0 on a tie
  function automatic logic continuing_slot(input cpf_slot_t [SLOTS-1:0] slot);
    return slot[1].valid && (!slot[0].valid || (slot[1].count > slot[0].count));
  endfunction

  // correlation table answers in the same cycle, and the source predictor shows its entries
  // the models change between tests, so the cycle count is in the sensitivity list
  always @(lookup, lookup_valid, cycle) begin
    for (int port = 0; port < CT_LOOKUP_PORTS; port++) begin
      int found;
      lookup_result[port] = '0;
      if (lookup[port].by_index) begin
        found = index_hit(int'(lookup[port].index), lookup[port].key) ? int'(lookup[port].index) :
            -1;
      end else begin
        found = find_key(lookup[port].key);
      end
      if (lookup_valid[port] && found >= 0) begin
        lookup_result[port].hit   = 1'b1;
        lookup_result[port].index = CT_IDX_W'(found);
        lookup_result[port].entry = model_table[found];
        lookup_result[port].choice.second = continuing_slot(model_table[found].slot);
        lookup_result[port].choice.succ =
            model_table[found].slot[lookup_result[port].choice.second].succ;
      end
    end
    for (int index = 0; index < SP_ENTRIES; index++) begin
      sp_prediction[index] = model_sp_value[index];
      sp_confident[index] = model_sp_confident[index];
      sp_owner[index] = model_sp_owner[index];
    end
  end

  // bookkeeping
  int ready_percent;
  int slot_percent;
  int test_cycle;
  int passed;
  int failed;
  int errors;
  int dut_operations;
  int event_total[NUM_EVENTS];
  int max_queue;
  int all_busy_cycles;
  int lookups_by_port[CT_LOOKUP_PORTS];
  int refused_pushes;
  cpf_candidate_t accepted[$];
  cpf_start_t start_list[$];
  bit hop_feedback;
  logic [XLEN-1:0] memory_word;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    test_cycle <= test_cycle + 1;
    if (rst_n) begin
      for (int index = 0; index < CHAIN_CONTEXTS; index++) begin
        dut_operations += int'(dut.context_operation_s3[index]);
      end
      for (int code = 0; code < NUM_EVENTS; code++) begin
        event_total[code] += int'(events[code]);
      end
      if (int'(dut.queue_count_s3) > max_queue) max_queue = int'(dut.queue_count_s3);
      if (dut.context_idle_s3 == '0) all_busy_cycles++;
      for (int port = 0; port < CT_LOOKUP_PORTS; port++) begin
        lookups_by_port[port] += int'(lookup_valid[port]);
      end
      for (int index = 0; index < CHAIN_CONTEXTS; index++) begin
        if (candidate_valid[index] && candidate_ready[index] && !control.flush &&
            candidate[index].ctx == control.ctx && candidate[index].priv == control.priv) begin
          accepted.push_back(candidate[index]);
        end
      end
      // a dropped fork loses exactly the work the model finds below it
      if (dut.queue_push_s3 && !dut.queue_taken_s3) begin
        fail("start queue refused an accepted start");
      end
      for (int index = 0; index < CHAIN_CONTEXTS; index++) begin
        if (dut.context_fork_drop_s3[index]) begin
          refused_pushes++;
          model_refused(dut.context_fork_new_s3[index].value,
                        int'(dut.context_fork_new_s3[index].index),
                        int'(dut.context_fork_new_s3[index].budget),
                        dut.context_fork_new_slot_s3[index],
                        '{
                            ctx: dut.context_fork_new_s3[index].ctx,
                            priv: dut.context_fork_new_s3[index].priv,
                            level: dut.context_fork_new_s3[index].level,
                            probation: dut.context_fork_new_s3[index].probation,
                            root_index: dut.context_fork_new_s3[index].root_index,
                            root_cpc: dut.context_fork_new_root_cpc_s3[index],
                            trigger: dut.context_fork_new_s3[index].trigger
                        });
        end
      end
    end
  end

  // arbiter lanes with random back-pressure
  always @(negedge clk) begin
    for (int index = 0; index < CHAIN_CONTEXTS; index++) begin
      candidate_ready[index] <= (rng_below(100) < ready_percent);
    end
  end

  // start driver: holds each start until the handshake
  always @(posedge clk) begin
    if (rst_n && start_valid && start_ready && !control.flush && start.ctx == control.ctx &&
        start.priv == control.priv) begin
      void'(start_list.pop_front());
    end
  end

  always @(negedge clk) begin
    start_valid <= rst_n && (start_list.size() != 0);
    if (start_list.size() != 0) start <= start_list[0];
  end

  // wrappers
  task automatic fail(input string message);
    errors++;
    $display("  error at cycle %0d: %s", cycle, message);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    start_list.delete();
    model_expected.delete();
    model_lost.delete();
    model_lost_operations = 0;
    refused_pushes = 0;
    accepted.delete();
    model_operations = 0;
    model_max_trigger_operations = 0;
    dut_operations = 0;
    max_queue = 0;
    all_busy_cycles = 0;
    for (int code = 0; code < NUM_EVENTS; code++) event_total[code] = 0;
    for (int port = 0; port < CT_LOOKUP_PORTS; port++) lookups_by_port[port] = 0;
    control = '0;
    control.ctx = 3'd1;
    control.priv = PRIV_U;
    ready_percent = 100;
    slot_percent = 50;
    errors = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    test_cycle = 0;
  endtask

  function automatic string describe(input cpf_candidate_t value);
    return $sformatf(
        "addr=%h lvl=%0d cpc=%h ctx=%0d priv=%0d prob=%0d root=%0d trig=%0d hop=%0d:%0d/%h/%h/%0d/%0d/%0d/%0d",
        value.addr,
        value.level,
        value.trigger_cpc,
        value.ctx,
        value.priv,
        value.probation,
        value.root_index,
        value.trigger,
        value.hop_valid,
        value.hop_valid ? value.hop.index : 0,
        value.hop_valid ? value.hop.cpc : 0,
        value.hop_valid ? value.hop.pctag : 0,
        value.hop_valid ? value.hop.offset : 0,
        value.hop_valid ? value.hop.width : 0,
        value.hop_valid ? value.hop.sign : 0,
        value.hop_valid ? value.hop.budget : 0
    );
  endfunction

  task automatic wait_drain(input int limit);
    int quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (start_list.size() == 0 && !start_valid && dut.context_idle_s3 == '1 &&
          !dut.queue_valid_s3 && dut.context_fork_pending_s3 == '0 && candidate_valid == '0)
        quiet++;
      else quiet = 0;
      if (test_cycle > limit) begin
        fail("watchdog: executor did not drain");
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // compare accepted candidates with the model, as multisets, less the work of refused forks
  task automatic compare();
    int counts[string];
    foreach (model_expected[index]) counts[describe(model_expected[index])]++;
    foreach (model_lost[index]) begin
      string key;
      key = describe(model_lost[index]);
      if (!counts.exists(key) || counts[key] == 0) fail({"refused fork lost unexpected ", key});
      else counts[key]--;
    end
    foreach (accepted[index]) begin
      string key;
      key = describe(accepted[index]);
      if (!counts.exists(key) || counts[key] == 0) fail({"unexpected candidate ", key});
      else counts[key]--;
    end
    foreach (counts[key]) begin
      if (counts[key] != 0) fail({"missing candidate ", key});
    end
    if (dut_operations != model_operations - model_lost_operations) begin
      fail($sformatf(
           "operations %0d, model %0d less %0d lost",
           dut_operations,
           model_operations,
           model_lost_operations
           ));
    end
    if (refused_pushes != event_total[EV_START_FULL]) begin
      fail($sformatf(
           "%0d pushes refused, EV_START_FULL %0d", refused_pushes, event_total[EV_START_FULL]));
    end
    if (model_max_trigger_operations > CHAIN_BUDGET) begin
      fail($sformatf("model trigger ran %0d operations", model_max_trigger_operations));
    end
  endtask

  task automatic finish_test(input string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s (%0d cycles, %0d candidates, %0d operations)", name, test_cycle,
               accepted.size(), dut_operations);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endtask

  // table building
  function automatic cpf_ct_key_t make_key(input int unsigned number, input logic [CTX_W-1:0] ctx,
                                           input logic [PRIV_W-1:0] priv);
    cpf_ct_key_t key;
    key.cpc   = CPC_W'(number * 37 + 5);
    key.pctag = PCTAG_W'(number);
    key.ctx   = ctx;
    key.priv  = priv;
    return key;
  endfunction

  function automatic void clear_table();
    for (int index = 0; index < MODEL_ENTRIES; index++) model_table[index] = '0;
    for (int index = 0; index < SP_ENTRIES; index++) begin
      model_sp_value[index] = '0;
      model_sp_confident[index] = 1'b0;
      model_sp_owner[index] = '0;
    end
  endfunction

  function automatic void set_entry(input int index, input cpf_ct_key_t key, input bit is_load);
    model_table[index] = '0;
    model_table[index].valid = 1'b1;
    model_table[index].key = key;
    model_table[index].producer.is_load = is_load;
    model_table[index].producer.width = WIDTH_DOUBLE;
    model_table[index].conf = 2'd1;
  endfunction

  function automatic cpf_succ_t make_succ(
      input cpf_ct_key_t key, input cpf_op_e op, input logic word, input cpf_operand_e operand,
      input logic chain_second, input logic [IMM_W-1:0] imm, input int sp_index);
    cpf_succ_t succ;
    succ = '0;
    succ.cpc = key.cpc;
    succ.pctag = key.pctag;
    succ.op = op;
    succ.word_form = word;
    succ.operand = operand;
    succ.chain_second = chain_second;
    succ.imm = imm;
    succ.sp_idx = SP_IDX_W'(sp_index);
    succ.width = WIDTH_DOUBLE;
    succ.sign = 1'b0;
    return succ;
  endfunction

  function automatic void set_slot(input int index, input int slot, input cpf_succ_t succ,
                                   input int count);
    model_table[index].slot[slot].valid = 1'b1;
    model_table[index].slot[slot].succ  = succ;
    model_table[index].slot[slot].count = SLOT_CNT_W'(count);
  endfunction

  function automatic cpf_start_t make_start(input logic [XLEN-1:0] value, input int index,
                                            input int budget);
    cpf_start_t value_start;
    value_start = '0;
    value_start.value = value;
    value_start.index = CT_IDX_W'(index);
    value_start.cpc = model_table[index].key.cpc;
    value_start.pctag = model_table[index].key.pctag;
    value_start.ctx = model_table[index].key.ctx;
    value_start.priv = model_table[index].key.priv;
    value_start.budget = BUDGET_W'(budget);
    value_start.level = LEVEL_L1;
    value_start.root_index = CT_IDX_W'(index);
    value_start.trigger = TRIGGER_DEMAND;
    return value_start;
  endfunction

  // the extractor copies the root entry's slots into part of the starts
  function automatic cpf_start_t with_slots(input cpf_start_t value_start);
    cpf_start_t  result;
    cpf_ct_key_t key;
    result = value_start;
    key.cpc = value_start.cpc;
    key.pctag = value_start.pctag;
    key.ctx = value_start.ctx;
    key.priv = value_start.priv;
    if (index_hit(int'(value_start.index), key)) begin
      result.slot_valid = 1'b1;
      result.slot = model_table[value_start.index].slot;
      result.second = continuing_slot(result.slot);
    end
    return result;
  endfunction

  task automatic send(input cpf_start_t value_start);
    cpf_start_t sent;
    sent = value_start;
    if (rng_below(100) < slot_percent) sent = with_slots(value_start);
    void'(model_start(sent));
    start_list.push_back(sent);
  endtask

  // tests
  task automatic test_alu();
    logic [63:0] extremes[] = '{
        64'h0,
        64'hffff_ffff_ffff_ffff,
        64'h7fff_ffff_ffff_ffff,
        64'h8000_0000_0000_0000,
        64'h0000_0000_7fff_ffff,
        64'h0000_0000_8000_0000,
        64'h0000_0000_ffff_ffff,
        64'h1,
        64'hffff_ffff_8000_0000,
        64'h0123_4567_89ab_cdef
    };
    logic [5:0] amounts[] = '{6'd0, 6'd1, 6'd31, 6'd32, 6'd63};
    cpf_op_e ops[] = '{OP_ADD, OP_SUB, OP_SLL, OP_SRL, OP_SRA, OP_AND, OP_OR, OP_XOR};
    cpf_ct_key_t root_key;
    cpf_ct_key_t middle_key;
    cpf_ct_key_t load_key;
    int checks;
    reset_dut();
    clear_table();
    root_key   = make_key(1, 3'd1, PRIV_U);
    middle_key = make_key(2, 3'd1, PRIV_U);
    load_key   = make_key(3, 3'd1, PRIV_U);
    set_entry(0, root_key, 1'b1);
    set_entry(1, middle_key, 1'b0);
    set_slot(1, 0, make_succ(load_key, OP_LOAD, 1'b0, OPERAND_IMM, 1'b0, 12'd0, 0), 1);
    checks = 0;
    foreach (ops[op_index]) begin
      for (int word = 0; word < 2; word++) begin
        if (word == 1 && ops[op_index] inside {OP_AND, OP_OR, OP_XOR}) continue;
        for (int operand = 0; operand < 4; operand++) begin
          foreach (extremes[first]) begin
            int limit;
            limit = (operand == 0) ? amounts.size() + 3 : extremes.size();
            for (int second = 0; second < limit; second++) begin
              logic [IMM_W-1:0] imm;
              cpf_succ_t succ;
              imm = (second < amounts.size()) ? {6'd0, amounts[second]} :
                  (second == amounts.size()) ? 12'h7ff : (second == amounts.size() + 1) ? 12'h800 :
                  12'hfff;
              if (ops[op_index] inside {OP_SLL, OP_SRL, OP_SRA} && second < amounts.size()) begin
                imm = {6'd0, word ? {1'b0, amounts[second][4:0]} : amounts[second]};
              end
              // 0 immediate, 1 predicted second, 2 predicted first, 3 chain twice
              model_sp_value[second%SP_ENTRIES] = extremes[second];
              model_sp_confident[second%SP_ENTRIES] = 1'b1;
              model_sp_owner[second%SP_ENTRIES] =
                  consumer_of(make_succ(middle_key, OP_ADD, 1'b0, OPERAND_IMM, 1'b0, '0, 0), 3'd1);
              if (operand == 0 && ops[op_index] == OP_SUB) continue;
              succ = make_succ(
                  middle_key,
                  ops[op_index],
                  logic'(word),
                  operand == 0 ? OPERAND_IMM : operand == 3 ? OPERAND_CHAIN : OPERAND_PREDICTED,
                  operand == 2,
                  imm,
                  second % SP_ENTRIES
              );
              model_table[0].slot = '0;
              set_slot(0, 0, succ, 1);
              send(make_start(extremes[first], 0, CHAIN_BUDGET));
              wait_drain(test_cycle + 2000);
              checks++;
              if (operand == 3) break;
            end
          end
        end
      end
    end
    compare();
    $display("  %0d operand combinations", checks);
    finish_test("alu_extremes");
  endtask

  // random tables with two-slot entries, self loops and source operands
  task automatic build_random_table(input int entries, input logic [CTX_W-1:0] ctx,
                                    input int load_percent);
    cpf_op_e ops[] = '{OP_ADD, OP_SUB, OP_SLL, OP_SRL, OP_SRA, OP_AND, OP_OR, OP_XOR};
    int owner_of[int];
    int claimed;
    clear_table();
    claimed = 0;
    for (int index = 0; index < SP_ENTRIES; index++) begin
      model_sp_value[index] = rng_next();
      model_sp_confident[index] = (rng_below(100) < 80);
    end
    for (int index = 0; index < entries; index++) begin
      set_entry(index, make_key(index, ctx, PRIV_U), rng_below(2) == 1);
      for (int slot = 0; slot < SLOTS; slot++) begin
        cpf_succ_t succ;
        cpf_op_e op;
        int target;
        if (rng_below(100) < 25 && slot == 1) continue;
        target = rng_below(entries + 4);
        if (rng_below(100) < load_percent) op = (rng_below(10) == 0) ? OP_FP_LOAD : OP_LOAD;
        else op = ops[rng_below(ops.size())];
        succ = make_succ(
            make_key(
                target, ctx, PRIV_U
            ),
            op,
            op inside {OP_ADD, OP_SUB, OP_SLL, OP_SRL, OP_SRA} && rng_below(
                3
            ) == 0,
            op inside {OP_LOAD, OP_FP_LOAD} ? OPERAND_IMM : cpf_operand_e'(rng_below(
                3
            )),
            rng_below(
                2
            ) == 1,
            IMM_W'(rng_next()),
            rng_below(
                SP_ENTRIES)
        );
        if (succ.word_form && op inside {OP_SLL, OP_SRL, OP_SRA}) succ.imm[5] = 1'b0;
        if (succ.operand == OPERAND_PREDICTED) begin
          if (owner_of.exists(target)) begin
            succ.sp_idx = SP_IDX_W'(owner_of[target]);
          end else if (claimed < SP_ENTRIES && rng_below(100) < 75) begin
            owner_of[target] = claimed;
            succ.sp_idx = SP_IDX_W'(claimed);
            model_sp_owner[claimed] = consumer_of(succ, ctx);
            claimed++;
          end
        end
        succ.width = cpf_width_e'(rng_below(4));
        succ.sign  = rng_below(2) == 1;
        set_slot(index, slot, succ, rng_below(4));
      end
    end
  endtask

  task automatic test_random_forks(input int seed, input int ready, input int gap);
    reset_dut();
    rng_seed(longint'(seed));
    ready_percent = ready;
    build_random_table(24, 3'd1, 35);
    for (int count = 0; count < 300; count++) begin
      cpf_start_t value_start;
      value_start = make_start(rng_next(), rng_below(24), 1 + rng_below(CHAIN_BUDGET));
      value_start.level = cpf_level_e'(rng_below(2));
      value_start.probation = rng_below(8) == 0;
      value_start.trigger = cpf_trigger_e'(rng_below(3));
      send(value_start);
      if (gap > 0) wait_drain(test_cycle + 5000);
    end
    wait_drain(test_cycle + 100000);
    compare();
    $display("  fork drops %0d, candidates lost %0d", refused_pushes, model_lost.size());
    finish_test(
        $sformatf(
        "random_forks seed=%0d ready=%0d%% %s", seed, ready, gap > 0 ? "serial" : "back_to_back"));
  endtask

  // *(*(*p)): the load produces the address of the next load, fills fed back as hops
  task automatic test_self_feeding();
    cpf_ct_key_t key;
    int hops;
    reset_dut();
    clear_table();
    key = make_key(9, 3'd1, PRIV_U);
    set_entry(5, key, 1'b1);
    set_slot(5, 0, make_succ(key, OP_LOAD, 1'b0, OPERAND_IMM, 1'b0, 12'h008, 0), 3);
    send(make_start(64'h0000_1000_0000_0040, 5, CHAIN_BUDGET));
    hops = 0;
    while (1) begin
      wait_drain(test_cycle + 4000);
      if (accepted.size() == hops || errors != 0) break;
      if (accepted[hops].hop_valid) begin
        cpf_start_t value_start;
        memory_word = {16'h0000, 48'(rng_next()) & 48'hffff_ffff_ffc0};
        value_start = make_start(memory_word, int'(accepted[hops].hop.index),
                                 int'(accepted[hops].hop.budget));
        value_start.trigger = TRIGGER_HOP;
        send(value_start);
      end
      hops++;
    end
    compare();
    if (accepted.size() != CHAIN_BUDGET) begin
      fail($sformatf(
           "self-feeding chain issued %0d requests, budget %0d", accepted.size(), CHAIN_BUDGET));
    end
    if (accepted.size() != 0 && accepted[accepted.size()-1].hop_valid) begin
      fail("last request of the chain still carries a hop");
    end
    finish_test("self_feeding_chain");
  endtask

  // long chains keep every context busy while the extractor fills the start queue
  task automatic test_full_queue(input int seed);
    cpf_ct_key_t key_a;
    cpf_ct_key_t key_b;
    reset_dut();
    rng_seed(longint'(seed));
    clear_table();
    ready_percent = 30;
    key_a = make_key(20, 3'd1, PRIV_U);
    key_b = make_key(21, 3'd1, PRIV_U);
    set_entry(0, key_a, 1'b1);
    set_entry(1, key_b, 1'b0);
    set_slot(0, 0, make_succ(key_b, OP_ADD, 1'b0, OPERAND_IMM, 1'b0, 12'h040, 0), 2);
    set_slot(1, 0, make_succ(key_b, OP_XOR, 1'b0, OPERAND_IMM, 1'b0, 12'h155, 0), 2);
    set_slot(1, 1, make_succ(key_a, OP_LOAD, 1'b0, OPERAND_IMM, 1'b0, 12'h010, 0), 1);
    for (int count = 0; count < 120; count++) begin
      send(make_start(rng_next(), 0, CHAIN_BUDGET));
    end
    wait_drain(test_cycle + 100000);
    compare();
    if (max_queue < START_QUEUE_ENTRIES - 2)
      fail($sformatf("start queue peaked at %0d", max_queue));
    if (all_busy_cycles == 0) fail("never had all four contexts busy");
    if (lookups_by_port[0] == 0 || lookups_by_port[1] == 0) fail("a lookup port was never used");
    $display("  queue peak %0d, all contexts busy %0d cycles, fork drops %0d", max_queue,
             all_busy_cycles, event_total[EV_START_FULL]);
    finish_test($sformatf("full_queue seed=%0d", seed));
  endtask

  // flush or context switch with work in every stage
  task automatic test_flush(input int seed, input bit switch_context);
    int stop;
    reset_dut();
    rng_seed(longint'(seed));
    ready_percent = 20;
    build_random_table(16, 3'd1, 30);
    for (int count = 0; count < 60; count++) begin
      start_list.push_back(make_start(rng_next(), rng_below(16), CHAIN_BUDGET));
    end
    stop = 20 + rng_below(40);
    repeat (stop) @(posedge clk);
    #1;
    if (switch_context) begin
      control.ctx = 3'd2;
      control.context_switch = 1'b1;
    end else begin
      control.flush = 1'b1;
    end
    @(posedge clk);
    #1;
    control.flush = 1'b0;
    control.context_switch = 1'b0;
    if (dut.context_idle_s3 != '1 || dut.queue_valid_s3 || dut.context_fork_pending_s3 != '0 || candidate_valid != '0) begin
      fail("work of the old context survived");
    end
    start_list.delete();
    repeat (20) @(posedge clk);
    if (event_total[EV_FLUSHED] == 0) fail("no flushed work counted");
    foreach (accepted[index]) begin
      if (accepted[index].ctx != 3'd1) fail("candidate of the wrong context accepted");
    end
    // the executor must work normally afterwards
    accepted.delete();
    model_expected.delete();
    model_operations = 0;
    model_lost.delete();
    model_lost_operations = 0;
    refused_pushes = 0;
    dut_operations = 0;
    event_total[EV_START_FULL] = 0;
    build_random_table(16, control.ctx, 30);
    ready_percent = 100;
    for (int count = 0; count < 20; count++) send(make_start(rng_next(), rng_below(16), 7));
    wait_drain(test_cycle + 20000);
    compare();
    finish_test($sformatf("%s seed=%0d", switch_context ? "context_switch" : "flush", seed));
  endtask

  // the start ready must come from a flop and the request outputs must not depend on responses
  task automatic test_reset_midflight(input int seed);
    reset_dut();
    rng_seed(longint'(seed));
    build_random_table(16, 3'd1, 30);
    for (int count = 0; count < 40; count++) begin
      start_list.push_back(make_start(rng_next(), rng_below(16), CHAIN_BUDGET));
    end
    repeat (15 + rng_below(20)) @(posedge clk);
    reset_dut();
    if (dut.context_idle_s3 != '1 || dut.queue_valid_s3 || candidate_valid != '0 || start_ready) begin
      fail("state survived reset");
    end
    rng_seed(longint'(seed + 1));
    build_random_table(16, 3'd1, 30);
    @(posedge clk);
    for (int count = 0; count < 20; count++) send(make_start(rng_next(), rng_below(16), 9));
    wait_drain(test_cycle + 20000);
    compare();
    finish_test($sformatf("reset_midflight seed=%0d", seed));
  endtask

  // add, add, load from one start: cycles from the start handshake to the candidate
  task automatic test_latency();
    cpf_ct_key_t key_root;
    cpf_ct_key_t key_first;
    cpf_ct_key_t key_second;
    cpf_ct_key_t key_target;
    int expected[2];
    reset_dut();
    clear_table();
    key_root   = make_key(30, 3'd1, PRIV_U);
    key_first  = make_key(31, 3'd1, PRIV_U);
    key_second = make_key(32, 3'd1, PRIV_U);
    key_target = make_key(33, 3'd1, PRIV_U);
    set_entry(3, key_root, 1'b1);
    set_entry(4, key_first, 1'b0);
    set_entry(5, key_second, 1'b0);
    set_slot(3, 0, make_succ(key_first, OP_ADD, 1'b0, OPERAND_IMM, 1'b0, 12'h010, 0), 1);
    set_slot(4, 0, make_succ(key_second, OP_ADD, 1'b0, OPERAND_IMM, 1'b0, 12'h020, 0), 1);
    set_slot(5, 0, make_succ(key_target, OP_LOAD, 1'b0, OPERAND_IMM, 1'b0, 12'h008, 0), 1);
    expected[0] = 7;
    expected[1] = 6;
    for (int carried = 0; carried < 2; carried++) begin
      int start_cycle;
      int taken;
      cpf_start_t value_start;
      value_start = make_start(64'h0000_0040_0000_1000, 3, CHAIN_BUDGET);
      if (carried == 1) value_start = with_slots(value_start);
      void'(model_start(value_start));
      start_list.push_back(value_start);
      start_cycle = -1;
      taken = -1;
      for (int wait_cycle = 0; wait_cycle < 40 && taken < 0; wait_cycle++) begin
        @(posedge clk);
        #1;
        if (start_cycle < 0 && start_list.size() == 0) start_cycle = cycle - 1;
        if (start_cycle >= 0 && candidate_valid != '0) taken = cycle - start_cycle;
      end
      if (taken != expected[carried]) begin
        fail($sformatf(
             "%s start: candidate %0d cycles after the start, expected %0d",
             carried ? "carried-slot" : "re-read",
             taken,
             expected[carried]
             ));
      end
      $display("  %s start: candidate %0d cycles after the start",
               carried ? "carried-slot" : "re-read", taken);
      wait_drain(test_cycle + 200);
    end
    compare();
    finish_test("latency");
  endtask

  // an edge whose source-predictor entry was reallocated to another consumer ends its path
  task automatic test_source_owner();
    cpf_ct_key_t key_root;
    cpf_ct_key_t key_middle;
    cpf_ct_key_t key_target;
    cpf_ct_key_t key_stranger;
    cpf_succ_t middle;
    int unconfident_expected;
    reset_dut();
    clear_table();
    key_root = make_key(40, 3'd1, PRIV_U);
    key_middle = make_key(41, 3'd1, PRIV_U);
    key_target = make_key(42, 3'd1, PRIV_U);
    key_stranger = make_key(43, 3'd1, PRIV_U);
    middle = make_succ(key_middle, OP_ADD, 1'b0, OPERAND_PREDICTED, 1'b0, '0, 3);
    set_entry(6, key_root, 1'b1);
    set_entry(7, key_middle, 1'b0);
    set_slot(6, 0, middle, 1);
    set_slot(7, 0, make_succ(key_target, OP_LOAD, 1'b0, OPERAND_IMM, 1'b0, 12'h018, 0), 1);
    model_sp_value[3] = 64'h0000_0012_3456_0000;
    model_sp_confident[3] = 1'b1;
    unconfident_expected = 0;
    // 0 owner, 1 another consumer, 2 the same consumer in another context
    for (int owner = 0; owner < 3; owner++) begin
      for (int carried = 0; carried < 2; carried++) begin
        cpf_start_t value_start;
        case (owner)
          0: model_sp_owner[3] = consumer_of(middle, 3'd1);
          1:
          model_sp_owner[3] = consumer_of(
              make_succ(key_stranger, OP_ADD, 1'b0, OPERAND_PREDICTED, 1'b0, '0, 3), 3'd1);
          default: model_sp_owner[3] = consumer_of(middle, 3'd2);
        endcase
        value_start = make_start(64'h0000_0000_0000_0100 << owner, 6, CHAIN_BUDGET);
        if (carried == 1) value_start = with_slots(value_start);
        void'(model_start(value_start));
        start_list.push_back(value_start);
        wait_drain(test_cycle + 400);
        if (owner != 0) unconfident_expected++;
      end
    end
    // the same consumer after a switch to context 2, on contexts that last ran context 1
    @(posedge clk);
    #1;
    control.ctx = 3'd2;
    control.context_switch = 1'b1;
    @(posedge clk);
    #1;
    control.context_switch = 1'b0;
    set_entry(6, make_key(40, 3'd2, PRIV_U), 1'b1);
    set_entry(7, make_key(41, 3'd2, PRIV_U), 1'b0);
    set_slot(6, 0, middle, 1);
    set_slot(7, 0, make_succ(key_target, OP_LOAD, 1'b0, OPERAND_IMM, 1'b0, 12'h018, 0), 1);
    model_sp_owner[3] = consumer_of(middle, 3'd2);
    for (int carried = 1; carried >= 0; carried--) begin
      cpf_start_t value_start;
      value_start = make_start(64'h0000_0000_0000_2000, 6, CHAIN_BUDGET);
      if (carried == 1) value_start = with_slots(value_start);
      void'(model_start(value_start));
      start_list.push_back(value_start);
      wait_drain(test_cycle + 400);
    end
    compare();
    if (accepted.size() != 4) begin
      fail($sformatf("%0d candidates, expected 4 from the owning consumer", accepted.size()));
    end
    if (event_total[EV_SOURCE_UNCONFIDENT] != unconfident_expected) begin
      fail($sformatf(
           "EV_SOURCE_UNCONFIDENT %0d, expected %0d",
           event_total[EV_SOURCE_UNCONFIDENT],
           unconfident_expected
           ));
    end
    finish_test("source_owner");
  endtask

  // an L2 self-feeding chain issues its load without a continuation
  task automatic test_l2_no_hop();
    cpf_ct_key_t key;
    int lookups_before;
    reset_dut();
    clear_table();
    key = make_key(9, 3'd1, PRIV_U);
    set_entry(5, key, 1'b1);
    set_slot(5, 0, make_succ(key, OP_LOAD, 1'b0, OPERAND_IMM, 1'b0, 12'h008, 0), 3);
    for (int carried = 0; carried < 2; carried++) begin
      cpf_start_t value_start;
      value_start = make_start(64'h0000_1000_0000_0040, 5, CHAIN_BUDGET);
      value_start.level = LEVEL_L2;
      if (carried == 1) value_start = with_slots(value_start);
      lookups_before = lookups_by_port[0] + lookups_by_port[1];
      void'(model_start(value_start));
      start_list.push_back(value_start);
      wait_drain(test_cycle + 400);
      // a re-read start reads its root only, a carried-slot start its successor only
      if (lookups_by_port[0] + lookups_by_port[1] - lookups_before != 1) begin
        fail($sformatf(
             "L2 chain made %0d lookups, expected 1",
             lookups_by_port[0] + lookups_by_port[1] - lookups_before
             ));
      end
    end
    compare();
    foreach (accepted[index]) begin
      if (accepted[index].hop_valid || accepted[index].level != LEVEL_L2) begin
        fail({"L2 candidate with a continuation: ", describe(accepted[index])});
      end
    end
    if (accepted.size() != 2) fail($sformatf("%0d candidates, expected 2", accepted.size()));
    finish_test("l2_no_hop");
  endtask

  // a start of the new context arrives in the cycle the queue is cleared of the old one
  task automatic test_clear_with_start();
    localparam int OLD_STARTS = 10;
    cpf_start_t new_start;
    bit met;
    reset_dut();
    clear_table();
    control.ctx  = 3'd4;
    control.priv = 2'd2;
    set_entry(0, make_key(50, 3'd4, 2'd2), 1'b1);
    set_slot(0, 0, make_succ(make_key(54, 3'd4, 2'd2), OP_LOAD, 1'b0, OPERAND_IMM, 1'b0, 12'h020, 0
             ), 1);
    set_entry(2, make_key(52, 3'd0, PRIV_U), 1'b1);
    set_entry(3, make_key(53, 3'd0, PRIV_U), 1'b0);
    set_slot(2, 0, make_succ(make_key(53, 3'd0, PRIV_U), OP_XOR, 1'b0, OPERAND_IMM, 1'b0, 12'h0f0, 0
             ), 1);
    set_slot(3, 0, make_succ(
             make_key(55, 3'd0, PRIV_U), OP_LOAD, 1'b0, OPERAND_IMM, 1'b0, 12'h018, 0), 1);

    // old starts fill the lanes and the contexts with ready held low, and the rest queue
    ready_percent = 0;
    for (int count = 0; count < OLD_STARTS; count++) begin
      start_list.push_back(make_start(64'h0000_0020_0000_0000 + 64'(count * 64), 0, 8));
    end
    do begin
      @(posedge clk);
      #1;
    end while ((start_list.size() != 0 || !dut.queue_valid_s3) && test_cycle < 200);
    if (!dut.queue_valid_s3 || dut.queue_head_s3.ctx != 3'd4 || start_list.size() != 0) begin
      fail($sformatf("old starts left %0d queue entries", dut.queue_count_s3));
    end
    dut_operations = 0;

    // switch to context 0 and offer its start in the same cycle
    control.ctx = 3'd0;
    control.priv = PRIV_U;
    control.context_switch = 1'b1;
    new_start = make_start(64'h0000_0030_0000_0000, 2, 8);
    void'(model_start(new_start));
    start_list.push_back(new_start);
    @(negedge clk);
    #1;
    met = dut.start_accept_s3 && dut.queue_clear_s3;
    @(posedge clk);
    #1;
    control.context_switch = 1'b0;
    if (!met) fail("start and queue clear did not meet");
    if (dut.queue_count_s3 != 1 || dut.queue_head_s3.ctx != 3'd0) begin
      fail($sformatf("start lost in the queue clear, %0d entries left", dut.queue_count_s3));
    end
    ready_percent = 100;
    wait_drain(test_cycle + 400);
    compare();
    if (accepted.size() != 1) fail($sformatf("%0d candidates, expected 1", accepted.size()));
    if (event_total[EV_FLUSHED] != OLD_STARTS) begin
      fail($sformatf("EV_FLUSHED %0d, expected %0d", event_total[EV_FLUSHED], OLD_STARTS));
    end
    finish_test("clear_with_start");
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("executor unit test, seed %0d", seed);
    cfg = '0;
    rst_n = 1'b0;
    start_valid = 1'b0;
    start = '0;
    candidate_ready = '0;
    control = '0;
    passed = 0;
    failed = 0;
    cycle = 0;
    rng_seed(longint'(seed));
    test_alu();
    test_self_feeding();
    test_latency();
    test_source_owner();
    test_l2_no_hop();
    test_random_forks(seed * 11 + 1, 100, 1);
    test_random_forks(seed * 11 + 2, 100, 0);
    test_random_forks(seed * 11 + 3, 40, 0);
    test_random_forks(seed * 11 + 4, 10, 0);
    test_full_queue(seed * 11 + 5);
    test_flush(seed * 11 + 6, 1'b0);
    test_flush(seed * 11 + 7, 1'b1);
    test_reset_midflight(seed * 11 + 8);
    test_clear_with_start();
    $display("unit_executor: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit_executor failed");
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10 * 40);
    $display("unit_executor: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
