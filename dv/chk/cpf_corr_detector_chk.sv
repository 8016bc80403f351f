module cpf_corr_detector_chk
  import cpf_pkg::*;
#(
    parameter  int unsigned COMMIT_WIDTH  = COMMIT_WIDTH_DEFAULT,
    parameter  int unsigned NODE_ENTRIES  = NODE_ENTRIES_DEFAULT,
    localparam int unsigned FIFO_COUNT_W  = $clog2(DETECT_FIFO_DEPTH + 1),
    localparam int unsigned DRAIN_COUNT_W = $clog2(DETECT_WIDTH + 1),
    localparam int unsigned NODE_COUNT_W  = $clog2(NODE_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] phase,
    input logic fifo_flush,
    input logic [FIFO_COUNT_W-1:0] fifo_count,
    input logic [COMMIT_WIDTH-1:0] fifo_push,
    input logic [DRAIN_COUNT_W-1:0] fifo_pop,
    input logic [NODE_COUNT_W-1:0] node_count,
    input logic [DETECT_WIDTH-1:0] node_made,
    input logic [NODE_ENTRIES-1:0] node_valid,
    input logic [NUM_REGS-1:0] map_valid,
    input logic [NUM_REGS-1:0][NODE_IDX_W-1:0] map_node,
    input logic tree_open,
    input logic tree_kill,
    input logic tree_recorded,
    input logic edge_valid,
    input logic sp_alloc_valid,
    input logic [NODE_ENTRIES-1:0] walk_pending,
    input logic walk_child_valid
);

  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_RECORD = 2'd3;

  logic aborted_q;
  logic [NODE_COUNT_W:0] record_cycles_q;

  // abort until the next open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
    end else if (tree_kill) begin
      aborted_q <= 1'b1;
    end else if (tree_open) begin
      aborted_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_cycles_q <= '0;
    end else if (phase == PHASE_RECORD) begin
      record_cycles_q <= record_cycles_q + 1'b1;
    end else begin
      record_cycles_q <= '0;
    end
  end

  // fifo
  fifo_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_count <= FIFO_COUNT_W'(DETECT_FIFO_DEPTH));

  fifo_push_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_flush |-> (($countones(
      fifo_push
  ) + 32'(fifo_count)) <= DETECT_FIFO_DEPTH));

  fifo_pop_present_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (FIFO_COUNT_W + 1)'(fifo_pop) <= (FIFO_COUNT_W + 1)'(fifo_count));

  // node table
  node_count_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) node_count <= NODE_COUNT_W'(NODE_ENTRIES));

  node_insert_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) ($countones(
      node_made
  ) + 32'(node_count)) <= NODE_ENTRIES);

  for (genvar r = 0; r < NUM_REGS; r++) begin : g_map
    map_points_to_node_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        map_valid[r] |-> ((32'(map_node[r]) < NODE_ENTRIES) && node_valid[map_node[r]]));
  end

  map_x0_never_a :
  assert property (@(posedge clk) disable iff (!rst_n) !map_valid[0]);

  // tree outcome
  open_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) tree_open |-> $past(phase == PHASE_IDLE));

  no_record_after_abort_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      aborted_q |-> (!edge_valid && !tree_recorded && !sp_alloc_valid));

  one_outcome_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(tree_kill && tree_recorded));

  // edges
  edge_in_record_a :
  assert property (@(posedge clk) disable iff (!rst_n) edge_valid |-> (phase == PHASE_RECORD));

  sp_alloc_with_edge_a :
  assert property (@(posedge clk) disable iff (!rst_n) sp_alloc_valid |-> edge_valid);

  record_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_cycles_q <= (NODE_COUNT_W + 1)'(NODE_ENTRIES + 1));

  // the walk takes one pending node a cycle, and an aborted tree walks nothing
  record_walk_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase == PHASE_RECORD |-> !walk_pending[0] &&
      (32'(record_cycles_q) + $countones(
      walk_pending
  ) + 32'(walk_child_valid)) <= NODE_ENTRIES &&
      (record_cycles_q == '0 || walk_child_valid || walk_pending == '0));

  abort_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      aborted_q |-> phase != PHASE_RECORD && walk_pending == '0 && !walk_child_valid &&
      (phase == PHASE_IDLE || tree_open));

endmodule

bind cpf_corr_detector cpf_corr_detector_chk #(
    .COMMIT_WIDTH(COMMIT_WIDTH),
    .NODE_ENTRIES(NODE_ENTRIES)
) u_corr_detector_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase_q),
    .fifo_flush(fifo_flush),
    .fifo_count(fifo_count),
    .fifo_push(write_accept_s3),
    .fifo_pop(fifo_build_count),
    .node_count(u_build.node_count_q),
    .node_made(u_build.made_d2),
    .node_valid(u_build.node_valid_q),
    .map_valid(u_build.map_valid_q),
    .map_node(u_build.map_node_q),
    .tree_open(detector_sample_use_valid_s3),
    .tree_kill(tree_kill),
    .tree_recorded(tree_recorded),
    .edge_valid(detector_table_edge_valid_s4),
    .sp_alloc_valid(detector_sp_alloc_valid_s4),
    .walk_pending(u_walk.pending_q),
    .walk_child_valid(u_walk.child_valid_w1)
);

module cpf_detector_fifo_chk #(
    parameter  int unsigned DEPTH        = 64,
    parameter  int unsigned WRITE_WIDTH  = 8,
    parameter  int unsigned READ_WIDTH   = 4,
    parameter  int unsigned RECORD_W     = 8,
    localparam int unsigned COUNT_W      = $clog2(DEPTH + 1),
    localparam int unsigned READ_COUNT_W = $clog2(READ_WIDTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [WRITE_WIDTH-1:0] push_offer,
    input logic [WRITE_WIDTH-1:0][RECORD_W-1:0] push_entry,
    input logic [WRITE_WIDTH-1:0] push_accept,
    input logic [READ_COUNT_W-1:0] pop_count,
    input logic [READ_COUNT_W-1:0] ready_count,
    input logic [READ_WIDTH-1:0][RECORD_W-1:0] head_entry,
    input logic [COUNT_W-1:0] count
);

  // reference queue, pushes in lane order
  logic [RECORD_W-1:0] expected[$];
  int offered;
  int space;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || flush) begin
      expected.delete();
    end else begin
      for (int k = 0; k < int'(pop_count); k++) begin
        if (expected.size() != 0) begin
          void'(expected.pop_front());
        end
      end
      for (int lane = 0; lane < WRITE_WIDTH; lane++) begin
        if (push_accept[lane]) begin
          expected.push_back(push_entry[lane]);
        end
      end
    end
  end

  assign offered = $countones(push_offer);
  assign space = int'(DEPTH) - int'(count);

  detector_fifo_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == expected.size());

  for (genvar k = 0; k < READ_WIDTH; k++) begin : g_head
    detector_fifo_order_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(ready_count) > k |-> expected.size() > k && head_entry[k] == expected[k]);
  end

  detector_fifo_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(ready_count) == ((int'(count) < READ_WIDTH) ? int'(count) : READ_WIDTH));
  detector_fifo_accept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(push_accept) == ((offered < space) ? offered : space));
  detector_fifo_accept_offer_a :
  assert property (@(posedge clk) disable iff (!rst_n) (push_accept & ~push_offer) == '0);
  detector_fifo_flush_a :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == '0);

endmodule

bind cpf_detector_fifo cpf_detector_fifo_chk #(
    .DEPTH(DEPTH),
    .WRITE_WIDTH(WRITE_WIDTH),
    .READ_WIDTH(READ_WIDTH),
    .RECORD_W($bits(entry_t))
) u_detector_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .push_offer(push_offer),
    .push_entry(push_entry),
    .push_accept(push_accept),
    .pop_count(pop_count),
    .ready_count(ready_count),
    .head_entry(head_entry),
    .count(count)
);
