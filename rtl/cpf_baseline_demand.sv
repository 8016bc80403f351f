module cpf_baseline_demand
  import cpf_pkg::*;
#(
    parameter int unsigned LANES = DEMAND_LANES
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] l1_demand_valid_s0,
    input cpf_demand_t [LANES-1:0] l1_demand_s0,

    output logic [LANES-1:0] demand_table_valid_s1,
    output logic [LANES-1:0] demand_table_miss_s1,
    output logic [LANES-1:0][CPC_W-1:0] demand_table_cpc_s1,
    output logic [LANES-1:0][VA_W-1:0] demand_table_addr_s1
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demand_table_valid_s1 <= '0;
    end else begin
      demand_table_valid_s1 <= l1_demand_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (l1_demand_valid_s0[lane]) begin
        demand_table_miss_s1[lane] <= (l1_demand_s0[lane].outcome != DEMAND_HIT);
        demand_table_cpc_s1[lane]  <= l1_demand_s0[lane].cpc;
        demand_table_addr_s1[lane] <= l1_demand_s0[lane].addr;
      end
    end
  end

endmodule
