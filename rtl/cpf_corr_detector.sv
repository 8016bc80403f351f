module cpf_corr_detector
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT,
    parameter int unsigned NODE_ENTRIES = NODE_ENTRIES_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the enables are read, and tree events come from the lanes in lane order
    input cpf_cfg_t regs_all_cfg,
    input cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2,
    input cpf_control_t ingest_all_control_s2,
    // verilator lint_on UNUSEDSIGNAL
    output logic detector_sample_use_valid_s3,
    output logic [CAND_IDX_W-1:0] detector_sample_use_index_s3,
    output logic detector_table_edge_valid_s4,
    output cpf_edge_t detector_table_edge_s4,
    output logic [SP_IDX_W-1:0] detector_table_sp_index_s4,
    output cpf_sp_key_t detector_sp_lookup_key_s3,
    output logic detector_sp_alloc_valid_s4,
    output cpf_sp_key_t detector_sp_alloc_key_s4,
    input logic [SP_IDX_W-1:0] sp_detector_alloc_index_s4,
    output cpf_events_t detector_regs_events
);

  localparam int unsigned LANE_IDX_W = $clog2(COMMIT_WIDTH);
  localparam int unsigned LANE_COUNT_W = $clog2(COMMIT_WIDTH + 1);
  localparam int unsigned FIFO_COUNT_W = $clog2(DETECT_FIFO_DEPTH + 1);
  localparam int unsigned DRAIN_COUNT_W = $clog2(DETECT_WIDTH + 1);

  // detector fifo record, register fields are zero when unused
  typedef struct packed {
    cpf_op_e op;
    logic imm_form;
    logic word_form;
    cpf_width_e width;
    logic sign;
    logic [REG_W-1:0] rd;
    logic [REG_W-1:0] rs1;
    logic [REG_W-1:0] rs2;
    logic [IMM_W-1:0] imm;
    logic [CPC_W-1:0] cpc;
    logic [PCTAG_W-1:0] pctag;
    logic target;
    logic friendly;
    cpf_level_e level;
  } detector_record_t;

  // fifo slot, with rs2 and the immediate in one field
  typedef struct packed {
    cpf_op_e op;
    logic imm_form;
    logic word_form;
    cpf_width_e width;
    logic sign;
    logic [REG_W-1:0] rd;
    logic [REG_W-1:0] rs1;
    logic [IMM_W-1:0] operand;
    logic [CPC_W-1:0] cpc;
    logic [PCTAG_W-1:0] pctag;
    logic target;
    logic friendly;
    cpf_level_e level;
  } detector_slot_t;

  function automatic logic register_form(input cpf_op_e op, input logic imm_form);
    return (op >= OP_ADD) && (op <= OP_XOR) && !imm_form;
  endfunction

  function automatic detector_slot_t slot_pack(input detector_record_t record);
    detector_slot_t slot;
    slot.op = record.op;
    slot.imm_form = record.imm_form;
    slot.word_form = record.word_form;
    slot.width = record.width;
    slot.sign = record.sign;
    slot.rd = record.rd;
    slot.rs1 = record.rs1;
    slot.operand = register_form(record.op, record.imm_form) ? IMM_W'(record.rs2) : record.imm;
    slot.cpc = record.cpc;
    slot.pctag = record.pctag;
    slot.target = record.target;
    slot.friendly = record.friendly;
    slot.level = record.level;
    return slot;
  endfunction

  function automatic detector_record_t slot_unpack(input detector_slot_t slot);
    detector_record_t record;
    logic register_operands;
    register_operands = register_form(slot.op, slot.imm_form);
    record.op = slot.op;
    record.imm_form = slot.imm_form;
    record.word_form = slot.word_form;
    record.width = slot.width;
    record.sign = slot.sign;
    record.rd = slot.rd;
    record.rs1 = slot.rs1;
    record.rs2 = register_operands ? slot.operand[REG_W-1:0] : '0;
    record.imm = register_operands ? '0 : slot.operand;
    record.cpc = slot.cpc;
    record.pctag = slot.pctag;
    record.target = slot.target;
    record.friendly = slot.friendly;
    record.level = slot.level;
    return record;
  endfunction

  // node table entry, imm holds the register index of a predicted operand
  typedef struct packed {
    logic [CPC_W-1:0] cpc;
    logic [PCTAG_W-1:0] pctag;
    cpf_op_e op;
    logic word_form;
    cpf_operand_e operand;
    logic chain_second;
    logic [IMM_W-1:0] imm;
    cpf_width_e width;
    logic sign;
    logic target;
    logic friendly;
    cpf_level_e level;
    logic [NODE_IDX_W-1:0] parent;
  } detector_node_t;

  typedef enum logic [1:0] {
    PHASE_IDLE   = 2'd0,
    PHASE_OPEN   = 2'd1,
    PHASE_BUILD  = 2'd2,
    PHASE_RECORD = 2'd3
  } detector_phase_e;

  detector_phase_e phase_q;
  detector_phase_e phase_next;
  logic [TREE_COUNT_W-1:0] window_count_q;
  logic abort_pending_q;
  logic drop_q;
  logic [CTX_W-1:0] tree_ctx_q;
  logic [PRIV_W-1:0] tree_priv_q;
  detector_node_t root_node_q;
  logic [REG_W-1:0] root_rd_q;

  logic detector_enable;

  logic [COMMIT_WIDTH-1:0] lane_insn;
  logic [COMMIT_WIDTH-1:0] lane_trigger;
  logic [COMMIT_WIDTH-1:0] lane_relevant;
  logic [COMMIT_WIDTH-1:0] lane_stop;
  logic [COMMIT_WIDTH-1:0] root_onehot;
  logic [COMMIT_WIDTH-1:0] lane_after_root;
  logic [COMMIT_WIDTH-1:0] lane_in_span;
  logic [COMMIT_WIDTH-1:0] lane_open;
  logic [COMMIT_WIDTH-1:0] lane_in_window;
  logic [COMMIT_WIDTH-1:0] lane_write;
  logic root_found;
  logic [LANE_IDX_W-1:0] root_lane;
  logic abort_seen;
  logic window_done;
  logic [TREE_COUNT_W-1:0] window_insn_count;
  logic [LANE_COUNT_W-1:0] busy_trigger_count;

  detector_record_t [COMMIT_WIDTH-1:0] lane_record;

  // write stage
  logic [COMMIT_WIDTH-1:0] write_request_s3;
  detector_record_t [COMMIT_WIDTH-1:0] write_record_s3;
  logic [COMMIT_WIDTH-1:0] write_offer_s3;
  logic [COMMIT_WIDTH-1:0] write_accept_s3;
  logic [LANE_COUNT_W-1:0] write_drop_s3;
  logic open_s3;

  // fifo
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic [DRAIN_COUNT_W-1:0] fifo_build_count;
  detector_slot_t [COMMIT_WIDTH-1:0] fifo_write_slot;
  detector_slot_t [DETECT_WIDTH-1:0] fifo_head_slot;
  detector_record_t [DETECT_WIDTH-1:0] fifo_build_record;
  logic fifo_flush;

  // node table and walk
  logic [NODE_ENTRIES-1:0] build_walk_valid;
  detector_node_t [NODE_ENTRIES-1:0] build_walk_node;
  logic [NODE_ENTRIES-1:0] build_walk_marked;
  logic build_top_full;
  logic build_top_busy;
  logic walk_top_done;

  // tree end
  logic ctx_invalidated;
  logic build_drained;
  logic tree_kill;
  logic tree_record_start;
  logic tree_recorded;
  logic tree_clear;

  cpf_events_t events_next;

  assign detector_enable = regs_all_cfg.enable && regs_all_cfg.engine_enable[ENGINE_CORR];

  // lane classes
  always_comb begin
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      lane_insn[i] = ingest_all_lane_s2[i].valid && (ingest_all_lane_s2[i].kind == REC_INSN);
      lane_trigger[i] = lane_insn[i] && ingest_all_lane_s2[i].producer &&
          (ingest_all_lane_s2[i].op == OP_LOAD);
      lane_relevant[i] = lane_insn[i] &&
          ((ingest_all_lane_s2[i].op != OP_NONE) || ingest_all_lane_s2[i].rd_write);
    end
  end

  // root pick
  always_comb begin
    logic [COMMIT_WIDTH-1:0] open_trigger;

    open_trigger = ((phase_q == PHASE_IDLE) && detector_enable) ? lane_trigger : '0;
    root_found = |open_trigger;
    root_onehot = open_trigger & (~open_trigger + 1'b1);
    root_lane = '0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      lane_after_root[i] = |(open_trigger & ((COMMIT_WIDTH'(1) << i) - 1'b1));
      if (root_onehot[i]) begin
        root_lane = LANE_IDX_W'(i);
      end
    end
  end

  // every lane inside the window carries the root context, so each lane is compared with the
  // lane ahead of it instead of with a root picked in this cycle
  always_comb begin
    logic [COMMIT_WIDTH-1:0][ CTX_W-1:0] previous_ctx;
    logic [COMMIT_WIDTH-1:0][PRIV_W-1:0] previous_priv;

    previous_ctx[0]  = tree_ctx_q;
    previous_priv[0] = tree_priv_q;
    for (int i = 1; i < COMMIT_WIDTH; i++) begin
      previous_ctx[i]  = ingest_all_lane_s2[i-1].ctx;
      previous_priv[i] = ingest_all_lane_s2[i-1].priv;
    end
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      lane_in_span[i] = ((phase_q == PHASE_OPEN) && !build_top_full) || lane_after_root[i];
      lane_stop[i] = lane_in_span[i] && ingest_all_lane_s2[i].valid &&
          ((ingest_all_lane_s2[i].kind != REC_INSN) ||
           (ingest_all_lane_s2[i].ctx != previous_ctx[i]) ||
           (ingest_all_lane_s2[i].priv != previous_priv[i]));
    end
  end

  // window membership
  always_comb begin
    logic [TREE_COUNT_W:0] remaining;

    // the root is the first of the window's instructions
    remaining = (TREE_COUNT_W + 1)'(TREE_WINDOW - 1);
    if (phase_q == PHASE_OPEN) begin
      remaining = remaining - (TREE_COUNT_W + 1)'(window_count_q);
    end
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      logic [COMMIT_WIDTH-1:0] below;
      logic [LANE_COUNT_W-1:0] insn_before;

      below = (COMMIT_WIDTH'(1) << i) - 1'b1;
      insn_before = LANE_COUNT_W'($countones(lane_insn & lane_in_span & below));
      lane_open[i] = lane_in_span[i] && !(|(lane_stop & below)) &&
          ((TREE_COUNT_W + 1)'(insn_before) < remaining);
    end
    lane_in_window = lane_open & lane_insn & ~lane_stop;
    abort_seen = |(lane_open & lane_stop);
    window_insn_count = TREE_COUNT_W'($countones(lane_in_window));
    window_done = ((TREE_COUNT_W + 1)'(window_insn_count) == remaining);
  end

  assign lane_write = lane_in_window & lane_relevant;

  // busy triggers, none while the engine is disabled
  assign busy_trigger_count = LANE_COUNT_W'($countones(
      lane_trigger & ~root_onehot &
      (((phase_q != PHASE_IDLE) && detector_enable) ? '1 : lane_after_root)
  ));

  // lane to record
  always_comb begin
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      lane_record[i].op = ingest_all_lane_s2[i].op;
      lane_record[i].imm_form = ingest_all_lane_s2[i].imm_form;
      lane_record[i].word_form = ingest_all_lane_s2[i].word_form;
      lane_record[i].width = ingest_all_lane_s2[i].width;
      lane_record[i].sign = ingest_all_lane_s2[i].sign;
      lane_record[i].rd = ingest_all_lane_s2[i].rd_write ? ingest_all_lane_s2[i].rd : '0;
      lane_record[i].rs1 = ingest_all_lane_s2[i].rs1_used ? ingest_all_lane_s2[i].rs1 : '0;
      lane_record[i].rs2 = ingest_all_lane_s2[i].rs2_used ? ingest_all_lane_s2[i].rs2 : '0;
      lane_record[i].imm = ingest_all_lane_s2[i].imm;
      lane_record[i].cpc = ingest_all_lane_s2[i].cpc;
      lane_record[i].pctag = ingest_all_lane_s2[i].pctag;
      lane_record[i].target = ingest_all_lane_s2[i].target;
      lane_record[i].friendly = ingest_all_lane_s2[i].cand_hit && ingest_all_lane_s2[i].friendly;
      lane_record[i].level = ingest_all_lane_s2[i].cand_hit ? ingest_all_lane_s2[i].level :
          LEVEL_L1;
    end
  end

  // tree phase
  assign ctx_invalidated = (phase_q != PHASE_IDLE) && ingest_all_control_s2.invalidate &&
      (ingest_all_control_s2.invalidate_ctx == tree_ctx_q);
  assign build_drained = !(|write_request_s3) && (fifo_count == '0) && !build_top_busy;
  assign tree_kill = ctx_invalidated ||
      ((phase_q == PHASE_BUILD) && build_drained && abort_pending_q && !drop_q && !build_top_full);
  assign tree_record_start = !ctx_invalidated && (phase_q == PHASE_BUILD) && build_drained &&
      !(abort_pending_q && !drop_q && !build_top_full);
  assign tree_recorded = !ctx_invalidated && (phase_q == PHASE_RECORD) && walk_top_done;
  assign tree_clear = tree_kill || tree_recorded;

  always_comb begin
    phase_next = phase_q;
    case (phase_q)
      PHASE_IDLE: begin
        if (root_found) begin
          phase_next = (abort_seen || window_done) ? PHASE_BUILD : PHASE_OPEN;
        end
      end
      PHASE_OPEN: begin
        if (build_top_full || abort_seen || window_done) begin
          phase_next = PHASE_BUILD;
        end
      end
      PHASE_BUILD: begin
        if (tree_record_start) begin
          phase_next = PHASE_RECORD;
        end
      end
      PHASE_RECORD: begin
        if (tree_recorded) begin
          phase_next = PHASE_IDLE;
        end
      end
      default: phase_next = PHASE_IDLE;
    endcase
    if (tree_kill) begin
      phase_next = PHASE_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
    end else begin
      phase_q <= phase_next;
    end
  end

  // window and abort state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q  <= '0;
      abort_pending_q <= 1'b0;
    end else if (root_found) begin
      window_count_q  <= window_insn_count;
      abort_pending_q <= abort_seen;
    end else if (phase_q == PHASE_OPEN) begin
      window_count_q  <= window_count_q + window_insn_count;
      abort_pending_q <= abort_seen;
    end
  end

  // root capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_ctx_q  <= '0;
      tree_priv_q <= '0;
    end else if (root_found) begin
      tree_ctx_q  <= ingest_all_lane_s2[root_lane].ctx;
      tree_priv_q <= ingest_all_lane_s2[root_lane].priv;
    end
  end

  always_ff @(posedge clk) begin
    if (root_found) begin
      root_node_q.cpc <= ingest_all_lane_s2[root_lane].cpc;
      root_node_q.pctag <= ingest_all_lane_s2[root_lane].pctag;
      root_node_q.op <= OP_LOAD;
      root_node_q.word_form <= 1'b0;
      root_node_q.operand <= OPERAND_IMM;
      root_node_q.chain_second <= 1'b0;
      root_node_q.imm <= ingest_all_lane_s2[root_lane].imm;
      root_node_q.width <= ingest_all_lane_s2[root_lane].width;
      root_node_q.sign <= ingest_all_lane_s2[root_lane].sign;
      root_node_q.target <= ingest_all_lane_s2[root_lane].target;
      root_node_q.friendly <= ingest_all_lane_s2[root_lane].friendly;
      root_node_q.level <= ingest_all_lane_s2[root_lane].level;
      root_node_q.parent <= '0;
      root_rd_q <= ingest_all_lane_s2[root_lane].rd_write ? ingest_all_lane_s2[root_lane].rd : '0;
    end
  end

  // candidate use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_s3 <= 1'b0;
      detector_sample_use_index_s3 <= '0;
    end else begin
      open_s3 <= root_found;
      if (root_found) begin
        detector_sample_use_index_s3 <= ingest_all_lane_s2[root_lane].cand_idx;
      end
    end
  end

  assign detector_sample_use_valid_s3 = open_s3;

  // write stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_request_s3 <= '0;
    end else begin
      write_request_s3 <= tree_kill ? '0 : lane_write;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      if (lane_write[i]) begin
        write_record_s3[i] <= lane_record[i];
      end
    end
  end

  // a record that finds the fifo full is dropped with every later record of the window
  assign write_offer_s3 = (build_top_full || tree_kill || drop_q) ? '0 : write_request_s3;
  assign write_drop_s3 = (build_top_full || tree_kill) ? '0 : LANE_COUNT_W'($countones(
      write_request_s3 & ~write_accept_s3
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else if (tree_clear || root_found) begin
      drop_q <= 1'b0;
    end else if (write_drop_s3 != '0) begin
      drop_q <= 1'b1;
    end
  end

  assign fifo_flush = tree_kill || build_top_full;

  always_comb begin
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      fifo_write_slot[i] = slot_pack(write_record_s3[i]);
    end
    for (int k = 0; k < DETECT_WIDTH; k++) begin
      fifo_build_record[k] = slot_unpack(fifo_head_slot[k]);
    end
  end

  cpf_detector_fifo #(
      .DEPTH(DETECT_FIFO_DEPTH),
      .WRITE_WIDTH(COMMIT_WIDTH),
      .READ_WIDTH(DETECT_WIDTH),
      .entry_t(detector_slot_t)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(fifo_flush),
      .push_offer(write_offer_s3),
      .push_entry(fifo_write_slot),
      .push_accept(write_accept_s3),
      .pop_count(fifo_build_count),
      .ready_count(fifo_build_count),
      .head_entry(fifo_head_slot),
      .count(fifo_count)
  );

  cpf_detector_build #(
      .NODE_ENTRIES(NODE_ENTRIES),
      .record_t(detector_record_t),
      .node_t(detector_node_t)
  ) u_build (
      .clk(clk),
      .rst_n(rst_n),
      .tree_clear(tree_clear),
      .tree_open(open_s3),
      .root_node(root_node_q),
      .root_rd(root_rd_q),
      .fifo_build_count(fifo_build_count),
      .fifo_build_record(fifo_build_record),
      .build_walk_valid(build_walk_valid),
      .build_walk_node(build_walk_node),
      .build_walk_marked(build_walk_marked),
      .build_top_full(build_top_full),
      .build_top_busy(build_top_busy)
  );

  cpf_detector_walk #(
      .NODE_ENTRIES(NODE_ENTRIES),
      .node_t(detector_node_t)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .tree_clear(tree_clear),
      .walk_start(tree_record_start),
      .walk_active(phase_q == PHASE_RECORD),
      .tree_ctx(tree_ctx_q),
      .tree_priv(tree_priv_q),
      .build_walk_valid(build_walk_valid),
      .build_walk_node(build_walk_node),
      .build_walk_marked(build_walk_marked),
      .walk_top_done(walk_top_done),
      .detector_table_edge_valid_s4(detector_table_edge_valid_s4),
      .detector_table_edge_s4(detector_table_edge_s4),
      .detector_table_sp_index_s4(detector_table_sp_index_s4),
      .detector_sp_lookup_key_s3(detector_sp_lookup_key_s3),
      .detector_sp_alloc_valid_s4(detector_sp_alloc_valid_s4),
      .detector_sp_alloc_key_s4(detector_sp_alloc_key_s4),
      .sp_detector_alloc_index_s4(sp_detector_alloc_index_s4)
  );

  // event counts
  always_comb begin
    events_next = '0;
    events_next[EV_COMMIT_DROP][LANE_COUNT_W-1:0] = write_drop_s3;
    events_next[EV_TRIGGER_BUSY][LANE_COUNT_W-1:0] = busy_trigger_count;
    events_next[EV_TREE_ABORT] = EVENT_INC_W'(tree_kill);
    events_next[EV_TREE_RECORDED] = EVENT_INC_W'(tree_recorded);
    events_next[EV_EDGE_WRITTEN] = EVENT_INC_W'(detector_table_edge_valid_s4);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detector_regs_events <= '0;
    end else begin
      detector_regs_events <= events_next;
    end
  end

endmodule
