module cpf_queue_events
  import cpf_pkg::*;
#(
    parameter int unsigned ENTRIES = QUEUE_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic queue_events_insert_drop_s9,
    input cpf_event_e queue_events_insert_event_s9,
    input logic queue_events_insert_flushed_s9,
    input logic queue_events_check_drop_s10,
    input logic queue_events_check_late_s10,
    input logic queue_events_response_drop_s11,
    input cpf_event_e queue_events_response_event_s11,
    input logic queue_events_recheck_drop_s12,
    input logic queue_events_recheck_disabled_s12,
    input logic queue_events_issue_s12,
    input logic queue_events_issue_hop_s12,
    input logic queue_events_demanded_drop_s12,
    input logic queue_events_late_cancel_s12,
    input logic queue_events_cancel_s12,
    input logic [ENTRIES-1:0] queue_events_killed,
    output cpf_events_t events_regs_events
);

  localparam int unsigned FLUSH_COUNT_W = 6;
  localparam logic [EVENT_INC_W-1:0] EVENT_MAX = '1;

  cpf_events_t events_next;
  logic [FLUSH_COUNT_W-1:0] flushed_backlog_q;
  logic [FLUSH_COUNT_W-1:0] flushed_total;
  logic [FLUSH_COUNT_W-1:0] flushed_reported;

  always_comb begin
    events_next = '0;
    if (queue_events_insert_drop_s9) begin
      events_next[queue_events_insert_event_s9] = events_next[queue_events_insert_event_s9] + 1'b1;
    end
    if (queue_events_check_drop_s10 && !queue_events_check_late_s10) begin
      events_next[EV_DUP_FILTER] = events_next[EV_DUP_FILTER] + 1'b1;
    end
    events_next[EV_LATE] = EVENT_INC_W'(queue_events_check_drop_s10 && queue_events_check_late_s10) +
        EVENT_INC_W'(queue_events_demanded_drop_s12) + EVENT_INC_W'(queue_events_late_cancel_s12);
    if (queue_events_response_drop_s11) begin
      events_next[queue_events_response_event_s11] =
          events_next[queue_events_response_event_s11] + 1'b1;
    end
    if (queue_events_recheck_drop_s12) begin
      if (queue_events_recheck_disabled_s12) begin
        events_next[EV_DISABLED] = events_next[EV_DISABLED] + 1'b1;
      end else begin
        events_next[EV_WINDOW] = events_next[EV_WINDOW] + 1'b1;
      end
    end
    if (queue_events_issue_s12) begin
      events_next[EV_ISSUED] = EVENT_INC_W'(1);
      events_next[EV_HOP_ISSUED] = EVENT_INC_W'(queue_events_issue_hop_s12);
    end

    // kills of a presented entry are counted when the cancelled request is taken
    flushed_total = flushed_backlog_q + FLUSH_COUNT_W'($countones(queue_events_killed)) +
        FLUSH_COUNT_W'(queue_events_cancel_s12) + FLUSH_COUNT_W'(queue_events_insert_flushed_s9);
    flushed_reported = (flushed_total > FLUSH_COUNT_W'(EVENT_MAX)) ?
        FLUSH_COUNT_W'(EVENT_MAX) : flushed_total;
    events_next[EV_FLUSHED] = flushed_reported[EVENT_INC_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_backlog_q  <= '0;
      events_regs_events <= '0;
    end else begin
      flushed_backlog_q  <= flushed_total - flushed_reported;
      events_regs_events <= events_next;
    end
  end

endmodule
