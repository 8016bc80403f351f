module cpf_arbiter_shadow_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic arbiter_shadow_insert_valid_s8,
    input logic [$clog2(SHADOW_ENTRIES)-1:0] pointer_q,
    input logic [SHADOW_ENTRIES-1:0] valid_q,
    input logic [SHADOW_ENTRIES-1:0][1:0] lane_match_s1,
    input logic [1:0] demand_miss_s1,
    input logic [SHADOW_ENTRIES-1:0] use_match_s2
);

  localparam int unsigned LIFE_MISSES = 513;
  localparam int unsigned FILL_CYCLES = 16;
  localparam int unsigned SINCE_W = 11;

  // cycles and demand misses since each entry's insert
  logic [SHADOW_ENTRIES-1:0][SINCE_W-1:0] cycles_q;
  logic [SHADOW_ENTRIES-1:0][SINCE_W-1:0] misses_q;
  logic [1:0] miss_step;

  assign miss_step = 2'(demand_miss_s1[0]) + 2'(demand_miss_s1[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= '0;
      misses_q <= '0;
    end else begin
      for (int i = 0; i < SHADOW_ENTRIES; i++) begin
        if (arbiter_shadow_insert_valid_s8 && (pointer_q == $clog2(SHADOW_ENTRIES)'(i))) begin
          cycles_q[i] <= SINCE_W'(1);
          misses_q[i] <= '0;
        end else begin
          if (!(&cycles_q[i])) begin
            cycles_q[i] <= cycles_q[i] + 1'b1;
          end
          if (misses_q[i] < SINCE_W'(1000)) begin
            misses_q[i] <= misses_q[i] + SINCE_W'(miss_step);
          end
        end
      end
    end
  end

  for (genvar i = 0; i < SHADOW_ENTRIES; i++) begin : g_entry
    // an entry expires within its life
    assert property (@(posedge clk) disable iff (!rst_n)
                     valid_q[i] |-> (misses_q[i] <= SINCE_W'(LIFE_MISSES)));

    // a use needs a missing lane on an entry older than the fill time
    assert property (@(posedge clk) disable iff (!rst_n) use_match_s2[i] |-> $past(
        valid_q[i] && (cycles_q[i] > SINCE_W'(FILL_CYCLES)) &&
                         ((lane_match_s1[i] & demand_miss_s1) != '0)
    ));
  end

endmodule

bind cpf_arbiter_shadow cpf_arbiter_shadow_chk u_arbiter_shadow_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arbiter_shadow_insert_valid_s8(arbiter_shadow_insert_valid_s8),
    .pointer_q(pointer_q),
    .valid_q(valid_q),
    .lane_match_s1(lane_match_s1),
    .demand_miss_s1(demand_miss_s1),
    .use_match_s2(use_match_s2)
);
