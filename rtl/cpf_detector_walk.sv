module cpf_detector_walk
  import cpf_pkg::*;
#(
    parameter int unsigned NODE_ENTRIES = NODE_ENTRIES_DEFAULT,
    parameter type node_t = logic
) (
    input logic clk,
    input logic rst_n,
    input logic tree_clear,
    input logic walk_start,
    input logic walk_active,
    input logic [CTX_W-1:0] tree_ctx,
    input logic [PRIV_W-1:0] tree_priv,
    input logic [NODE_ENTRIES-1:0] build_walk_valid,
    input node_t [NODE_ENTRIES-1:0] build_walk_node,
    input logic [NODE_ENTRIES-1:0] build_walk_marked,
    output logic walk_top_done,
    output logic detector_table_edge_valid_s4,
    output cpf_edge_t detector_table_edge_s4,
    output logic [SP_IDX_W-1:0] detector_table_sp_index_s4,
    output cpf_sp_key_t detector_sp_lookup_key_s3,
    output logic detector_sp_alloc_valid_s4,
    output cpf_sp_key_t detector_sp_alloc_key_s4,
    input logic [SP_IDX_W-1:0] sp_detector_alloc_index_s4
);

  localparam int unsigned NODE_SEL_W = $clog2(NODE_ENTRIES);
  localparam logic [NODE_ENTRIES-1:0] ROOT_ONEHOT = {{(NODE_ENTRIES - 1) {1'b0}}, 1'b1};

  logic [NODE_ENTRIES-1:0] pending_q;
  logic [NODE_ENTRIES-1:0] pick_w0;
  node_t child_w0;

  logic child_valid_w1;
  // verilator lint_off UNUSEDSIGNAL
  // one node type serves as child and as parent, and each role reads its own fields
  node_t child_w1;
  node_t parent_w1;
  // verilator lint_on UNUSEDSIGNAL
  cpf_edge_t edge_w1;
  logic predicted_w1;

  cpf_edge_t edge_q;

  // lowest marked node first, which is program order
  always_comb begin
    pick_w0  = NODE_ENTRIES'(cpf_lowest_onehot(PICK_W'(pending_q)));
    child_w0 = '0;
    for (int e = 0; e < NODE_ENTRIES; e++) begin
      if (pick_w0[e]) begin
        child_w0 = child_w0 | build_walk_node[e];
      end
    end
  end

  // the root is in every ancestor mask but has no edge of its own, so it is never pending
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (tree_clear) begin
      pending_q <= '0;
    end else if (walk_start) begin
      pending_q <= build_walk_marked & build_walk_valid & ~ROOT_ONEHOT;
    end else if (walk_active) begin
      pending_q <= pending_q & ~pick_w0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      child_valid_w1 <= 1'b0;
    end else begin
      child_valid_w1 <= !tree_clear && walk_active && (|pending_q);
    end
  end

  always_ff @(posedge clk) begin
    if (walk_active && (|pending_q)) begin
      child_w1 <= child_w0;
    end
  end

  // edge from the parent node
  always_comb begin
    parent_w1 = build_walk_node[child_w1.parent[NODE_SEL_W-1:0]];
    predicted_w1 = (child_w1.operand == OPERAND_PREDICTED);

    edge_w1.key.cpc = parent_w1.cpc;
    edge_w1.key.pctag = parent_w1.pctag;
    edge_w1.key.ctx = tree_ctx;
    edge_w1.key.priv = tree_priv;
    edge_w1.producer.is_load = (parent_w1.op == OP_LOAD);
    edge_w1.producer.width = parent_w1.width;
    edge_w1.producer.sign = parent_w1.sign;
    edge_w1.producer.friendly = parent_w1.friendly;
    edge_w1.producer.level = parent_w1.level;
    edge_w1.succ.cpc = child_w1.cpc;
    edge_w1.succ.pctag = child_w1.pctag;
    edge_w1.succ.op = child_w1.op;
    edge_w1.succ.word_form = child_w1.word_form;
    edge_w1.succ.operand = child_w1.operand;
    edge_w1.succ.chain_second = child_w1.chain_second;
    edge_w1.succ.imm = (child_w1.operand == OPERAND_IMM) ? child_w1.imm : '0;
    edge_w1.succ.sp_idx = '0;
    edge_w1.succ.width = child_w1.width;
    edge_w1.succ.sign = child_w1.sign;
    edge_w1.succ.target = child_w1.target;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detector_table_edge_valid_s4 <= 1'b0;
      detector_sp_alloc_valid_s4   <= 1'b0;
    end else begin
      detector_table_edge_valid_s4 <= !tree_clear && child_valid_w1;
      detector_sp_alloc_valid_s4   <= !tree_clear && child_valid_w1 && predicted_w1;
    end
  end

  // the allocation key a cycle early, for the source predictor's compare
  always_comb begin
    detector_sp_lookup_key_s3 = detector_sp_alloc_key_s4;
    if (child_valid_w1) begin
      detector_sp_lookup_key_s3.cpc = child_w1.cpc;
      detector_sp_lookup_key_s3.pctag = child_w1.pctag;
      detector_sp_lookup_key_s3.reg_index = child_w1.imm[REG_W-1:0];
      detector_sp_lookup_key_s3.ctx = tree_ctx;
    end
  end

  always_ff @(posedge clk) begin
    if (child_valid_w1) begin
      edge_q <= edge_w1;
      detector_sp_alloc_key_s4 <= detector_sp_lookup_key_s3;
    end
  end

  // The source predictor answers the allocation in the same cycle, and its index passes
  // through to the table on a bus of its own, because the table needs the key of the edge early
  // and the index only for the slot it writes. The edge itself leaves its index field zero.
  assign detector_table_edge_s4 = edge_q;
  assign detector_table_sp_index_s4 = detector_sp_alloc_valid_s4 ? sp_detector_alloc_index_s4 : '0;

  assign walk_top_done = walk_active && (pending_q == '0) && !child_valid_w1;

endmodule
