module cpf_formal_corr_detector
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = 4,
    parameter int unsigned NODE_ENTRIES = 8
) (
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t regs_all_cfg,
    input cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2,
    input cpf_control_t ingest_all_control_s2,
    input logic [SP_IDX_W-1:0] sp_detector_alloc_index_s4
);

  localparam int unsigned NODE_COUNT_W = $clog2(NODE_ENTRIES + 1);
  localparam int unsigned FIFO_COUNT_W = $clog2(DETECT_FIFO_DEPTH + 1);
  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_RECORD = 2'd3;

  logic detector_sample_use_valid_s3;
  logic [CAND_IDX_W-1:0] detector_sample_use_index_s3;
  logic detector_table_edge_valid_s4;
  cpf_edge_t detector_table_edge_s4;
  logic [SP_IDX_W-1:0] detector_table_sp_index_s4;
  cpf_sp_key_t detector_sp_lookup_key_s3;
  logic detector_sp_alloc_valid_s4;
  cpf_sp_key_t detector_sp_alloc_key_s4;
  cpf_events_t detector_regs_events;

  cpf_corr_detector #(
      .COMMIT_WIDTH(COMMIT_WIDTH),
      .NODE_ENTRIES(NODE_ENTRIES)
  ) u_detector (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingest_all_lane_s2(ingest_all_lane_s2),
      .ingest_all_control_s2(ingest_all_control_s2),
      .detector_sample_use_valid_s3(detector_sample_use_valid_s3),
      .detector_sample_use_index_s3(detector_sample_use_index_s3),
      .detector_table_edge_valid_s4(detector_table_edge_valid_s4),
      .detector_table_edge_s4(detector_table_edge_s4),
      .detector_table_sp_index_s4(detector_table_sp_index_s4),
      .detector_sp_lookup_key_s3(detector_sp_lookup_key_s3),
      .detector_sp_alloc_valid_s4(detector_sp_alloc_valid_s4),
      .detector_sp_alloc_key_s4(detector_sp_alloc_key_s4),
      .sp_detector_alloc_index_s4(sp_detector_alloc_index_s4),
      .detector_regs_events(detector_regs_events)
  );

  // tree history
  logic aborted_q;
  logic idle_q;
  logic [NODE_COUNT_W:0] record_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
      idle_q <= 1'b1;
      record_cycles_q <= '0;
    end else begin
      if (u_detector.tree_kill) begin
        aborted_q <= 1'b1;
      end else if (detector_sample_use_valid_s3) begin
        aborted_q <= 1'b0;
      end
      idle_q <= u_detector.phase_q == PHASE_IDLE;
      if (u_detector.phase_q == PHASE_RECORD) begin
        record_cycles_q <= record_cycles_q + 1'b1;
      end else begin
        record_cycles_q <= '0;
      end
    end
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // the fifo is cut: it offers at most its count to the build, up to four records, and accepts
  // only offered lanes
  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
    fifo_bound_m : assume (u_detector.fifo_count <= FIFO_COUNT_W'(DETECT_FIFO_DEPTH));
    fifo_ready_m :
    assume (32'(u_detector.fifo_build_count) ==
            ((32'(u_detector.fifo_count) < DETECT_WIDTH) ? 32'(u_detector.fifo_count) :
             DETECT_WIDTH));
    fifo_accept_m : assume ((u_detector.write_accept_s3 & ~u_detector.write_offer_s3) == '0);
  end

  logic [NODE_ENTRIES-1:0] walk_pending;

  assign walk_pending = u_detector.u_walk.pending_q;

  // produce map entries name valid nodes, and x0 is never mapped
  logic [NUM_REGS-1:0] map_kept;

  always_comb begin
    for (int r = 0; r < NUM_REGS; r++) begin
      map_kept[r] = !u_detector.u_build.map_valid_q[r] ||
          ((32'(u_detector.u_build.map_node_q[r]) < NODE_ENTRIES) &&
           u_detector.u_build.node_valid_q[u_detector.u_build.map_node_q[r]]);
    end
  end

  always_comb begin
    if (rst_n) begin
      node_count_bound_a : assert (u_detector.u_build.node_count_q <= NODE_COUNT_W'(NODE_ENTRIES));
      node_insert_room_a :
      assert (($countones(
          u_detector.u_build.made_d2
      ) + 32'(u_detector.u_build.node_count_q)) <= NODE_ENTRIES);
      map_valid_node_a : assert (&map_kept);
      x0_unmapped_a : assert (!u_detector.u_build.map_valid_q[0]);
      open_when_idle_a : assert (!detector_sample_use_valid_s3 || idle_q);
      no_record_after_abort_a :
      assert (!aborted_q || (!detector_table_edge_valid_s4 && !u_detector.tree_recorded &&
                             !detector_sp_alloc_valid_s4));
      one_outcome_a : assert (!(u_detector.tree_kill && u_detector.tree_recorded));
      edge_in_record_a :
      assert (!detector_table_edge_valid_s4 || (u_detector.phase_q == PHASE_RECORD));
      sp_alloc_with_edge_a : assert (!detector_sp_alloc_valid_s4 || detector_table_edge_valid_s4);
      record_bounded_a : assert (record_cycles_q <= (NODE_COUNT_W + 1)'(NODE_ENTRIES + 1));
      abort_quiet_a :
      assert (!aborted_q || ((u_detector.phase_q != PHASE_RECORD) && (walk_pending == '0) &&
                             !u_detector.u_walk.child_valid_w1 &&
                             ((u_detector.phase_q == PHASE_IDLE) || detector_sample_use_valid_s3)));
      record_walk_a :
      assert ((u_detector.phase_q != PHASE_RECORD) || (!walk_pending[0] &&
              ((32'(record_cycles_q) + $countones(
          walk_pending
      ) + 32'(u_detector.u_walk.child_valid_w1)) <= NODE_ENTRIES) &&
          ((record_cycles_q == '0) || u_detector.u_walk.child_valid_w1 || (walk_pending == '0))));
    end
  end

endmodule
