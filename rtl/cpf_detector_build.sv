module cpf_detector_build
  import cpf_pkg::*;
#(
    parameter int unsigned NODE_ENTRIES = NODE_ENTRIES_DEFAULT,
    parameter type record_t = logic,
    parameter type node_t = logic,
    localparam int unsigned DRAIN_COUNT_W = $clog2(DETECT_WIDTH + 1),
    localparam int unsigned NODE_COUNT_W = $clog2(NODE_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic tree_clear,
    input logic tree_open,
    input node_t root_node,
    input logic [REG_W-1:0] root_rd,
    input logic [DRAIN_COUNT_W-1:0] fifo_build_count,
    input record_t [DETECT_WIDTH-1:0] fifo_build_record,
    output logic [NODE_ENTRIES-1:0] build_walk_valid,
    output node_t [NODE_ENTRIES-1:0] build_walk_node,
    output logic [NODE_ENTRIES-1:0] build_walk_marked,
    output logic build_top_full,
    output logic build_top_busy
);

  localparam int unsigned GROUP_IDX_W = $clog2(DETECT_WIDTH);
  localparam int unsigned NODE_SEL_W = $clog2(NODE_ENTRIES);
  localparam logic [NODE_ENTRIES-1:0] ROOT_ONEHOT = {{(NODE_ENTRIES - 1) {1'b0}}, 1'b1};
  localparam int unsigned SOURCES = 2;

  typedef enum logic [1:0] {
    ORIGIN_MAP = 2'd0,
    ORIGIN_GROUP = 2'd1,
    ORIGIN_PREVIOUS = 2'd2
  } source_origin_e;

  // where a source register gets its producer from
  typedef struct packed {
    source_origin_e origin;
    logic [GROUP_IDX_W-1:0] writer;
    logic map_valid;
    logic [NODE_IDX_W-1:0] map_node;
  } source_t;

  // node table and produce map
  logic [NODE_ENTRIES-1:0] node_valid_q;
  node_t [NODE_ENTRIES-1:0] node_q;
  logic [NODE_ENTRIES-1:0][NODE_ENTRIES-1:0] node_mask_q;
  logic [NODE_ENTRIES-1:0] marked_q;
  logic [NODE_COUNT_W-1:0] node_count_q;
  logic full_q;
  logic [NUM_REGS-1:0] map_valid_q;
  logic [NUM_REGS-1:0][NODE_IDX_W-1:0] map_node_q;

  // lookup stage
  logic [DETECT_WIDTH-1:0] valid_d1;
  record_t [DETECT_WIDTH-1:0] record_d1;
  source_t [DETECT_WIDTH-1:0][SOURCES-1:0] source_d1;
  logic [DETECT_WIDTH-1:0] same_d1;

  // insert stage
  logic [DETECT_WIDTH-1:0] valid_d2;
  record_t [DETECT_WIDTH-1:0] record_d2;
  source_t [DETECT_WIDTH-1:0][SOURCES-1:0] source_d2;
  logic [DETECT_WIDTH-1:0] same_d2;
  logic [DETECT_WIDTH-1:0] previous_made_q;
  logic [DETECT_WIDTH-1:0][NODE_IDX_W-1:0] previous_node_q;
  logic [DETECT_WIDTH-1:0] live_d2;
  logic [DETECT_WIDTH-1:0] made_d2;
  logic [DETECT_WIDTH-1:0][NODE_IDX_W-1:0] node_id_d2;
  node_t [DETECT_WIDTH-1:0] node_d2;
  logic [DETECT_WIDTH-1:0] parent_in_group_d2;
  logic [DETECT_WIDTH-1:0][GROUP_IDX_W-1:0] parent_writer_d2;
  logic [NODE_COUNT_W-1:0] made_count_d2;

  // ancestor stage
  logic [DETECT_WIDTH-1:0] valid_d3;
  logic [DETECT_WIDTH-1:0][NODE_IDX_W-1:0] node_id_d3;
  logic [DETECT_WIDTH-1:0][NODE_IDX_W-1:0] parent_d3;
  logic [DETECT_WIDTH-1:0] parent_in_group_d3;
  logic [DETECT_WIDTH-1:0][GROUP_IDX_W-1:0] parent_writer_d3;
  logic [DETECT_WIDTH-1:0] target_d3;
  logic [DETECT_WIDTH-1:0][NODE_ENTRIES-1:0] mask_d3;
  logic [NODE_ENTRIES-1:0] marked_d3;

  assign build_walk_valid = node_valid_q;
  assign build_walk_node = node_q;
  assign build_walk_marked = marked_q;
  assign build_top_full = full_q;
  assign build_top_busy = (|valid_d1) || (|valid_d2) || (|valid_d3);

  // fifo head into the lookup stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= '0;
    end else begin
      for (int k = 0; k < DETECT_WIDTH; k++) begin
        valid_d1[k] <= !tree_clear && !full_q && (DRAIN_COUNT_W'(k) < fifo_build_count);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_build_count != '0) begin
      record_d1 <= fifo_build_record;
    end
  end

  // source lookup in the map, the insert stage and the earlier records of this group
  // the insert stage result is forwarded a cycle later, so the map read never waits on the
  // group ahead
  always_comb begin
    for (int j = 0; j < DETECT_WIDTH; j++) begin
      for (int s = 0; s < SOURCES; s++) begin
        logic [REG_W-1:0] source_reg;

        source_reg = (s == 0) ? record_d1[j].rs1 : record_d1[j].rs2;
        source_d1[j][s].origin = ORIGIN_MAP;
        source_d1[j][s].writer = '0;
        source_d1[j][s].map_valid = map_valid_q[source_reg];
        source_d1[j][s].map_node = map_node_q[source_reg];
        for (int k = 0; k < DETECT_WIDTH; k++) begin
          if (valid_d2[k] && (record_d2[k].rd != '0) && (record_d2[k].rd == source_reg)) begin
            source_d1[j][s].origin = ORIGIN_PREVIOUS;
            source_d1[j][s].writer = GROUP_IDX_W'(k);
          end
        end
        for (int i = 0; i < j; i++) begin
          if (valid_d1[i] && (record_d1[i].rd != '0) && (record_d1[i].rd == source_reg)) begin
            source_d1[j][s].origin = ORIGIN_GROUP;
            source_d1[j][s].writer = GROUP_IDX_W'(i);
          end
        end
      end
      same_d1[j] = (source_d1[j][0].origin == source_d1[j][1].origin) &&
          ((source_d1[j][0].origin == ORIGIN_MAP) ?
           (source_d1[j][0].map_node == source_d1[j][1].map_node) :
           (source_d1[j][0].writer == source_d1[j][1].writer));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d2 <= '0;
    end else begin
      valid_d2 <= (tree_clear || full_q) ? '0 : valid_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (|valid_d1) begin
      record_d2 <= record_d1;
      source_d2 <= source_d1;
      same_d2   <= same_d1;
    end
  end

  // insert in lane order
  always_comb begin
    logic [NODE_COUNT_W-1:0] nodes_left;
    logic [NODE_COUNT_W-1:0] made_count;

    nodes_left = NODE_COUNT_W'(NODE_ENTRIES) - node_count_q;
    made_count = '0;
    live_d2 = '0;
    made_d2 = '0;
    node_id_d2 = '0;
    for (int j = 0; j < DETECT_WIDTH; j++) begin
      logic [SOURCES-1:0] source_valid;
      logic [SOURCES-1:0][NODE_IDX_W-1:0] source_node;
      logic is_load;
      logic is_alu;
      logic chain_first;
      logic chain_second;

      for (int s = 0; s < SOURCES; s++) begin
        case (source_d2[j][s].origin)
          ORIGIN_GROUP: begin
            source_valid[s] = made_d2[source_d2[j][s].writer];
            source_node[s]  = node_id_d2[source_d2[j][s].writer];
          end
          ORIGIN_PREVIOUS: begin
            source_valid[s] = previous_made_q[source_d2[j][s].writer];
            source_node[s]  = previous_node_q[source_d2[j][s].writer];
          end
          default: begin
            source_valid[s] = source_d2[j][s].map_valid;
            source_node[s]  = source_d2[j][s].map_node;
          end
        endcase
      end

      is_load = (record_d2[j].op == OP_LOAD) || (record_d2[j].op == OP_FP_LOAD);
      is_alu = (record_d2[j].op >= OP_ADD) && (record_d2[j].op <= OP_XOR);
      chain_first = source_valid[0] && (is_load || is_alu);
      chain_second = source_valid[1] && is_alu && !record_d2[j].imm_form;

      live_d2[j] = valid_d2[j] && !full_q && (made_count < nodes_left);
      made_d2[j] = live_d2[j] && (chain_first || chain_second) &&
          !(chain_first && chain_second && !same_d2[j]);
      node_id_d2[j] = '0;
      node_id_d2[j][NODE_SEL_W-1:0] = node_count_q[NODE_SEL_W-1:0] + made_count[NODE_SEL_W-1:0];
      parent_in_group_d2[j] = chain_first ? (source_d2[j][0].origin == ORIGIN_GROUP) :
          (source_d2[j][1].origin == ORIGIN_GROUP);
      parent_writer_d2[j] = chain_first ? source_d2[j][0].writer : source_d2[j][1].writer;

      node_d2[j].cpc = record_d2[j].cpc;
      node_d2[j].pctag = record_d2[j].pctag;
      node_d2[j].op = record_d2[j].op;
      node_d2[j].word_form = record_d2[j].word_form;
      node_d2[j].width = record_d2[j].width;
      node_d2[j].sign = record_d2[j].sign;
      node_d2[j].target = is_load && record_d2[j].target;
      node_d2[j].friendly = record_d2[j].friendly;
      node_d2[j].level = record_d2[j].level;
      node_d2[j].parent = chain_first ? source_node[0] : source_node[1];

      // operand kind
      node_d2[j].chain_second = 1'b0;
      node_d2[j].imm = '0;
      if (is_load || record_d2[j].imm_form) begin
        node_d2[j].operand = OPERAND_IMM;
        node_d2[j].imm = record_d2[j].imm;
      end else if (chain_first && chain_second) begin
        node_d2[j].operand = OPERAND_CHAIN;
      end else if (chain_first) begin
        node_d2[j].operand = (record_d2[j].rs2 == '0) ? OPERAND_IMM : OPERAND_PREDICTED;
        node_d2[j].imm = IMM_W'(record_d2[j].rs2);
      end else begin
        node_d2[j].operand = (record_d2[j].rs1 == '0) ? OPERAND_IMM : OPERAND_PREDICTED;
        node_d2[j].chain_second = 1'b1;
        node_d2[j].imm = IMM_W'(record_d2[j].rs1);
      end

      made_count = made_count + NODE_COUNT_W'(made_d2[j]);
    end
    made_count_d2 = made_count;
  end

  // node count and close on a full table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_count_q <= '0;
      full_q <= 1'b0;
    end else if (tree_clear) begin
      node_count_q <= '0;
      full_q <= 1'b0;
    end else if (tree_open) begin
      node_count_q <= NODE_COUNT_W'(1);
      full_q <= 1'b0;
    end else begin
      node_count_q <= node_count_q + made_count_d2;
      full_q <= full_q || ((node_count_q + made_count_d2) == NODE_COUNT_W'(NODE_ENTRIES));
    end
  end

  // forward the insert outcome to the next group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_made_q <= '0;
      previous_node_q <= '0;
    end else begin
      previous_made_q <= made_d2;
      previous_node_q <= node_id_d2;
    end
  end

  // produce map, the last live writer of a register wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid_q <= '0;
      map_node_q  <= '0;
    end else if (tree_clear) begin
      map_valid_q <= '0;
    end else if (tree_open) begin
      for (int r = 0; r < NUM_REGS; r++) begin
        map_valid_q[r] <= (r != 0) && (REG_W'(r) == root_rd);
        map_node_q[r]  <= '0;
      end
    end else begin
      for (int r = 1; r < NUM_REGS; r++) begin
        for (int j = 0; j < DETECT_WIDTH; j++) begin
          if (live_d2[j] && (record_d2[j].rd == REG_W'(r))) begin
            map_valid_q[r] <= made_d2[j];
            map_node_q[r]  <= node_id_d2[j];
          end
        end
      end
    end
  end

  // node table fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_valid_q <= '0;
    end else if (tree_clear) begin
      node_valid_q <= '0;
    end else if (tree_open) begin
      node_valid_q <= ROOT_ONEHOT;
    end else begin
      for (int e = 0; e < NODE_ENTRIES; e++) begin
        for (int j = 0; j < DETECT_WIDTH; j++) begin
          if (made_d2[j] && (node_id_d2[j] == NODE_IDX_W'(e))) begin
            node_valid_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tree_open) begin
      node_q[0] <= root_node;
    end else begin
      for (int e = 0; e < NODE_ENTRIES; e++) begin
        for (int j = 0; j < DETECT_WIDTH; j++) begin
          if (made_d2[j] && (node_id_d2[j] == NODE_IDX_W'(e))) begin
            node_q[e] <= node_d2[j];
          end
        end
      end
    end
  end

  // ancestor stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d3 <= '0;
    end else begin
      valid_d3 <= tree_clear ? '0 : made_d2;
    end
  end

  always_ff @(posedge clk) begin
    if (|made_d2) begin
      node_id_d3 <= node_id_d2;
      parent_in_group_d3 <= parent_in_group_d2;
      parent_writer_d3 <= parent_writer_d2;
      for (int j = 0; j < DETECT_WIDTH; j++) begin
        parent_d3[j] <= node_d2[j].parent;
        target_d3[j] <= node_d2[j].target;
      end
    end
  end

  // ancestor masks, chained in lane order for parents of the same group
  always_comb begin
    marked_d3 = '0;
    mask_d3   = '0;
    for (int j = 0; j < DETECT_WIDTH; j++) begin
      logic [NODE_ENTRIES-1:0] parent_mask;

      parent_mask = parent_in_group_d3[j] ? mask_d3[parent_writer_d3[j]] :
          node_mask_q[parent_d3[j][NODE_SEL_W-1:0]];
      mask_d3[j] = parent_mask | (ROOT_ONEHOT << parent_d3[j]);
      if (valid_d3[j] && target_d3[j]) begin
        marked_d3 = marked_d3 | mask_d3[j] | (ROOT_ONEHOT << node_id_d3[j]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tree_open) begin
      node_mask_q[0] <= '0;
    end else begin
      for (int e = 0; e < NODE_ENTRIES; e++) begin
        for (int j = 0; j < DETECT_WIDTH; j++) begin
          if (valid_d3[j] && (node_id_d3[j] == NODE_IDX_W'(e))) begin
            node_mask_q[e] <= mask_d3[j];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_q <= '0;
    end else if (tree_clear || tree_open) begin
      marked_q <= '0;
    end else begin
      marked_q <= marked_q | marked_d3;
    end
  end

endmodule
