module cpf_sp_entry_update
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT,
    parameter int unsigned LEARN_PORTS  = 2
) (
    input logic [COMMIT_WIDTH-1:0] sp_update_lane_write_s2,
    input logic [XLEN-1:0] sp_update_prediction_s2,
    input logic sp_update_confident_s2,
    input logic [LEARN_PORTS-1:0] sp_update_learn_s2,
    input logic [LEARN_PORTS-1:0][XLEN-1:0] sp_update_learn_value_s2,
    input logic [LEARN_PORTS-1:0] sp_update_learn_confident_s2,
    input logic [COMMIT_WIDTH-1:0][COMMIT_WIDTH-1:0] sp_update_lane_equal_s2,
    input cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2,
    output logic update_sp_change_s2,
    output logic [XLEN-1:0] update_sp_prediction_s2,
    output logic update_sp_confident_s2
);

  // writes of the register with no learning port
  logic write_any_s2;
  logic write_all_equal_s2;
  logic [XLEN-1:0] write_last_value_s2;
  logic kept_confident_s2;

  always_comb begin
    write_any_s2 = 1'b0;
    write_all_equal_s2 = 1'b1;
    write_last_value_s2 = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (sp_update_lane_write_s2[k]) begin
        write_any_s2 = 1'b1;
        write_last_value_s2 = ingest_all_lane_s2[k].value;
      end
      for (int j = 0; j < k; j++) begin
        if (sp_update_lane_write_s2[j] && sp_update_lane_write_s2[k] &&
            !sp_update_lane_equal_s2[j][k]) begin
          write_all_equal_s2 = 1'b0;
        end
      end
    end
    kept_confident_s2 = sp_update_confident_s2 &&
        (!write_any_s2 || (write_all_equal_s2 && (write_last_value_s2 == sp_update_prediction_s2)));
  end

  // ports are in lane order, so the highest learning port is the last consumer, and it has
  // already checked the writes from its own lane on
  always_comb begin
    update_sp_prediction_s2 = sp_update_prediction_s2;
    update_sp_confident_s2  = kept_confident_s2;
    for (int p = 0; p < LEARN_PORTS; p++) begin
      if (sp_update_learn_s2[p]) begin
        update_sp_prediction_s2 = sp_update_learn_value_s2[p];
        update_sp_confident_s2  = sp_update_learn_confident_s2[p];
      end
    end
  end

  assign update_sp_change_s2 = (|sp_update_learn_s2) || write_any_s2;

endmodule
