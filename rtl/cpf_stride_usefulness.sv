module cpf_stride_usefulness
  import cpf_pkg::*;
#(
    parameter int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic l1_usefulness_feedback_valid_s0,
    input cpf_feedback_t l1_usefulness_feedback_s0,
    input logic l2_usefulness_feedback_valid_s0,
    input cpf_feedback_t l2_usefulness_feedback_s0,
    input logic queue_usefulness_issued_valid_s12,
    input cpf_requester_e queue_usefulness_issued_requester_s12,
    input logic [LOAD_ID_W-1:0] queue_usefulness_issued_load_id_s12,
    input logic [LANES-1:0][LOAD_ID_W-1:0] table_usefulness_load_id_s3,
    output logic [LANES-1:0] usefulness_table_zero_s3,
    output logic [LANES-1:0][LOAD_PROBE_W-1:0] usefulness_table_probe_count_s3,
    input logic [LANES-1:0] generator_usefulness_probe_write_s4,
    input logic [LANES-1:0][LOAD_ID_W-1:0] generator_usefulness_load_id_s4,
    input logic [LANES-1:0][LOAD_PROBE_W-1:0] generator_usefulness_probe_count_s4
);

  localparam int unsigned FEEDBACK_PORTS = 2;
  localparam int unsigned SUM_W = LOAD_USE_W + 2;
  localparam logic [LOAD_USE_W-1:0] USE_RESET = LOAD_USE_W'(8);
  localparam logic [LOAD_USE_W-1:0] USE_MAX = '1;
  localparam logic signed [SUM_W-1:0] USE_CREDIT = SUM_W'(2);
  localparam logic signed [SUM_W-1:0] USE_COST = SUM_W'(1);

  logic [LOAD_ENTRIES-1:0][LOAD_USE_W-1:0] count_q;

  // feedback input registers
  logic [FEEDBACK_PORTS-1:0] feedback_valid_s0;
  cpf_feedback_t [FEEDBACK_PORTS-1:0] feedback_s0;
  logic [FEEDBACK_PORTS-1:0] used_valid_s1;
  logic [FEEDBACK_PORTS-1:0][LOAD_ID_W-1:0] used_load_id_s1;

  assign feedback_valid_s0 = {l2_usefulness_feedback_valid_s0, l1_usefulness_feedback_valid_s0};
  assign feedback_s0 = {l2_usefulness_feedback_s0, l1_usefulness_feedback_s0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_valid_s1 <= '0;
    end else begin
      for (int port = 0; port < FEEDBACK_PORTS; port++) begin
        used_valid_s1[port] <= feedback_valid_s0[port] &&
            (feedback_s0[port].kind == FEEDBACK_USED) && (feedback_s0[port].requester == REQ_STRIDE);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < FEEDBACK_PORTS; port++) begin
      if (feedback_valid_s0[port]) begin
        used_load_id_s1[port] <= feedback_s0[port].load_id[LOAD_ID_W-1:0];
      end
    end
  end

  // The issue report already comes registered from the queue, one cycle after the accept,
  // which is where the feedback stands after its input register. Both take one more register
  // here so that the counters change at the end of the cycle after that.
  logic [FEEDBACK_PORTS-1:0] credit_valid_s2;
  logic [FEEDBACK_PORTS-1:0][LOAD_ID_W-1:0] credit_load_id_s2;
  logic charge_valid_s2;
  logic [LOAD_ID_W-1:0] charge_load_id_s2;
  logic charge_valid_s1;

  assign charge_valid_s1 = queue_usefulness_issued_valid_s12 &&
      (queue_usefulness_issued_requester_s12 == REQ_STRIDE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_valid_s2 <= '0;
      charge_valid_s2 <= 1'b0;
    end else begin
      credit_valid_s2 <= used_valid_s1;
      charge_valid_s2 <= charge_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < FEEDBACK_PORTS; port++) begin
      if (used_valid_s1[port]) begin
        credit_load_id_s2[port] <= used_load_id_s1[port];
      end
    end
    if (charge_valid_s1) begin
      charge_load_id_s2 <= queue_usefulness_issued_load_id_s12;
    end
  end

  // counter update, all changes of a cycle summed and held to the counter's range
  logic [LOAD_ENTRIES-1:0] count_write;
  logic [LOAD_ENTRIES-1:0][LOAD_USE_W-1:0] count_next;

  always_comb begin
    for (int entry = 0; entry < LOAD_ENTRIES; entry++) begin
      logic signed [SUM_W-1:0] sum;
      logic charged;
      charged = charge_valid_s2 && (charge_load_id_s2 == LOAD_ID_W'(entry));
      count_write[entry] = charged;
      sum = $signed({2'b00, count_q[entry]});
      for (int port = 0; port < FEEDBACK_PORTS; port++) begin
        if (credit_valid_s2[port] && (credit_load_id_s2[port] == LOAD_ID_W'(entry))) begin
          count_write[entry] = 1'b1;
          sum = sum + USE_CREDIT;
        end
      end
      if (charged) begin
        sum = sum - USE_COST;
      end
      if (sum < 0) begin
        count_next[entry] = '0;
      end else if (sum > $signed({2'b00, USE_MAX})) begin
        count_next[entry] = USE_MAX;
      end else begin
        count_next[entry] = sum[LOAD_USE_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {LOAD_ENTRIES{USE_RESET}};
    end else begin
      for (int entry = 0; entry < LOAD_ENTRIES; entry++) begin
        if (count_write[entry]) begin
          count_q[entry] <= count_next[entry];
        end
      end
    end
  end

  // probe counts, written by the judgement in stage 4
  logic [LOAD_ENTRIES-1:0][LOAD_PROBE_W-1:0] probe_q;
  logic [LOAD_ENTRIES-1:0] probe_write;
  logic [LOAD_ENTRIES-1:0][LOAD_PROBE_W-1:0] probe_next;

  // a lane 1 write of the same entry already holds the lane 0 judgement, so it is taken last
  always_comb begin
    for (int entry = 0; entry < LOAD_ENTRIES; entry++) begin
      probe_write[entry] = 1'b0;
      probe_next[entry]  = probe_q[entry];
      for (int lane = 0; lane < LANES; lane++) begin
        if (generator_usefulness_probe_write_s4[lane] &&
            (generator_usefulness_load_id_s4[lane] == LOAD_ID_W'(entry))) begin
          probe_write[entry] = 1'b1;
          probe_next[entry]  = generator_usefulness_probe_count_s4[lane];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_q <= '0;
    end else begin
      for (int entry = 0; entry < LOAD_ENTRIES; entry++) begin
        if (probe_write[entry]) begin
          probe_q[entry] <= probe_next[entry];
        end
      end
    end
  end

  // s3 read of each lane's load
  // The probe count is read after this cycle's writes, because the trigger one stage ahead is
  // judged now and a trigger of the same load must see the count that it leaves.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      usefulness_table_zero_s3[lane] = (count_q[table_usefulness_load_id_s3[lane]] == '0);
      usefulness_table_probe_count_s3[lane] = probe_next[table_usefulness_load_id_s3[lane]];
    end
  end

endmodule
