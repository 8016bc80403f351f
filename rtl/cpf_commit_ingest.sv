module cpf_commit_ingest
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,
    input cpf_cfg_t regs_all_cfg,
    input logic [COMMIT_WIDTH-1:0] core_ingest_valid_s0,
    input cpf_commit_t [COMMIT_WIDTH-1:0] core_ingest_commit_s0,
    input cpf_cand_t [CAND_ENTRIES-1:0] sample_ingest_cand_s1,
    output logic [COMMIT_WIDTH-1:0] ingest_sp_insn_s1,
    output cpf_sp_consumer_t [COMMIT_WIDTH-1:0] ingest_sp_consumer_s1,
    output cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2,
    output cpf_control_t ingest_arbiter_control_s1,
    output cpf_control_t ingest_queue_control_s1,
    output cpf_control_t ingest_all_control_s2,
    output logic [NUM_REGS-1:1][XLEN-1:0] ingest_sp_regfile_s2,
    output logic [CAND_ENTRIES-1:0] ingest_sample_tag_learn_s2,
    output logic [CAND_ENTRIES-1:0][PCTAG_W-1:0] ingest_sample_tag_s2,
    output logic [CAND_ENTRIES-1:0] ingest_sample_alias_s2
);

  // registered commit record, with the pc already folded
  typedef struct packed {
    cpf_rec_kind_e kind;
    logic [CPC_W-1:0] cpc;
    logic [PCTAG_W-1:0] pctag;
    logic [INSN_W-1:0] insn;
    logic [REG_W-1:0] rd;
    logic [REG_W-1:0] rs1;
    logic [REG_W-1:0] rs2;
    logic [XLEN-1:0] value;
    logic [LINE_OFF_W-1:0] addr_offset;
    logic [PRIV_W-1:0] priv;
    logic [ASID_W-1:0] asid;
  } ingest_record_t;

  logic [COMMIT_WIDTH-1:0] record_valid_s1;
  ingest_record_t [COMMIT_WIDTH-1:0] record_s1;
  ingest_record_t [COMMIT_WIDTH-1:0] record_next_s0;

  // decode results
  cpf_op_e [COMMIT_WIDTH-1:0] decode_op_s1;
  logic [COMMIT_WIDTH-1:0] decode_imm_form_s1;
  logic [COMMIT_WIDTH-1:0] decode_word_form_s1;
  cpf_width_e [COMMIT_WIDTH-1:0] decode_width_s1;
  logic [COMMIT_WIDTH-1:0] decode_sign_s1;
  logic [COMMIT_WIDTH-1:0] decode_rd_write_s1;
  logic [COMMIT_WIDTH-1:0] decode_rs1_used_s1;
  logic [COMMIT_WIDTH-1:0] decode_rs2_used_s1;
  logic [COMMIT_WIDTH-1:0][IMM_W-1:0] decode_imm_s1;

  // candidate match results
  logic [COMMIT_WIDTH-1:0] insn_s1;
  logic [COMMIT_WIDTH-1:0] load_s1;
  logic [COMMIT_WIDTH-1:0] int_load_s1;
  logic [COMMIT_WIDTH-1:0][CPC_W-1:0] lane_cpc_s1;
  logic [COMMIT_WIDTH-1:0][PCTAG_W-1:0] lane_pctag_s1;
  logic [COMMIT_WIDTH-1:0] match_hit_s1;
  logic [COMMIT_WIDTH-1:0][CAND_IDX_W-1:0] match_index_s1;
  logic [COMMIT_WIDTH-1:0] match_producer_s1;
  logic [COMMIT_WIDTH-1:0] match_target_s1;
  logic [COMMIT_WIDTH-1:0] match_friendly_s1;
  cpf_level_e [COMMIT_WIDTH-1:0] match_level_s1;

  // context per lane
  cpf_rec_kind_e [COMMIT_WIDTH-1:0] lane_kind_s1;
  logic [COMMIT_WIDTH-1:0][PRIV_W-1:0] lane_priv_s1;
  logic [COMMIT_WIDTH-1:0][ASID_W-1:0] lane_asid_s1;
  logic [COMMIT_WIDTH-1:0][CTX_W-1:0] lane_ctx_s1;

  cpf_lane_t [COMMIT_WIDTH-1:0] lane_s1;
  logic [COMMIT_WIDTH-1:0] lane_valid_s2;
  cpf_lane_t [COMMIT_WIDTH-1:0] lane_data_s2;

  // s0 capture
  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      record_next_s0[k] = '{
          kind: core_ingest_commit_s0[k].kind,
          cpc: cpf_cpc(core_ingest_commit_s0[k].pc),
          pctag: cpf_pctag(core_ingest_commit_s0[k].pc),
          insn: core_ingest_commit_s0[k].insn,
          rd: core_ingest_commit_s0[k].rd,
          rs1: core_ingest_commit_s0[k].rs1,
          rs2: core_ingest_commit_s0[k].rs2,
          value: core_ingest_commit_s0[k].value,
          addr_offset: core_ingest_commit_s0[k].addr[LINE_OFF_W-1:0],
          priv: core_ingest_commit_s0[k].priv,
          asid: core_ingest_commit_s0[k].asid
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_s1 <= '0;
    end else begin
      record_valid_s1 <= core_ingest_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (core_ingest_valid_s0[k]) begin
        record_s1[k] <= record_next_s0[k];
      end
    end
  end

  // s1 classify
  for (genvar k = 0; k < COMMIT_WIDTH; k++) begin : g_decode
    cpf_ingest_decode u_decode (
        .ingest_decode_insn_s1(record_s1[k].insn),
        .ingest_decode_rd_s1(record_s1[k].rd),
        .ingest_decode_rs1_s1(record_s1[k].rs1),
        .ingest_decode_rs2_s1(record_s1[k].rs2),
        .decode_ingest_op_s1(decode_op_s1[k]),
        .decode_ingest_imm_form_s1(decode_imm_form_s1[k]),
        .decode_ingest_word_form_s1(decode_word_form_s1[k]),
        .decode_ingest_width_s1(decode_width_s1[k]),
        .decode_ingest_sign_s1(decode_sign_s1[k]),
        .decode_ingest_rd_write_s1(decode_rd_write_s1[k]),
        .decode_ingest_rs1_used_s1(decode_rs1_used_s1[k]),
        .decode_ingest_rs2_used_s1(decode_rs2_used_s1[k]),
        .decode_ingest_imm_s1(decode_imm_s1[k])
    );
  end

  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      insn_s1[k] = record_valid_s1[k] && (record_s1[k].kind == REC_INSN);
      load_s1[k] = insn_s1[k] && ((decode_op_s1[k] == OP_LOAD) || (decode_op_s1[k] == OP_FP_LOAD));
      int_load_s1[k] = insn_s1[k] && (decode_op_s1[k] == OP_LOAD);
      lane_cpc_s1[k] = record_s1[k].cpc;
      lane_pctag_s1[k] = record_s1[k].pctag;
      lane_kind_s1[k] = record_s1[k].kind;
      lane_priv_s1[k] = record_s1[k].priv;
      lane_asid_s1[k] = record_s1[k].asid;
    end
  end

  // s1 candidate match
  cpf_ingest_cand_match #(
      .COMMIT_WIDTH(COMMIT_WIDTH)
  ) u_cand_match (
      .clk(clk),
      .rst_n(rst_n),
      .ingest_match_load_s1(load_s1),
      .ingest_match_int_load_s1(int_load_s1),
      .ingest_match_cpc_s1(lane_cpc_s1),
      .ingest_match_pctag_s1(lane_pctag_s1),
      .sample_ingest_cand_s1(sample_ingest_cand_s1),
      .match_ingest_hit_s1(match_hit_s1),
      .match_ingest_index_s1(match_index_s1),
      .match_ingest_producer_s1(match_producer_s1),
      .match_ingest_target_s1(match_target_s1),
      .match_ingest_friendly_s1(match_friendly_s1),
      .match_ingest_level_s1(match_level_s1),
      .ingest_sample_tag_learn_s2(ingest_sample_tag_learn_s2),
      .ingest_sample_tag_s2(ingest_sample_tag_s2),
      .ingest_sample_alias_s2(ingest_sample_alias_s2)
  );

  // s1 context, privilege and events
  cpf_ingest_context #(
      .COMMIT_WIDTH(COMMIT_WIDTH)
  ) u_context (
      .clk(clk),
      .rst_n(rst_n),
      .port_rst_n(port_rst_n),
      .ingest_context_valid_s1(record_valid_s1),
      .ingest_context_kind_s1(lane_kind_s1),
      .ingest_context_priv_s1(lane_priv_s1),
      .ingest_context_asid_s1(lane_asid_s1),
      .context_ingest_ctx_s1(lane_ctx_s1),
      .context_arbiter_control_s1(ingest_arbiter_control_s1),
      .context_queue_control_s1(ingest_queue_control_s1),
      .ingest_all_control_s2(ingest_all_control_s2)
  );

  // lane assembly, event records carry no instruction fields
  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      lane_s1[k] = '{
          valid: record_valid_s1[k],
          kind: record_s1[k].kind,
          op: OP_NONE,
          imm_form: 1'b0,
          word_form: 1'b0,
          width: WIDTH_BYTE,
          sign: 1'b0,
          rd_write: 1'b0,
          rs1_used: 1'b0,
          rs2_used: 1'b0,
          rd: record_s1[k].rd,
          rs1: record_s1[k].rs1,
          rs2: record_s1[k].rs2,
          imm: '0,
          value: record_s1[k].value,
          addr_offset: record_s1[k].addr_offset,
          cpc: record_s1[k].cpc,
          pctag: record_s1[k].pctag,
          ctx: lane_ctx_s1[k],
          priv: record_s1[k].priv,
          cand_hit: match_hit_s1[k],
          cand_idx: match_index_s1[k],
          producer: match_producer_s1[k],
          friendly: match_friendly_s1[k],
          target: match_target_s1[k],
          level: match_level_s1[k]
      };
      if (record_s1[k].kind == REC_INSN) begin
        lane_s1[k].op = decode_op_s1[k];
        lane_s1[k].imm_form = decode_imm_form_s1[k];
        lane_s1[k].word_form = decode_word_form_s1[k];
        lane_s1[k].width = decode_width_s1[k];
        lane_s1[k].sign = decode_sign_s1[k];
        lane_s1[k].rd_write = decode_rd_write_s1[k];
        lane_s1[k].rs1_used = decode_rs1_used_s1[k];
        lane_s1[k].rs2_used = decode_rs2_used_s1[k];
        lane_s1[k].imm = decode_imm_s1[k];
      end
    end
  end

  // consumer keys a cycle ahead of the lanes, for the source predictor's compare
  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      ingest_sp_insn_s1[k] = insn_s1[k];
      ingest_sp_consumer_s1[k].cpc = record_s1[k].cpc;
      ingest_sp_consumer_s1[k].pctag = record_s1[k].pctag;
      ingest_sp_consumer_s1[k].ctx = lane_ctx_s1[k];
    end
  end

  // s2 lane broadcast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_s2 <= '0;
    end else begin
      lane_valid_s2 <= record_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (record_valid_s1[k]) begin
        lane_data_s2[k] <= lane_s1[k];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      ingest_all_lane_s2[k] = lane_data_s2[k];
      ingest_all_lane_s2[k].valid = lane_valid_s2[k];
    end
  end

  // committed register values
  cpf_ingest_regfile #(
      .COMMIT_WIDTH(COMMIT_WIDTH)
  ) u_regfile (
      .clk(clk),
      .rst_n(rst_n),
      .ingest_regfile_lane_s2(ingest_all_lane_s2),
      .ingest_sp_regfile_s2(ingest_sp_regfile_s2)
  );

  logic unused_cfg;
  assign unused_cfg = ^regs_all_cfg;

endmodule
