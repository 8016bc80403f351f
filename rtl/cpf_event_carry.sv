module cpf_event_carry
  import cpf_pkg::*;
#(
    parameter int unsigned PENDING_W = 8,
    parameter logic [NUM_EVENTS-1:0] USED = '1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_EVENTS-1:0][PENDING_W-1:0] unit_carry_count,
    output cpf_events_t carry_regs_events
);

  // codes the unit never reports get no counter, so their inputs are left unread
  logic unused_counts;
  logic [NUM_EVENTS-1:0] unused_code;

  for (genvar code = 0; code < NUM_EVENTS; code++) begin : g_code
    if (USED[code]) begin : g_used
      logic [  PENDING_W-1:0] count_q;
      logic [  PENDING_W-1:0] pending_q;
      logic [  PENDING_W-1:0] total;
      logic [EVENT_INC_W-1:0] emit;
      logic [EVENT_INC_W-1:0] event_q;

      // counts registered first, so the unit's own event logic ends at a flop
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
        end else begin
          count_q <= unit_carry_count[code];
        end
      end

      // report up to the counter increment, carry the rest
      assign total = pending_q + count_q;
      assign emit = (total > PENDING_W'({EVENT_INC_W{1'b1}})) ? {EVENT_INC_W{1'b1}} :
          total[EVENT_INC_W-1:0];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q <= '0;
          event_q   <= '0;
        end else begin
          pending_q <= total - PENDING_W'(emit);
          event_q   <= emit;
        end
      end

      assign carry_regs_events[code] = event_q;
      assign unused_code[code] = 1'b0;
    end else begin : g_unused
      assign carry_regs_events[code] = '0;
      assign unused_code[code] = ^unit_carry_count[code];
    end
  end

  assign unused_counts = ^unused_code;

endmodule
