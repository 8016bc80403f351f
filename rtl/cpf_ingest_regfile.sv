module cpf_ingest_regfile
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input cpf_lane_t [COMMIT_WIDTH-1:0] ingest_regfile_lane_s2,
    output logic [NUM_REGS-1:1][XLEN-1:0] ingest_sp_regfile_s2
);

  logic [NUM_REGS-1:1] write_enable_s2;
  logic [NUM_REGS-1:1][XLEN-1:0] write_value_s2;

  // last writer in lane order wins
  always_comb begin
    for (int r = 1; r < NUM_REGS; r++) begin
      write_enable_s2[r] = 1'b0;
      write_value_s2[r]  = '0;
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        if (ingest_regfile_lane_s2[k].valid && ingest_regfile_lane_s2[k].rd_write &&
            (ingest_regfile_lane_s2[k].rd == REG_W'(r))) begin
          write_enable_s2[r] = 1'b1;
          write_value_s2[r]  = ingest_regfile_lane_s2[k].value;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_sp_regfile_s2 <= '0;
    end else begin
      for (int r = 1; r < NUM_REGS; r++) begin
        if (write_enable_s2[r]) begin
          ingest_sp_regfile_s2[r] <= write_value_s2[r];
        end
      end
    end
  end

endmodule
