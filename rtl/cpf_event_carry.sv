module cpf_event_carry
  import cpf_pkg::*;
#(
    parameter int unsigned PENDING_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_EVENTS-1:0][PENDING_W-1:0] unit_carry_count,
    output cpf_events_t carry_regs_events
);

  logic [NUM_EVENTS-1:0][PENDING_W-1:0] count_q;
  logic [NUM_EVENTS-1:0][PENDING_W-1:0] pending_q;
  logic [NUM_EVENTS-1:0][PENDING_W-1:0] total;
  cpf_events_t emit;
  cpf_events_t events_q;

  // counts registered first, so the unit's own event logic ends at a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= unit_carry_count;
    end
  end

  // report up to the counter increment, carry the rest
  always_comb begin
    for (int code = 0; code < NUM_EVENTS; code++) begin
      total[code] = pending_q[code] + count_q[code];
      emit[code] = (total[code] > PENDING_W'({EVENT_INC_W{1'b1}})) ? {EVENT_INC_W{1'b1}} :
          total[code][EVENT_INC_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      events_q  <= '0;
    end else begin
      for (int code = 0; code < NUM_EVENTS; code++) begin
        pending_q[code] <= total[code] - PENDING_W'(emit[code]);
      end
      events_q <= emit;
    end
  end

  assign carry_regs_events = events_q;

endmodule
