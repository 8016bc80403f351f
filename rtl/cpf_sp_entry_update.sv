module cpf_sp_entry_update
  import cpf_pkg::*;
#(
    parameter  int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT,
    parameter  int unsigned LEARN_PORTS  = 2,
    localparam int unsigned LANE_IDX_W   = (COMMIT_WIDTH > 1) ? $clog2(COMMIT_WIDTH) : 1
) (
    input logic [REG_W-1:0] sp_update_reg_index_s2,
    input logic [XLEN-1:0] sp_update_prediction_s2,
    input logic sp_update_confident_s2,
    input logic [LEARN_PORTS-1:0] sp_update_learn_s2,
    input logic [LEARN_PORTS-1:0][LANE_IDX_W-1:0] sp_update_learn_lane_s2,
    input logic [LEARN_PORTS-1:0][XLEN-1:0] sp_update_learn_value_s2,
    input logic [LEARN_PORTS-1:0] sp_update_learn_equal_s2,
    input logic [COMMIT_WIDTH-1:0][COMMIT_WIDTH-1:0] sp_update_lane_equal_s2,
    input cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2,
    output logic update_sp_change_s2,
    output logic [XLEN-1:0] update_sp_prediction_s2,
    output logic update_sp_confident_s2
);

  logic [COMMIT_WIDTH-1:0] lane_write_s2;

  // last learning port of this entry
  logic last_valid_s2;
  logic [LANE_IDX_W-1:0] last_lane_s2;
  logic [XLEN-1:0] reference_s2;
  logic reference_confident_s2;

  // writes from the last consumer on
  logic [COMMIT_WIDTH-1:0] tail_write_s2;
  logic tail_any_s2;
  logic tail_all_equal_s2;
  logic [XLEN-1:0] tail_last_value_s2;

  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      lane_write_s2[k] = ingest_all_lane_s2[k].valid && ingest_all_lane_s2[k].rd_write &&
          (ingest_all_lane_s2[k].rd == sp_update_reg_index_s2);
    end
  end

  // ports are in lane order, so the highest learning port is the last consumer
  always_comb begin
    last_valid_s2 = 1'b0;
    last_lane_s2 = '0;
    reference_s2 = sp_update_prediction_s2;
    reference_confident_s2 = sp_update_confident_s2;
    for (int p = 0; p < LEARN_PORTS; p++) begin
      if (sp_update_learn_s2[p]) begin
        last_valid_s2 = 1'b1;
        last_lane_s2 = sp_update_learn_lane_s2[p];
        reference_s2 = sp_update_learn_value_s2[p];
        reference_confident_s2 = sp_update_learn_equal_s2[p];
      end
    end
  end

  // any later write of another value clears confidence
  always_comb begin
    tail_any_s2 = 1'b0;
    tail_all_equal_s2 = 1'b1;
    tail_last_value_s2 = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      tail_write_s2[k] = lane_write_s2[k] && (!last_valid_s2 || (LANE_IDX_W'(k) >= last_lane_s2));
      if (tail_write_s2[k]) begin
        tail_any_s2 = 1'b1;
        tail_last_value_s2 = ingest_all_lane_s2[k].value;
      end
      for (int j = 0; j < k; j++) begin
        if (tail_write_s2[j] && tail_write_s2[k] && !sp_update_lane_equal_s2[j][k]) begin
          tail_all_equal_s2 = 1'b0;
        end
      end
    end
  end

  assign update_sp_prediction_s2 = reference_s2;
  assign update_sp_confident_s2 = reference_confident_s2 &&
      (!tail_any_s2 || (tail_all_equal_s2 && (tail_last_value_s2 == reference_s2)));
  assign update_sp_change_s2 = last_valid_s2 || tail_any_s2;

endmodule
