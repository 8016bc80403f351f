module cpf_formal_source_predictor
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [COMMIT_WIDTH-1:0] ingest_sp_insn_s1,
    input cpf_sp_consumer_t [COMMIT_WIDTH-1:0] ingest_sp_consumer_s1,
    input cpf_lane_t [COMMIT_WIDTH-1:0] ingest_all_lane_s2,
    input cpf_control_t ingest_all_control_s2,
    input logic [NUM_REGS-1:1][XLEN-1:0] ingest_sp_regfile_s2,
    input cpf_sp_key_t detector_sp_lookup_key_s3,
    input logic detector_sp_alloc_valid_s4
);

  logic [SP_IDX_W-1:0] sp_detector_alloc_index_s4;
  cpf_sp_key_t detector_sp_alloc_key_s4;

  // the detector presents the allocation key a cycle ahead
  always_ff @(posedge clk) begin
    detector_sp_alloc_key_s4 <= detector_sp_lookup_key_s3;
  end
  logic [SP_ENTRIES-1:0] sp_executor_confident_s3;
  cpf_sp_consumer_t [SP_ENTRIES-1:0] sp_executor_owner_s3;
  logic [SP_ENTRIES-1:0][XLEN-1:0] sp_executor_prediction_s3;

  cpf_source_predictor #(
      .COMMIT_WIDTH(COMMIT_WIDTH)
  ) u_sp (
      .clk(clk),
      .rst_n(rst_n),
      .ingest_sp_insn_s1(ingest_sp_insn_s1),
      .ingest_sp_consumer_s1(ingest_sp_consumer_s1),
      .ingest_all_lane_s2(ingest_all_lane_s2),
      .ingest_all_control_s2(ingest_all_control_s2),
      .ingest_sp_regfile_s2(ingest_sp_regfile_s2),
      .detector_sp_lookup_key_s3(detector_sp_lookup_key_s3),
      .detector_sp_alloc_valid_s4(detector_sp_alloc_valid_s4),
      .detector_sp_alloc_key_s4(detector_sp_alloc_key_s4),
      .sp_detector_alloc_index_s4(sp_detector_alloc_index_s4),
      .sp_executor_confident_s3(sp_executor_confident_s3),
      .sp_executor_owner_s3(sp_executor_owner_s3),
      .sp_executor_prediction_s3(sp_executor_prediction_s3)
  );

  logic [SP_ENTRIES-1:0] valid;
  cpf_sp_key_t [SP_ENTRIES-1:0] key;
  logic [SP_ENTRIES-1:0][SP_ENTRIES-1:0] older;
  logic [SP_ENTRIES-1:0] holds_key;
  logic alloc_new;
  logic alloc_new_q;
  logic [SP_IDX_W-1:0] alloc_index_q;
  cpf_sp_key_t alloc_key_q;
  logic alloc_dropped_q;
  logic invalidate_q;
  logic [CTX_W-1:0] invalidate_ctx_q;

  assign valid = u_sp.valid_q;
  assign key = u_sp.key_q;
  assign older = u_sp.older_q;

  always_comb begin
    for (int entry = 0; entry < SP_ENTRIES; entry++) begin
      holds_key[entry] = valid[entry] && (key[entry] == detector_sp_alloc_key_s4);
    end
  end

  assign alloc_new = detector_sp_alloc_valid_s4 && (holds_key == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_new_q <= 1'b0;
      invalidate_q <= 1'b0;
    end else begin
      alloc_new_q <= alloc_new;
      invalidate_q <= ingest_all_control_s2.invalidate;
    end
  end

  always_ff @(posedge clk) begin
    alloc_index_q <= sp_detector_alloc_index_s4;
    alloc_key_q <= detector_sp_alloc_key_s4;
    alloc_dropped_q <= ingest_all_control_s2.invalidate &&
        (ingest_all_control_s2.invalidate_ctx == detector_sp_alloc_key_s4.ctx);
    invalidate_ctx_q <= ingest_all_control_s2.invalidate_ctx;
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
  end

  // allocation
  always_comb begin
    if (rst_n) begin
      alloc_finds_key_a :
      assert (!(detector_sp_alloc_valid_s4 && holds_key != '0) ||
              holds_key[sp_detector_alloc_index_s4]);
      alloc_takes_invalid_a :
      assert (!(alloc_new && valid != '1) || !valid[sp_detector_alloc_index_s4]);
      alloc_takes_oldest_a :
      assert (!(alloc_new && valid == '1) ||
              (older[sp_detector_alloc_index_s4] | (SP_ENTRIES'(1) << sp_detector_alloc_index_s4))
              == '1);
      alloc_loaded_a :
      assert (!alloc_new_q || alloc_dropped_q ||
              (valid[alloc_index_q] && key[alloc_index_q] == alloc_key_q));
      alloc_newest_a :
      assert (!alloc_new_q || older[alloc_index_q] == '0);
    end
  end

  // entries as the executor reads them
  for (genvar entry = 0; entry < SP_ENTRIES; entry++) begin : g_read
    always_comb begin
      if (rst_n) begin
        confident_valid_a :
        assert (!sp_executor_confident_s3[entry] || valid[entry]);
        confident_owner_a :
        assert (!sp_executor_confident_s3[entry] ||
                (key[entry].cpc == sp_executor_owner_s3[entry].cpc &&
                 key[entry].pctag == sp_executor_owner_s3[entry].pctag &&
                 key[entry].ctx == sp_executor_owner_s3[entry].ctx));
      end
    end
  end

  // entries
  for (genvar entry = 0; entry < SP_ENTRIES; entry++) begin : g_entry
    always_comb begin
      if (rst_n) begin
        invalidated_a :
        assert (!invalidate_q || !valid[entry] || key[entry].ctx != invalidate_ctx_q);
        older_irreflexive_a : assert (!older[entry][entry]);
      end
    end

    for (genvar other = 0; other < SP_ENTRIES; other++) begin : g_other
      if (other > entry) begin : g_pair
        always_comb begin
          if (rst_n) begin
            keys_distinct_a :
            assert (!(valid[entry] && valid[other]) || key[entry] != key[other]);
            older_total_a : assert (older[entry][other] != older[other][entry]);
          end
        end
      end

      if (other != entry) begin : g_chain
        for (genvar third = 0; third < SP_ENTRIES; third++) begin : g_third
          if (third != entry && third != other) begin : g_order
            always_comb begin
              if (rst_n) begin
                older_transitive_a :
                assert (!(older[entry][other] && older[other][third]) || older[entry][third]);
              end
            end
          end
        end
      end
    end
  end

endmodule
