module cpf_tb_directed_core
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT
) (
    input logic clk,

    output logic [COMMIT_WIDTH-1:0] core_cpf_commit_valid_s0,
    output cpf_commit_t [COMMIT_WIDTH-1:0] core_cpf_commit_s0,
    output logic [1:0] l1_cpf_demand_valid_s0,
    output cpf_demand_t [1:0] l1_cpf_demand_s0
);

  cpf_commit_t commit_queue[$];
  cpf_demand_t demand_queue[$];

  int unsigned lanes_per_cycle = COMMIT_WIDTH;
  longint unsigned committed_count;
  logic [ASID_W-1:0] asid;
  logic [PRIV_W-1:0] priv = PRIV_M;

  task automatic insn(input logic [63:0] pc, input logic [31:0] word, input logic [REG_W-1:0] rd,
                      input logic [REG_W-1:0] rs1, input logic [REG_W-1:0] rs2,
                      input logic [63:0] value, input logic [63:0] addr);
    cpf_commit_t record;
    record.kind = REC_INSN;
    record.pc = pc;
    record.insn = word;
    record.rd = rd;
    record.rs1 = rs1;
    record.rs2 = rs2;
    record.value = value;
    record.addr = addr;
    record.priv = priv;
    record.asid = asid;
    commit_queue.push_back(record);
  endtask

  // trap, flush and context switch carry the context in force after them
  task automatic event_record(input cpf_rec_kind_e kind, input logic [ASID_W-1:0] new_asid,
                              input logic [PRIV_W-1:0] new_priv);
    cpf_commit_t record;
    record = '0;
    record.kind = kind;
    record.pc = 64'h0000_0000_0000_0100;
    record.insn = 32'h0000_0073;
    record.priv = new_priv;
    record.asid = new_asid;
    asid = new_asid;
    priv = new_priv;
    commit_queue.push_back(record);
  endtask

  // later records carry the new context without an event record
  task automatic set_context(input logic [ASID_W-1:0] new_asid, input logic [PRIV_W-1:0] new_priv);
    asid = new_asid;
    priv = new_priv;
  endtask

  task automatic demand(input logic [CPC_W-1:0] cpc, input logic [63:0] addr,
                        input cpf_outcome_e outcome);
    cpf_demand_t access;
    access.cpc = cpc;
    access.addr = addr;
    access.outcome = outcome;
    demand_queue.push_back(access);
  endtask

  task automatic drain();
    while ((commit_queue.size() != 0) || (demand_queue.size() != 0)) @(posedge clk);
    @(posedge clk);
  endtask

  function automatic void clear();
    commit_queue.delete();
    demand_queue.delete();
  endfunction

  always @(posedge clk) begin
    logic [COMMIT_WIDTH-1:0] valid;
    cpf_commit_t [COMMIT_WIDTH-1:0] lanes;
    logic [1:0] demand_valid;
    cpf_demand_t [1:0] demand_lanes;

    valid = '0;
    lanes = '0;
    for (int lane = 0; lane < COMMIT_WIDTH; lane++) begin
      if ((lane < lanes_per_cycle) && (commit_queue.size() != 0)) begin
        lanes[lane] = commit_queue.pop_front();
        valid[lane] = 1'b1;
        if (lanes[lane].kind == REC_INSN) committed_count++;
      end
    end
    core_cpf_commit_valid_s0 <= valid;
    core_cpf_commit_s0 <= lanes;

    demand_valid = '0;
    demand_lanes = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (demand_queue.size() != 0) begin
        demand_lanes[lane] = demand_queue.pop_front();
        demand_valid[lane] = 1'b1;
      end
    end
    l1_cpf_demand_valid_s0 <= demand_valid;
    l1_cpf_demand_s0 <= demand_lanes;
  end

endmodule
