// constrained-random top-level test

localparam int unsigned RANDOM_KERNELS_MAX = 4;
localparam int unsigned RANDOM_ELEMENTS = 256;
localparam int unsigned RANDOM_ASIDS = 10;
localparam int unsigned RANDOM_BACKLOG = 48;
localparam logic [63:0] RANDOM_CODE_BASE = 64'h0000_0000_0002_0000;
localparam logic [63:0] RANDOM_DATA_BASE = 64'h0000_0000_0800_0000;
localparam logic [63:0] RANDOM_NOISE_PC = 64'h0000_0000_0003_8000;

typedef enum int {
  KERNEL_GATHER,
  KERNEL_POINTER,
  KERNEL_LIST,
  KERNEL_STRIDE
} random_kernel_e;

typedef struct {
  random_kernel_e kind;
  logic [63:0] pc;
  logic alias_pc;
  logic [REG_W-1:0] base_reg;
  logic [63:0] array_base;
  logic [63:0] target_base;
  int stride;
  int hops;
  int hop_offset[4];
  logic [2:0] root_funct3;
  logic [2:0] target_funct3;
  int shift;
  logic word_form;
  logic unsupported;
  int position;
  logic [63:0] list_head;
} random_kernel_t;

`include "cpf_tb_rng.svh"

cpf_tb_rng random_rng;
// load IDs of random stride events, drawn apart so that the other draws keep their order
cpf_tb_rng random_load_id_rng;
random_kernel_t random_kernel[RANDOM_KERNELS_MAX];
int unsigned random_kernel_count;
logic [63:0] random_regs[NUM_REGS];
logic random_active = 1'b0;
logic [ASID_W-1:0] random_asid_pool[RANDOM_ASIDS];

// weights, in events per 10,000 draws unless named as a percent
int unsigned weight_flush;
int unsigned weight_trap;
int unsigned weight_switch;
int unsigned weight_priv;
int unsigned weight_apb;
int unsigned weight_reset;
int unsigned weight_noise;
int unsigned weight_unsupported;
int unsigned weight_alias;
int unsigned percent_miss;
int unsigned percent_poison;
int unsigned percent_early;
int unsigned percent_ready;
int unsigned percent_fill;
int unsigned weight_tlb_miss;
int unsigned weight_tlb_fault;
int unsigned weight_tlb_ready;
int unsigned weight_pressure;
int unsigned weight_feedback;
int unsigned random_instructions;

// per-seed totals, summed over the resets of the run
longint unsigned random_event_total[NUM_EVENTS];
longint unsigned random_issued;
longint unsigned random_cancelled;
longint unsigned random_resets;
longint unsigned random_apb_writes;
longint unsigned random_flushes;
longint unsigned random_traps;
longint unsigned random_switches;
longint unsigned random_priv_changes;
int unsigned random_seen_transfers;
logic random_line_used[logic [PLINE_W-1:0]];

function automatic int unsigned weight_arg(input string name, input int unsigned fallback);
  int unsigned value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return fallback;
endfunction

function automatic logic draw(input int unsigned per_ten_thousand);
  return random_rng.below(10000) < per_ten_thousand;
endfunction

function automatic logic draw_percent(input int unsigned percent);
  return random_rng.below(100) < percent;
endfunction

// rv64 encodings beyond the directed set
function automatic logic [31:0] encode_load(input logic [2:0] funct3, input logic [REG_W-1:0] rd,
                                            input logic [REG_W-1:0] rs1, input int imm);
  return encode_i(OPCODE_LOAD, funct3, rd, rs1, imm);
endfunction

function automatic logic [31:0] encode_op(input logic [6:0] opcode, input logic [6:0] funct7,
                                          input logic [2:0] funct3, input logic [REG_W-1:0] rd,
                                          input logic [REG_W-1:0] rs1,
                                          input logic [REG_W-1:0] rs2);
  return {funct7, rs2, rs1, funct3, rd, opcode};
endfunction

function automatic logic [31:0] encode_store(input logic [REG_W-1:0] rs1,
                                             input logic [REG_W-1:0] rs2, input int imm);
  logic [11:0] field;
  field = 12'(imm);
  return {field[11:5], rs2, rs1, 3'd3, field[4:0], 7'b0100011};
endfunction

function automatic int unsigned load_bytes(input logic [2:0] funct3);
  return 1 << funct3[1:0];
endfunction

function automatic logic [63:0] extend(input logic [63:0] raw, input logic [2:0] funct3);
  case (funct3)
    3'd0: return {{56{raw[7]}}, raw[7:0]};
    3'd1: return {{48{raw[15]}}, raw[15:0]};
    3'd2: return {{32{raw[31]}}, raw[31:0]};
    3'd4: return {56'd0, raw[7:0]};
    3'd5: return {48'd0, raw[15:0]};
    3'd6: return {32'd0, raw[31:0]};
    default: return raw;
  endcase
endfunction

// memory through the dtlb model's translation, naturally aligned accesses only
function automatic logic [63:0] memory_read(input logic [63:0] address, input logic [2:0] funct3);
  logic [PA_W-1:0] physical;
  logic [63:0] word;
  physical = {u_dtlb.physical_line(address), address[LINE_OFF_W-1:0]};
  word = u_l1.memory.exists(physical[PA_W-1:3]) ? u_l1.memory[physical[PA_W-1:3]] : '0;
  return extend(word >> (8 * address[2:0]), funct3);
endfunction

function automatic void memory_write(input logic [63:0] address, input logic [63:0] value);
  u_l1.write_word({u_dtlb.physical_line(address), address[LINE_OFF_W-1:0]}, value);
endfunction

// results of the supported operations and their W forms
function automatic logic [63:0] alu(input logic [2:0] funct3, input logic alternate,
                                    input logic word_form, input logic [63:0] a,
                                    input logic [63:0] b);
  logic [63:0] result;
  logic [5:0] amount;
  amount = word_form ? {1'b0, b[4:0]} : b[5:0];
  case (funct3)
    3'd0: result = alternate ? a - b : a + b;
    3'd1: result = word_form ? 64'(a[31:0] << amount) : a << amount;
    3'd5: begin
      if (word_form) begin
        result = alternate ? 64'($signed(a[31:0]) >>> amount) : 64'(a[31:0] >> amount);
      end else begin
        result = alternate ? 64'($signed(a) >>> amount) : a >> amount;
      end
    end
    3'd4: result = a ^ b;
    3'd6: result = a | b;
    default: result = a & b;
  endcase
  return word_form ? {{32{result[31]}}, result[31:0]} : result;
endfunction

// the demand access of a load or store, and its fill beat when it misses
task automatic random_access(input logic [63:0] pc, input logic [63:0] address);
  /*verilator no_inline_task*/
  logic [PLINE_W-1:0] pline;
  cpf_fill_t beat;
  logic prefetched;
  pline = u_dtlb.physical_line(address);
  prefetched = u_l1.line_requester.exists(pline) && !random_line_used.exists(pline);
  if (prefetched && draw_percent(70)) begin
    u_core.demand(hash_cpc(pc), address, DEMAND_PREFETCH_HIT);
    random_line_used[pline] = 1'b1;
    feedback_queue[0].push_back(u_l1.feedback_event(pline, FEEDBACK_USED));
  end else if (draw_percent(percent_miss)) begin
    u_core.demand(hash_cpc(pc), address, DEMAND_MISS);
    if (draw_percent(percent_fill)) begin
      if (prefetched) begin
        beat = u_l1.merged_beat(pline, address[LINE_OFF_W-1:0], hash_cpc(pc), u_core.asid,
                                u_core.priv);
      end else begin
        beat = u_l1.demand_beat(pline, address[LINE_OFF_W-1:0], hash_cpc(pc), u_core.asid,
                                u_core.priv);
      end
      beat.poison = draw_percent(percent_poison);
      beat.source = draw_percent(70) ? FILL_FROM_MEMORY : cpf_fill_source_e'(random_rng.below(2));
      u_l1.insert_fill(beat, 4 + random_rng.below(60));
    end
  end else begin
    u_core.demand(hash_cpc(pc), address, DEMAND_HIT);
  end
endtask

// one committed instruction of the program, with its register write
task automatic random_commit(input logic [63:0] pc, input logic [31:0] word,
                             input logic [63:0] value, input logic [63:0] address);
  /*verilator no_inline_task*/
  logic [REG_W-1:0] rd;
  rd = word[11:7];
  u_core.insn(pc, word, rd, word[19:15], word[24:20], value, address);
  if ((rd != X0) && (word[6:0] != OPCODE_LOAD_FP) && (word[6:0] != 7'b0100011) &&
      (word[6:0] != OPCODE_BRANCH)) begin
    random_regs[rd] = value;
  end
  if ((word[6:0] == OPCODE_LOAD) || (word[6:0] == OPCODE_LOAD_FP) || (word[6:0] == 7'b0100011)) begin
    random_access(pc, address);
  end
  if (draw(weight_noise)) random_noise();
  random_event();
endtask

task automatic random_load(input logic [63:0] pc, input logic [2:0] funct3,
                           input logic [REG_W-1:0] rd, input logic [REG_W-1:0] rs1, input int imm);
  /*verilator no_inline_task*/
  logic [63:0] address;
  logic [63:0] value;
  address = random_regs[rs1] + 64'(imm);
  address = address & ~64'(load_bytes(funct3) - 1);
  value = memory_read(address, funct3);
  random_commit(pc, encode_load(funct3, rd, rs1, int'(address - random_regs[rs1])), value,
                address);
endtask

task automatic random_set(input logic [63:0] pc, input logic [REG_W-1:0] rd,
                          input logic [63:0] value);
  /*verilator no_inline_task*/
  // lui carries the value the program computed, as a constant materialized over several
  // instructions would
  random_commit(pc, insn_lui(rd, value[31:12]), value, '0);
endtask

// instructions the detector must pass over or reject
task automatic random_noise();
  /*verilator no_inline_task*/
  logic [63:0] pc;
  logic [REG_W-1:0] rd;
  logic [63:0] address;
  rd = REG_W'(29 + random_rng.below(3));
  pc = RANDOM_NOISE_PC + 64'(4 * random_rng.below(64));
  case (random_rng.below(6))
    0: u_core.insn(pc, insn_mul(rd, rd, A7), rd, rd, A7, random_rng.next(), '0);
    1: u_core.insn(pc, insn_nop(), X0, X0, X0, '0, '0);
    2: begin
      address = RANDOM_DATA_BASE + 64'h0100_0000 + 64'(8 * random_rng.below(4096));
      u_core.insn(pc, encode_store(rd, A7, 0), X0, rd, A7, '0, address);
      random_access(pc, address);
    end
    3: begin
      // flh, flw, fld
      address = RANDOM_DATA_BASE + 64'h0100_0000 + 64'(8 * random_rng.below(4096));
      u_core.insn(pc, encode_i(OPCODE_LOAD_FP, 3'(1 + random_rng.below(3)), rd, rd, 0), rd, rd,
                  X0, random_rng.next(), address);
      random_access(pc, address);
    end
    4: u_core.insn(pc, insn_bne(rd, X0, -8), X0, rd, X0, '0, '0);
    default: begin
      // a shift whose upper immediate bits are not the rv64 pattern is another writer
      u_core.insn(pc, {6'b001000, 6'(random_rng.below(64)), rd, 3'd1, rd, OPCODE_OP_IMM}, rd, rd,
                  X0, random_rng.next(), '0);
    end
  endcase
endtask

// flush, trap, context switch and privilege change, at whatever lane they land in
task automatic random_event();
  /*verilator no_inline_task*/
  logic [ASID_W-1:0] asid;
  logic [PRIV_W-1:0] priv;
  if (draw(weight_flush)) begin
    u_core.event_record(REC_FLUSH, u_core.asid, u_core.priv);
    random_flushes++;
  end
  if (draw(weight_trap)) begin
    priv = draw_percent(50) ? PRIV_S : PRIV_M;
    u_core.event_record(REC_TRAP, u_core.asid, draw_percent(30) ? u_core.priv : priv);
    random_traps++;
  end
  if (draw(weight_switch)) begin
    asid = random_asid_pool[random_rng.below(draw_percent(80) ? 3 : RANDOM_ASIDS)];
    u_core.event_record(REC_CONTEXT_SWITCH, asid, u_core.priv);
    random_switches++;
  end
  if (draw(weight_priv) || ((u_core.priv != PRIV_U) && draw(20 * weight_priv))) begin
    priv = (u_core.priv == PRIV_U) ? (draw_percent(50) ? PRIV_S : PRIV_M) : PRIV_U;
    u_core.set_context(u_core.asid, priv);
    random_priv_changes++;
  end
endtask

// program

function automatic logic [63:0] kernel_pc(input int unsigned kernel, input int unsigned slot,
                                          input logic aliased);
  logic [63:0] pc;
  pc = random_kernel[kernel].pc + 64'(4 * slot);

  // flipping pc bits 2 and 12 keeps the cpc and changes the tag
  return aliased ? pc ^ 64'h1004 : pc;
endfunction

function automatic logic [2:0] random_load_funct3();
  logic [2:0] choices[7] = '{3'd0, 3'd1, 3'd2, 3'd3, 3'd4, 3'd5, 3'd6};
  return choices[random_rng.below(7)];
endfunction

function automatic logic [63:0] random_region(input int unsigned kernel, input int unsigned part);
  return RANDOM_DATA_BASE + 64'(kernel) * 64'h0040_0000 + 64'(part) * 64'h0010_0000 +
      64'(random_rng.below(256)) * 64'h1000;
endfunction

function automatic void build_kernel(input int unsigned kernel, input logic chain_required);
  random_kernel_t k;
  logic [63:0] node;
  logic [63:0] next;
  logic [63:0] value;
  int unsigned order[RANDOM_ELEMENTS];
  k.kind = random_kernel_e'(random_rng.below(chain_required ? 3 : 4));
  k.pc = RANDOM_CODE_BASE + 64'(kernel) * 64'h200;
  k.alias_pc = draw(weight_alias);
  k.base_reg = REG_W'(5 + 6 * kernel);
  k.array_base = random_region(kernel, 0);
  k.target_base = random_region(kernel, 1);
  k.hops = 1 + int'(random_rng.below(4));
  foreach (k.hop_offset[h]) k.hop_offset[h] = 8 * int'(random_rng.below(8));
  k.root_funct3 = random_load_funct3();
  k.target_funct3 = random_load_funct3();
  k.shift = int'(random_rng.below(7));
  k.word_form = draw_percent(30);
  k.unsupported = draw(weight_unsupported) && !chain_required;
  k.position = 0;
  case (random_rng.below(4))
    0: k.stride = 8 * (1 + int'(random_rng.below(8)));
    1: k.stride = 64 * (1 + int'(random_rng.below(4)));
    2: k.stride = -8 * (1 + int'(random_rng.below(8)));
    default: k.stride = int'(load_bytes(k.root_funct3));
  endcase

  // data: index words, pointer arrays with their nodes, and a shuffled list
  for (int unsigned i = 0; i < RANDOM_ELEMENTS; i++) order[i] = i;
  for (int unsigned i = RANDOM_ELEMENTS - 1; i > 0; i--) begin
    int unsigned j;
    int unsigned swap;
    j = random_rng.below(i + 1);
    swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end
  for (int unsigned i = 0; i < RANDOM_ELEMENTS; i++) begin
    case (k.kind)
      KERNEL_GATHER, KERNEL_STRIDE: begin
        value = draw_percent(10) ? random_rng.next() : 64'(random_rng.below(4096));
        memory_write(k.array_base + 64'(i * 64) + 64'(i % 8) * 8, value);
        memory_write(k.array_base + 64'(i) * 8, value);
      end
      KERNEL_POINTER: begin
        node = k.target_base + 64'(order[i]) * 64'h140;
        memory_write(k.array_base + 64'(i) * 8, node);
        for (int h = 0; h < 3; h++) begin
          next = k.target_base + 64'h0008_0000 * 64'(h + 1) + 64'(random_rng.below(4096)) * 64;
          memory_write(node + 64'(k.hop_offset[h]), next);
          node = next;
        end
        memory_write(node + 64'(k.hop_offset[3]), random_rng.next());
      end
      default: begin
        node = k.array_base + 64'(order[i]) * 64'h240;
        next = k.array_base + 64'(order[(i+1)%RANDOM_ELEMENTS]) * 64'h240;
        memory_write(node + 64'(k.hop_offset[0]), next);
        if (i == 0) k.list_head = node;
      end
    endcase
  end
  random_kernel[kernel] = k;
endfunction

function automatic logic kernel_chains(input int unsigned kernel);
  return (random_kernel[kernel].kind != KERNEL_STRIDE) &&
      !((random_kernel[kernel].kind == KERNEL_GATHER) && random_kernel[kernel].unsupported);
endfunction

// one loop iteration of a kernel; registers base_reg to base_reg + 5 are its own
task automatic run_iteration(input int unsigned kernel);
  /*verilator no_inline_task*/
  random_kernel_t k;
  logic aliased;
  logic [REG_W-1:0] pointer;
  logic [REG_W-1:0] value;
  logic [REG_W-1:0] scaled;
  logic [REG_W-1:0] target;
  logic [REG_W-1:0] base;
  logic [REG_W-1:0] spare;
  logic [6:0] opcode;
  logic [31:0] word;
  logic [63:0] result;
  k = random_kernel[kernel];
  aliased = k.alias_pc && draw_percent(50);
  pointer = k.base_reg;
  value = k.base_reg + 1;
  scaled = k.base_reg + 2;
  target = k.base_reg + 3;
  base = k.base_reg + 4;
  spare = k.base_reg + 5;

  // the loop setup reloads its registers at the start of every run of the kernel
  if (k.position == 0) begin
    random_set(kernel_pc(kernel, 0, 1'b0), pointer,
               (k.kind == KERNEL_LIST) ? k.list_head : k.array_base);
    random_set(kernel_pc(kernel, 1, 1'b0), base, k.target_base);
    random_set(kernel_pc(kernel, 2, 1'b0), spare, 64'(k.shift));
  end

  case (k.kind)
    KERNEL_GATHER: begin
      random_load(kernel_pc(kernel, 4, aliased), k.root_funct3, value, pointer, 0);
      if (k.unsupported) begin
        result = random_regs[value] * random_regs[spare];
        random_commit(kernel_pc(kernel, 5, aliased), insn_mul(scaled, value, spare), result, '0);
      end else if (draw_percent(50)) begin
        opcode = k.word_form ? 7'b0011011 : OPCODE_OP_IMM;
        result = alu(3'd1, 1'b0, k.word_form, random_regs[value], 64'(k.shift));
        random_commit(kernel_pc(kernel, 5, aliased), encode_i(opcode, 3'd1, scaled, value, k.shift),
                      result, '0);
      end else begin
        // shift by a register the source predictor learns
        opcode = k.word_form ? 7'b0111011 : OPCODE_OP;
        result = alu(3'd1, 1'b0, k.word_form, random_regs[value], random_regs[spare]);
        random_commit(kernel_pc(kernel, 6, aliased), encode_op(opcode, 7'd0, 3'd1, scaled, value,
                                                                spare), result, '0);
      end
      opcode = k.word_form && draw_percent(30) ? 7'b0111011 : OPCODE_OP;
      result = alu(3'd0, 1'b0, opcode == 7'b0111011, random_regs[scaled], random_regs[base]);
      random_commit(kernel_pc(kernel, 7, aliased), encode_op(opcode, 7'd0, 3'd0, target, scaled,
                                                              base), result, '0);
      random_load(kernel_pc(kernel, 8, aliased), k.target_funct3, value, target, 0);
      result = random_regs[pointer] + 64'(k.stride);
      random_commit(kernel_pc(kernel, 9, aliased), insn_addi(pointer, pointer, k.stride), result,
                    '0);
    end
    KERNEL_POINTER: begin
      random_load(kernel_pc(kernel, 4, aliased), 3'd3, value, pointer, 0);
      for (int h = 0; h < k.hops; h++) begin
        random_load(kernel_pc(kernel, 5 + h, aliased),
                    (h == k.hops - 1) ? k.target_funct3 : 3'd3, value, value, k.hop_offset[h]);
      end
      result = random_regs[pointer] + 8;
      random_commit(kernel_pc(kernel, 9, aliased), insn_addi(pointer, pointer, 8), result, '0);
    end
    KERNEL_LIST: begin
      if (k.unsupported) random_load(kernel_pc(kernel, 4, aliased), k.target_funct3, value,
                                     pointer, 8 * ((k.hop_offset[0] / 8 + 1) % 8));
      random_load(kernel_pc(kernel, 5, aliased), 3'd3, pointer, pointer, k.hop_offset[0]);
      random_commit(kernel_pc(kernel, 9, aliased), insn_bne(pointer, X0, -8), '0, '0);
    end
    default: begin
      random_load(kernel_pc(kernel, 4, aliased), k.root_funct3, value, pointer, 0);
      if (k.word_form) begin
        result = alu(3'd0, 1'b0, 1'b1, random_regs[value], 64'd16);
        random_commit(kernel_pc(kernel, 5, aliased), encode_i(7'b0011011, 3'd0, scaled, value, 16),
                      result, '0);
      end
      result = random_regs[pointer] + 64'(k.stride);
      random_commit(kernel_pc(kernel, 9, aliased), insn_addi(pointer, pointer, k.stride), result,
                    '0);
    end
  endcase
  random_commit(kernel_pc(kernel, 10, aliased), insn_bne(pointer, A6, -24), '0, '0);

  // gather and stride loops wrap around their arrays
  k.position++;
  if ((k.position >= RANDOM_ELEMENTS) && (k.kind != KERNEL_LIST)) k.position = 0;
  random_kernel[kernel] = k;
endtask

// port stimulus

function automatic cpf_feedback_t make_feedback(input logic used, input cpf_requester_e requester,
                                                input logic [REQUEST_ID_W-1:0] load_id);
  cpf_feedback_t event_out;
  event_out.kind = used ? FEEDBACK_USED : FEEDBACK_UNUSED_EVICT;
  event_out.requester = requester;
  event_out.load_id = load_id;
  return event_out;
endfunction

// an event of no issued line, with a drawn load ID when it is a stride event
function automatic cpf_feedback_t random_feedback(input logic used,
                                                  input cpf_requester_e requester);
  logic [LOAD_ID_W-1:0] load_id;
  load_id = '0;
  if (requester == REQ_STRIDE) load_id = LOAD_ID_W'(random_load_id_rng.below(LOAD_ENTRIES));
  return make_feedback(used, requester, load_id);
endfunction

// fills of issued requests, in any order, and feedback for their lines
task automatic random_requests();
  /*verilator no_inline_task*/
  cpf_fill_t beat;
  transfer_t transfer;
  while (random_seen_transfers < u_l1.transfers.size()) begin
    transfer = u_l1.transfers[random_seen_transfers];
    random_seen_transfers++;
    if (transfer.cancel) begin
      random_cancelled++;
      continue;
    end
    random_issued++;
    if (transfer.level == LEVEL_L1) begin
      // No draw is made at 0, so the default seeds keep their stimulus.
      if ((percent_early != 0) && (transfer.requester == REQ_CORR_FRIENDLY) &&
          draw_percent(percent_early)) begin
        feedback_queue[0].push_back(make_feedback(1'b0, transfer.requester, transfer.load_id));
      end
      if (draw_percent(percent_fill)) begin
        beat = u_l1.prefetch_beat(transfer.pline, transfer.requester);
        beat.poison = draw_percent(percent_poison);
        beat.source = draw_percent(70) ? FILL_FROM_MEMORY : cpf_fill_source_e'(random_rng.below(3));
        u_l1.insert_fill(beat, 2 + random_rng.below(80));
      end
    end else if (draw(weight_feedback * 10)) begin
      feedback_queue[1].push_back(make_feedback(draw_percent(50), transfer.requester,
                                                transfer.load_id));
    end
  end
endtask

logic [VPN_W-1:0] random_probe_vpn;
logic random_probe_seen = 1'b0;

always @(posedge clk) begin
  if (random_active) begin
    if (cpf_dtlb_req_valid_s10 && dtlb_cpf_req_ready_s10) begin
      random_probe_vpn  = cpf_dtlb_req_s10.vpn;
      random_probe_seen = 1'b1;
    end
    random_requests();
    if (draw(weight_pressure)) mem_cpf_pressure_s0 = PRESSURE_W'(random_rng.below(4));
    if (draw(weight_tlb_ready)) u_dtlb.ready_enable = draw_percent(70);
    if (draw(weight_tlb_ready)) u_dtlb.response_delay = random_rng.below(4);
    if (draw(100)) u_l1.ready_percent = 20 + random_rng.below(81);
    if (draw(weight_feedback)) begin
      feedback_queue[random_rng.below(2)].push_back(random_feedback(
          draw_percent(40), cpf_requester_e'(random_rng.below(NUM_REQUESTERS))));
    end
  end
end

// +RANDOM_TRACE prints the port events a failing seed is judged by
logic random_trace = 1'b0;
logic [PRIV_W-1:0] trace_priv;
logic [ASID_W-1:0] trace_asid;

always @(posedge clk) begin
  if (random_trace && rst_n) begin
    for (int lane = 0; lane < COMMIT_WIDTH; lane++) begin
      if (core_cpf_commit_valid_s0[lane] && ((core_cpf_commit_s0[lane].kind != REC_INSN) ||
                                             (core_cpf_commit_s0[lane].priv != trace_priv) ||
                                             (core_cpf_commit_s0[lane].asid != trace_asid))) begin
        $display("trace %0d: lane %0d %s asid %04h priv %0d", edge_count + 1, lane,
                 core_cpf_commit_s0[lane].kind.name(), core_cpf_commit_s0[lane].asid,
                 core_cpf_commit_s0[lane].priv);
      end
      if (core_cpf_commit_valid_s0[lane]) begin
        trace_priv = core_cpf_commit_s0[lane].priv;
        trace_asid = core_cpf_commit_s0[lane].asid;
      end
    end
    if (cpf_dtlb_req_valid_s10 && dtlb_cpf_req_ready_s10) begin
      $display("trace %0d: probe vpn %09h asid %04h priv %0d", edge_count + 1, cpf_dtlb_req_s10.vpn,
               cpf_dtlb_req_s10.asid, cpf_dtlb_req_s10.priv);
    end
    if (dtlb_cpf_rsp_valid_s11) begin
      $display("trace %0d: response %s ppn %011h", edge_count + 1, dtlb_cpf_rsp_s11.status.name(),
               dtlb_cpf_rsp_s11.ppn);
    end
    if (cpf_l1_req_valid_s12 && l1_cpf_req_ready_s12) begin
      $display(
          "trace %0d: request line %013h level %0d requester %0d load %0d asid %04h cancel %0b",
          edge_count + 1, cpf_l1_req_s12.pline, cpf_l1_req_s12.level, cpf_l1_req_s12.requester,
          cpf_l1_req_s12.load_id, cpf_l1_req_s12.asid, cpf_l1_req_cancel_s12);
    end
    if (l1_cpf_fill_valid_s0) begin
      $display("trace %0d: fill line %013h demand %0b prefetched %0b requester %0d poison %0b cpc %03h offset %0d asid %04h priv %0d",
               edge_count + 1, l1_cpf_fill_s0.pline, l1_cpf_fill_s0.demand,
               l1_cpf_fill_s0.prefetched, l1_cpf_fill_s0.requester, l1_cpf_fill_s0.poison,
               l1_cpf_fill_s0.cpc, l1_cpf_fill_s0.offset, l1_cpf_fill_s0.asid, l1_cpf_fill_s0.priv);
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (l1_cpf_demand_valid_s0[lane]) begin
        $display("trace %0d: demand lane %0d cpc %03h addr %012h %s", edge_count + 1, lane,
                 l1_cpf_demand_s0[lane].cpc, l1_cpf_demand_s0[lane].addr,
                 l1_cpf_demand_s0[lane].outcome.name());
      end
    end
    if (apb_cpf_psel_s0 && apb_cpf_penable_s0 && cpf_apb_pready_s0 && apb_cpf_pwrite_s0) begin
      $display("trace %0d: apb write %03h %08h", edge_count + 1, apb_cpf_paddr_s0,
               apb_cpf_pwdata_s0);
    end
  end
end

// miss and fault status on pages the kernels touch, restored to hits later
task automatic random_tlb();
  /*verilator no_inline_task*/
  logic [63:0] page;
  int unsigned kernel;
  // most status changes hit the page of the latest probe, because a random kernel page is
  // rarely one that a prefetch is about to translate
  kernel = random_rng.below(random_kernel_count);
  page = random_region(kernel, random_rng.below(4)) + 64'(random_rng.below(16)) * 64'h1000;
  if (random_probe_seen && draw_percent(75)) page = 64'(random_probe_vpn) << PAGE_OFF_W;
  if (draw(weight_tlb_miss)) u_dtlb.set_status(page, TLB_MISS);
  if (draw(weight_tlb_fault)) u_dtlb.set_status(page, draw_percent(80) ? TLB_FAULT : cpf_tlb_status_e'(3));
  if (draw(weight_tlb_miss + weight_tlb_fault)) u_dtlb.status_map.delete();
endtask

// writes of enables, thresholds and windows while traffic runs
task automatic random_apb_write();
  /*verilator no_inline_task*/
  logic [31:0] data;
  int unsigned window;
  logic [PPN_W-1:0] base;
  logic [PPN_W-1:0] limit;
  random_apb_writes++;
  case (random_rng.below(9))
    0, 1: begin
      data = draw_percent(80) ? 32'h1F : {23'd0, 1'(random_rng.below(2)), 4'(random_rng.below(16)),
                                         1'(draw_percent(90))};
      reg_write(REG_CTRL, data);
    end
    2: reg_write(REG_THETA, {8'd0, 8'(random_rng.below(256)), 2'd0, 6'(1 + random_rng.below(8)),
                             2'd0, 6'(1 + random_rng.below(8))});
    3: reg_write(REG_EPOCH, {12'd0, 4'(1 + random_rng.below(15)), 16'(64 + random_rng.below(2048))});
    4: reg_write(REG_EXTRACT, 32'(1 + random_rng.below(15)));
    5: reg_write(REG_CONF, {24'd0, 4'(random_rng.below(16)), 2'd0, 2'(random_rng.below(4))});
    6: reg_write(REG_ARBITER, {8'd0, 8'(random_rng.below(128)), 8'(128 + random_rng.below(128)),
                               8'(random_rng.below(256))});
    7: reg_write(REG_BASELINE, {16'd0, 4'(random_rng.below(16)), 1'b0, 3'(random_rng.below(8)),
                                4'(random_rng.below(16)), 1'b0, 3'(random_rng.below(8))});
    default: begin
      // a window over part of the data pages, or window 0 back to everything
      window = random_rng.below(NUM_WINDOWS);
      if ((window == 0) && draw_percent(60)) begin
        base  = '0;
        limit = '1;
      end else begin
        base  = default_ppn(VPN_W'(random_region(random_rng.below(random_kernel_count), 0) >> 12));
        limit = base + PPN_W'(random_rng.below(4096));
      end
      reg_write(reg_window(window, REG_WIN_BASE_LO), base[31:0]);
      reg_write(reg_window(window, REG_WIN_BASE_HI), {20'd0, base[43:32]});
      reg_write(reg_window(window, REG_WIN_LIMIT_LO), limit[31:0]);
      reg_write(reg_window(window, REG_WIN_LIMIT_HI), {draw_percent(85), 19'd0, limit[43:32]});
    end
  endcase
endtask

task automatic random_collect_counters();
  /*verilator no_inline_task*/
  int unsigned value;
  for (int code = 0; code < NUM_EVENTS; code++) begin
    read_event(cpf_event_e'(code), value);
    random_event_total[code] += value;
  end
endtask

// Counters are read first, with traffic running, because the reset clears them. The
// accesses of the first sampled cycle go out together: the APB read is set up while the
// logic is still in reset, and the other ports are driven for the third edge after release.
task automatic random_reset();
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic slverr;
  logic [63:0] address;
  logic [PLINE_W-1:0] pline;
  random_collect_counters();
  random_requests();
  random_resets++;
  @(posedge clk);
  #0.3;
  rst_n = 1'b0;
  u_core.clear();
  u_l1.clear();
  u_dtlb.pending.delete();
  u_dtlb.pending_due.delete();
  feedback_queue[0].delete();
  feedback_queue[1].delete();
  random_seen_transfers = 0;
  random_line_used.delete();
  u_core.set_context('0, PRIV_M);

  // a request or probe taken at the first edge of the reset is void for the block
  @(posedge clk);
  #0.1;
  u_l1.clear();
  u_dtlb.pending.delete();
  u_dtlb.pending_due.delete();
  cycles(random_rng.below(8));
  @(negedge clk);
  rst_n = 1'b1;
  fork
    u_apb.read(REG_ID, data, slverr);
  join_none
  @(posedge clk);
  #0.3;
  u_core.event_record(REC_CONTEXT_SWITCH, random_asid_pool[0], PRIV_U);
  address = random_kernel[0].array_base;
  u_core.demand(hash_cpc(kernel_pc(0, 4, 1'b0)), address, DEMAND_MISS);
  pline = u_dtlb.physical_line(address);
  u_l1.insert_fill(u_l1.demand_beat(pline, '0, hash_cpc(kernel_pc(0, 4, 1'b0)), random_asid_pool[0],
                                    PRIV_U), 0);
  feedback_queue[0].push_back(make_feedback(1'b0, REQ_STRIDE, '0));
  wait (!u_apb.busy);
  check(!slverr && (data == 32'h4350_4601), $sformatf(
        "ID read in the first cycle after reset %0d returned 0x%08h", random_resets, data));
  for (int k = 0; k < RANDOM_KERNELS_MAX; k++) random_kernel[k].position = 0;
endtask

task automatic random_configure();
  /*verilator no_inline_task*/
  reg_write(REG_EPOCH, {12'd0, 4'(4 + random_rng.below(12)), 16'(256 + random_rng.below(768))});
  if (draw_percent(50)) reg_write(REG_CONF, {24'd0, 4'(random_rng.below(16)), 2'd0, 2'd2});
endtask

task automatic test_random();
  /*verilator no_inline_task*/
  longint unsigned seed;
  int unsigned kernel;
  int unsigned run;
  int unsigned chains;
  int unsigned issued_total;
  int unsigned chain_kernels;
  string line;
  if (!$value$plusargs("SEED=%d", seed)) seed = 1;
  random_rng = new(seed);
  random_load_id_rng = new(seed ^ 64'h6c6f_6164);
  random_trace = $test$plusargs("RANDOM_TRACE");
  random_instructions = weight_arg("RANDOM_INSNS", 150000);
  weight_flush = weight_arg("W_FLUSH", 8);
  weight_trap = weight_arg("W_TRAP", 5);
  weight_switch = weight_arg("W_SWITCH", 5);
  weight_priv = weight_arg("W_PRIV", 4);
  weight_apb = weight_arg("W_APB", 40);
  weight_reset = weight_arg("W_RESET", 5);
  weight_noise = weight_arg("W_NOISE", 1500);
  weight_unsupported = weight_arg("W_UNSUPPORTED", 2000);
  weight_alias = weight_arg("W_ALIAS", 2500);
  percent_miss = weight_arg("P_MISS", 40);
  percent_poison = weight_arg("P_POISON", 3);
  percent_early = weight_arg("P_EARLY", 0);
  percent_ready = weight_arg("P_READY", 70);
  percent_fill = weight_arg("P_FILL", 90);
  weight_tlb_miss = weight_arg("W_TLB_MISS", 30);
  weight_tlb_fault = weight_arg("W_TLB_FAULT", 30);
  weight_tlb_ready = weight_arg("W_TLB_READY", 200);
  weight_pressure = weight_arg("W_PRESSURE", 50);
  weight_feedback = weight_arg("W_FEEDBACK", 300);
  $display("%s: seed %0d, %0d instructions", test_name, seed, random_instructions);

  foreach (random_asid_pool[i]) random_asid_pool[i] = ASID_W'(16'h0100 + 16'(i) * 16'h0011);
  foreach (random_regs[i]) random_regs[i] = '0;
  random_kernel_count = 2 + random_rng.below(RANDOM_KERNELS_MAX - 1);
  // A stride kernel and a gather through mul build no chain, so a seed drawing only those
  // has its first kernel drawn again from the kinds that do.
  chain_kernels = 0;
  for (int unsigned i = 0; i < random_kernel_count; i++) begin
    build_kernel(i, 1'b0);
    if (kernel_chains(i)) chain_kernels++;
  end
  if (chain_kernels == 0) build_kernel(0, 1'b1);
  for (int unsigned i = 0; i < random_kernel_count; i++) begin
    $display("%s: kernel %0d %s, stride %0d, hops %0d, loads %0d/%0d, shift %0d, W %0b, unsupported %0b, alias %0b",
             test_name, i, random_kernel[i].kind.name(), random_kernel[i].stride,
             random_kernel[i].hops, random_kernel[i].root_funct3, random_kernel[i].target_funct3,
             random_kernel[i].shift, random_kernel[i].word_form, random_kernel[i].unsupported,
             random_kernel[i].alias_pc);
  end

  setup(CTRL_ALL);
  u_core.set_context(random_asid_pool[0], PRIV_U);
  u_core.event_record(REC_CONTEXT_SWITCH, random_asid_pool[0], PRIV_U);
  u_l1.auto_fill = 1'b0;
  u_l1.ready_mode = u_l1.READY_RANDOM;
  u_l1.ready_percent = percent_ready;
  random_configure();
  random_seen_transfers = 0;
  random_active = 1'b1;

  // runs of a few iterations of one kernel at a time, with the lanes a cycle varied
  while (u_core.committed_count < longint'(random_instructions)) begin
    kernel = random_rng.below(random_kernel_count);
    run = 4 + random_rng.below(28);
    u_core.lanes_per_cycle = draw_percent(50) ? COMMIT_WIDTH : 1 + random_rng.below(COMMIT_WIDTH);
    random_kernel[kernel].position = 0;
    for (int unsigned i = 0; i < run; i++) begin
      run_iteration(kernel);
      while ((u_core.commit_queue.size() > RANDOM_BACKLOG) ||
             (u_core.demand_queue.size() > RANDOM_BACKLOG)) begin
        @(posedge clk);
      end
    end
    random_tlb();
    if (draw(weight_apb * 10)) random_apb_write();
    if (draw(weight_reset * 10)) begin
      random_reset();
      random_configure();
    end
    stop_if_failed();
  end

  // the block goes idle before the counters are read
  u_core.drain();
  u_l1.ready_mode = u_l1.READY_ALWAYS;
  u_dtlb.ready_enable = 1'b1;
  u_l1.wait_fills_sent();
  cycles(2 * QUIET_CYCLES);
  random_active = 1'b0;
  random_requests();
  cycles(QUIET_CYCLES);
  random_collect_counters();

  line = "";
  for (int code = 0; code < NUM_EVENTS; code++) begin
    if (random_event_total[code] != 0) begin
      line = {line, $sformatf(" %s=%0d", cpf_event_e'(code), random_event_total[code])};
    end
  end
  chains = int'(random_event_total[EV_CHAIN_START]);
  issued_total = int'(random_issued);
  $display("%s measured seed %0d: %0d instructions, %0d requests issued, %0d cancelled, %0d chains, %0d resets, %0d APB writes, %0d flushes, %0d traps, %0d switches, %0d privilege changes",
           test_name, seed, u_core.committed_count, random_issued, random_cancelled, chains,
           random_resets, random_apb_writes, random_flushes, random_traps, random_switches,
           random_priv_changes);
  $display("%s measured seed %0d counters:%s", test_name, seed, line);
  check(issued_total != 0, $sformatf("seed %0d issued no request", seed));
  check(chains != 0, $sformatf("seed %0d ran no chain (EV_CHAIN_START 0)", seed));
endtask

task automatic run_random_test(input string name, output logic found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "random": test_random();
    default: found = 1'b0;
  endcase
endtask
