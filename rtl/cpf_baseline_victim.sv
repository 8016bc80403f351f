module cpf_baseline_victim
  import cpf_pkg::*;
#(
    parameter  int unsigned ENTRIES = 16,
    parameter  int unsigned LANES   = DEMAND_LANES,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic [ENTRIES-1:0] table_victim_valid,
    input logic [LANES-1:0] table_victim_hit_s2,
    input logic [LANES-1:0][IDX_W-1:0] table_victim_index_s2,
    input logic table_victim_allocate_s2,

    output logic [IDX_W-1:0] victim_table_index_s2,
    output logic victim_table_free_s2
);

  logic [IDX_W-1:0] pointer_q;

  // first free entry, else the round-robin pointer stepped past the entries hit
  always_comb begin
    logic found;
    found = 1'b0;
    victim_table_free_s2 = 1'b0;
    victim_table_index_s2 = pointer_q;
    for (int step = 0; step <= LANES; step++) begin
      logic [IDX_W-1:0] candidate;
      logic taken;
      candidate = pointer_q + IDX_W'(step);
      taken = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (table_victim_hit_s2[lane] && (table_victim_index_s2[lane] == candidate)) begin
          taken = 1'b1;
        end
      end
      if (!found && !taken) begin
        found = 1'b1;
        victim_table_index_s2 = candidate;
      end
    end
    if (!(&table_victim_valid)) begin
      victim_table_free_s2  = 1'b1;
      victim_table_index_s2 = IDX_W'(cpf_lowest_index(PICK_W'(~table_victim_valid)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (table_victim_allocate_s2 && !victim_table_free_s2) begin
      pointer_q <= victim_table_index_s2 + 1'b1;
    end
  end

endmodule
