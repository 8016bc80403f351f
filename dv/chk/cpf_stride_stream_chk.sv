module cpf_stride_stream_chk
  import cpf_pkg::*;
#(
    parameter int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic l1_stride_feedback_valid_s0,
    input cpf_feedback_t l1_stride_feedback_s0,
    input logic l2_stride_feedback_valid_s0,
    input cpf_feedback_t l2_stride_feedback_s0,
    input logic queue_stride_issued_valid_s12,
    input cpf_requester_e queue_stride_issued_requester_s12,
    input logic [LOAD_ID_W-1:0] queue_stride_issued_load_id_s12,
    input logic [LOAD_ENTRIES-1:0][LOAD_USE_W-1:0] usefulness_count,
    input logic [LANES-1:0][LOAD_ID_W-1:0] table_usefulness_load_id_s3,
    input logic [LANES-1:0] usefulness_table_zero_s3,
    input logic [LANES-1:0] trigger_issue_valid,
    input logic [LANES-1:0] trigger_issue_zero,
    input logic [LANES-1:0][CPC_W-1:0] trigger_issue_cpc,
    input logic [LANES-1:0][LOAD_PROBE_W-1:0] trigger_issue_probe_count,
    input logic [LANES-1:0] trigger_issue_push_valid,
    input logic trigger_issue_stale,
    input logic [LOAD_ENTRIES-1:0][LOAD_PROBE_W-1:0] probe_count,
    input logic [EVENT_INC_W-1:0] silenced_events
);

  localparam int unsigned CHANGE_W = 8;
  localparam int unsigned USE_RESET = 8;
  localparam int unsigned USE_LIMIT = 63;
  localparam int unsigned USE_CREDIT = 2;
  localparam int unsigned USE_COST = 1;
  localparam int unsigned PROBE_LAST = 63;

  // expected counters from the ports
  logic [1:0] credit_valid_q;
  logic [1:0][LOAD_ID_W-1:0] credit_load_id_q;
  logic [LOAD_ENTRIES-1:0][CHANGE_W-1:0] change_q;
  int unsigned expected_q[LOAD_ENTRIES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_valid_q <= '0;
      credit_load_id_q <= '0;
      change_q <= '0;
      for (int entry = 0; entry < LOAD_ENTRIES; entry++) begin
        expected_q[entry] <= USE_RESET;
      end
    end else begin
      credit_valid_q[0] <= l1_stride_feedback_valid_s0 &&
          (l1_stride_feedback_s0.kind == FEEDBACK_USED) &&
          (l1_stride_feedback_s0.requester == REQ_STRIDE);
      credit_valid_q[1] <= l2_stride_feedback_valid_s0 &&
          (l2_stride_feedback_s0.kind == FEEDBACK_USED) &&
          (l2_stride_feedback_s0.requester == REQ_STRIDE);
      credit_load_id_q[0] <= l1_stride_feedback_s0.load_id[LOAD_ID_W-1:0];
      credit_load_id_q[1] <= l2_stride_feedback_s0.load_id[LOAD_ID_W-1:0];
      for (int entry = 0; entry < LOAD_ENTRIES; entry++) begin
        int change;
        int sum;
        change = 0;
        for (int port = 0; port < 2; port++) begin
          if (credit_valid_q[port] && (int'(credit_load_id_q[port]) == entry)) begin
            change += USE_CREDIT;
          end
        end
        if (queue_stride_issued_valid_s12 && (queue_stride_issued_requester_s12 == REQ_STRIDE) &&
            (int'(queue_stride_issued_load_id_s12) == entry)) begin
          change -= USE_COST;
        end
        change_q[entry] <= CHANGE_W'(change);
        sum = int'(expected_q[entry]) + int'($signed(change_q[entry]));
        expected_q[entry] <= (sum < 0) ? 0 : ((sum > USE_LIMIT) ? USE_LIMIT : sum);
      end
    end
  end

  for (genvar entry = 0; entry < LOAD_ENTRIES; entry++) begin : g_entry
    usefulness_count_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     int'(usefulness_count[entry]) == expected_q[entry])
    else
      $error(
          "load %0d usefulness %0d, expected %0d", entry, usefulness_count[entry], expected_q[entry]
      );

    // a counter held at a bound never wraps to the other one
    usefulness_held_high_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (usefulness_count[entry] == LOAD_USE_W'(USE_LIMIT)) |=>
                     (usefulness_count[entry] >= LOAD_USE_W'(USE_LIMIT - USE_COST)))
    else $error("load %0d usefulness left its upper bound by more than one issue", entry);

    usefulness_held_low_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (usefulness_count[entry] == '0) |=>
                     (usefulness_count[entry] <= LOAD_USE_W'(2 * USE_CREDIT)))
    else $error("load %0d usefulness left zero by more than two used lines", entry);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_read
    usefulness_read_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     usefulness_table_zero_s3[lane] ==
                     (expected_q[table_usefulness_load_id_s3[lane]] == 0))
    else $error("lane %0d read the wrong usefulness of its load", lane);
  end

  // probe counts, one per load, judged lane 0 first
  int unsigned probe_expected_q[LOAD_ENTRIES];
  int unsigned probe_next[LOAD_ENTRIES];
  int unsigned silenced_expected;
  logic [LANES-1:0] probe_pushed;

  always_comb begin
    probe_next = probe_expected_q;
    silenced_expected = 0;
    probe_pushed = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned load;
      load = int'(trigger_issue_cpc[lane][LOAD_ID_W-1:0]);
      if (trigger_issue_valid[lane] && trigger_issue_zero[lane] && !trigger_issue_stale) begin
        if (probe_next[load] == PROBE_LAST) begin
          probe_next[load]   = 0;
          probe_pushed[lane] = 1'b1;
        end else begin
          probe_next[load]++;
          silenced_expected++;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < LOAD_ENTRIES; entry++) begin
        probe_expected_q[entry] <= 0;
      end
    end else begin
      probe_expected_q <= probe_next;
    end
  end

  for (genvar entry = 0; entry < LOAD_ENTRIES; entry++) begin : g_probe
    probe_count_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     int'(probe_count[entry]) == probe_expected_q[entry])
    else
      $error(
          "load %0d probe count %0d, expected %0d",
          entry,
          probe_count[entry],
          probe_expected_q[entry]
      );
  end

  // a trigger carries its load's count as the judgements before its own left it
  for (genvar lane = 0; lane < LANES; lane++) begin : g_probe_read
    probe_read_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     trigger_issue_valid[lane] |->
                     (int'(trigger_issue_probe_count[lane]) ==
                      probe_expected_q[trigger_issue_cpc[lane][LOAD_ID_W-1:0]]))
    else
      $error(
          "lane %0d carries probe count %0d of load %0d, expected %0d",
          lane,
          trigger_issue_probe_count[lane],
          trigger_issue_cpc[lane][LOAD_ID_W-1:0],
          probe_expected_q[trigger_issue_cpc[lane][LOAD_ID_W-1:0]]
      );
  end

  silenced_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(silenced_events) == silenced_expected)
  else $error("%0d loads silenced, expected %0d", silenced_events, silenced_expected);

  probe_pushed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (probe_pushed & ~trigger_issue_push_valid) == '0)
  else $error("a probe of a silenced load was held back from its lane buffer");

  // only stride requests carry a load
  issued_load_id_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_stride_issued_valid_s12 &&
                   (queue_stride_issued_requester_s12 != REQ_STRIDE) |->
                   (queue_stride_issued_load_id_s12 == '0))
  else
    $error(
        "issued request of requester %0d carries load %0d",
        queue_stride_issued_requester_s12,
        queue_stride_issued_load_id_s12
    );

endmodule

module cpf_request_load_id_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic queue_l1_req_valid_s12,
    input logic queue_l1_req_cancel_s12,
    input cpf_request_t queue_l1_req_s12,
    input logic [CT_IDX_W-1:0] issue_root_index
);

  // a stride request carries its load in the low bits, a correlation request its root entry
  logic request_corr;

  assign request_corr = cpf_requester_engine(queue_l1_req_s12.requester) == ENGINE_CORR;

  request_load_id_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_l1_req_valid_s12 && !request_corr |->
                   (queue_l1_req_s12.requester == REQ_STRIDE) ?
                   (queue_l1_req_s12.load_id[REQUEST_ID_W-1:LOAD_ID_W] == '0) :
                   (queue_l1_req_s12.load_id == '0))
  else
    $error(
        "request of requester %0d carries load %0d",
        queue_l1_req_s12.requester,
        queue_l1_req_s12.load_id
    );

  request_root_index_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_l1_req_valid_s12 && !queue_l1_req_cancel_s12 && request_corr |->
                   (queue_l1_req_s12.load_id == REQUEST_ID_W'(issue_root_index)))
  else
    $error(
        "correlation request carries load ID %0d for root entry %0d",
        queue_l1_req_s12.load_id,
        issue_root_index
    );

endmodule

bind cpf_stride_stream cpf_stride_stream_chk #(
    .LANES(LANES)
) u_stride_stream_chk (
    .clk(clk),
    .rst_n(rst_n),
    .l1_stride_feedback_valid_s0(l1_stride_feedback_valid_s0),
    .l1_stride_feedback_s0(l1_stride_feedback_s0),
    .l2_stride_feedback_valid_s0(l2_stride_feedback_valid_s0),
    .l2_stride_feedback_s0(l2_stride_feedback_s0),
    .queue_stride_issued_valid_s12(queue_stride_issued_valid_s12),
    .queue_stride_issued_requester_s12(queue_stride_issued_requester_s12),
    .queue_stride_issued_load_id_s12(queue_stride_issued_load_id_s12),
    .usefulness_count(u_usefulness.count_q),
    .table_usefulness_load_id_s3(table_usefulness_load_id_s3),
    .usefulness_table_zero_s3(usefulness_table_zero_s3),
    .trigger_issue_valid(stride_generator_valid_s4),
    .trigger_issue_zero(stride_generator_zero_s4),
    .trigger_issue_cpc(stride_generator_cpc_s4),
    .trigger_issue_probe_count(stride_generator_probe_count_s4),
    .trigger_issue_push_valid(u_stride_generator.u_issue.push_valid),
    .trigger_issue_stale(u_stride_generator.u_issue.trigger_stale),
    .probe_count(u_usefulness.probe_q),
    .silenced_events(part_events[0][EV_LOAD_SILENCED])
);

bind cpf_queue_port cpf_request_load_id_chk u_request_load_id_chk (
    .clk(clk),
    .rst_n(rst_n),
    .queue_l1_req_valid_s12(queue_l1_req_valid_s12),
    .queue_l1_req_cancel_s12(queue_l1_req_cancel_s12),
    .queue_l1_req_s12(queue_l1_req_s12),
    .issue_root_index(issue_entry.root_index)
);
