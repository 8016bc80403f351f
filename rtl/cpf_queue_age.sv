module cpf_queue_age
  import cpf_pkg::*;
#(
    parameter int unsigned ENTRIES = QUEUE_ENTRIES,
    parameter int unsigned SELECTS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic queue_age_alloc_valid,
    input logic [ENTRIES-1:0] queue_age_alloc_onehot,
    input logic [SELECTS-1:0][ENTRIES-1:0] queue_age_request_mask,
    output logic [SELECTS-1:0][ENTRIES-1:0] age_queue_oldest_onehot
);

  // older_q[i][j] for i < j: entry i was allocated before entry j
  logic [ENTRIES-1:0][ENTRIES-1:0] older_q;
  logic [ENTRIES-1:0][ENTRIES-1:0] older;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (i < j) begin
          older[i][j] = older_q[i][j];
        end else if (i > j) begin
          older[i][j] = !older_q[j][i];
        end else begin
          older[i][j] = 1'b0;
        end
      end
    end
  end

  // a new entry is younger than every other
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else if (queue_age_alloc_valid) begin
      for (int i = 0; i < ENTRIES; i++) begin
        for (int j = i + 1; j < ENTRIES; j++) begin
          if (queue_age_alloc_onehot[j]) begin
            older_q[i][j] <= 1'b1;
          end else if (queue_age_alloc_onehot[i]) begin
            older_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // oldest of each request mask
  always_comb begin
    for (int s = 0; s < SELECTS; s++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        logic blocked;
        blocked = 1'b0;
        for (int j = 0; j < ENTRIES; j++) begin
          blocked = blocked | (queue_age_request_mask[s][j] & older[j][i]);
        end
        age_queue_oldest_onehot[s][i] = queue_age_request_mask[s][i] & !blocked;
      end
    end
  end

endmodule
