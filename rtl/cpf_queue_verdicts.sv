module cpf_queue_verdicts
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // the entries of the five lanes are read only in part
    /* verilator lint_off UNUSEDSIGNAL */
    input logic queue_verdicts_issue_s12,
    input logic queue_verdicts_late_accept_s12,
    input cpf_queue_entry_t queue_verdicts_issue_entry_s12,
    input cpf_queue_entry_t queue_verdicts_response_entry_s11,
    input logic queue_verdicts_response_fault_s11,
    input logic queue_verdicts_response_window_s11,
    input logic queue_verdicts_response_probation_s11,
    input logic queue_verdicts_probe_late_s10,
    input cpf_queue_entry_t queue_verdicts_probe_entry_s10,
    input logic queue_verdicts_demanded_drop_s12,
    input cpf_queue_entry_t queue_verdicts_demanded_entry_s12,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic queue_verdicts_insert_decrement_s9,
    input logic [CT_IDX_W-1:0] queue_verdicts_insert_index_s9,
    output logic verdicts_queue_response_report_s11,
    output logic verdicts_queue_overflow,
    output logic queue_table_verdict_valid_s12,
    output cpf_verdict_t queue_table_verdict_s12,
    output logic queue_table_late_valid_s12,
    output cpf_late_verdict_t queue_table_late_s12
);

  localparam int unsigned LANES = 5;
  localparam int unsigned LANE_ISSUE = 0;
  localparam int unsigned LANE_RESPONSE = 1;
  localparam int unsigned LANE_PROBE = 2;
  localparam int unsigned LANE_DEMANDED = 3;
  localparam int unsigned LANE_INSERT = 4;

  // what one candidate reports to the correlation table when it leaves
  typedef enum logic [2:0] {
    REPORT_INCREMENT         = 3'd0,
    REPORT_INCREMENT_ON_TIME = 3'd1,
    REPORT_ON_TIME           = 3'd2,
    REPORT_DECREMENT         = 3'd3,
    REPORT_RESTORE           = 3'd4,
    REPORT_LATE              = 3'd5
  } report_e;

  typedef struct packed {
    report_e kind;
    logic [CT_IDX_W-1:0] index;
  } report_t;

  // views of the lane entries, each read only in part
  /* verilator lint_off UNUSEDSIGNAL */
  cpf_queue_entry_t issue_entry;
  cpf_queue_entry_t response_entry;
  cpf_queue_entry_t check_entry;
  cpf_queue_entry_t drop_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign issue_entry = queue_verdicts_issue_entry_s12;
  assign response_entry = queue_verdicts_response_entry_s11;
  assign check_entry = queue_verdicts_probe_entry_s10;
  assign drop_entry = queue_verdicts_demanded_entry_s12;

  // Each candidate reports at most once, when it leaves, so one fifo carries both the confidence
  // and the late verdict of the report.
  logic [LANES-1:0] report_valid;
  report_t [LANES-1:0] report;
  logic report_out_valid;
  report_t report_out;

  always_comb begin
    report_valid[LANE_ISSUE] = (queue_verdicts_issue_s12 &&
        (issue_entry.root_valid || issue_entry.late_report)) ||
        (queue_verdicts_late_accept_s12 && issue_entry.late_report);
    if (queue_verdicts_late_accept_s12) begin
      report[LANE_ISSUE].kind = REPORT_LATE;
    end else if (!issue_entry.late_report) begin
      report[LANE_ISSUE].kind = REPORT_INCREMENT;
    end else if (issue_entry.root_valid) begin
      report[LANE_ISSUE].kind = REPORT_INCREMENT_ON_TIME;
    end else begin
      report[LANE_ISSUE].kind = REPORT_ON_TIME;
    end
    report[LANE_ISSUE].index = issue_entry.root_index;
    // a friendly chain's dtlb fault sends no verdict, because gather indices often lead to
    // unmapped pages next to good ones
    report_valid[LANE_RESPONSE] = response_entry.root_valid &&
        ((queue_verdicts_response_fault_s11 && (response_entry.requester != REQ_CORR_FRIENDLY)) ||
         queue_verdicts_response_window_s11 || queue_verdicts_response_probation_s11);
    report[LANE_RESPONSE].kind = queue_verdicts_response_probation_s11 ? REPORT_RESTORE :
        REPORT_DECREMENT;
    report[LANE_RESPONSE].index = response_entry.root_index;
    report_valid[LANE_PROBE] = queue_verdicts_probe_late_s10 && check_entry.late_report;
    report[LANE_PROBE].kind = REPORT_LATE;
    report[LANE_PROBE].index = check_entry.root_index;
    report_valid[LANE_DEMANDED] = queue_verdicts_demanded_drop_s12 && drop_entry.late_report;
    report[LANE_DEMANDED].kind = REPORT_LATE;
    report[LANE_DEMANDED].index = drop_entry.root_index;
    report_valid[LANE_INSERT] = queue_verdicts_insert_decrement_s9;
    report[LANE_INSERT].kind = REPORT_DECREMENT;
    report[LANE_INSERT].index = queue_verdicts_insert_index_s9;
  end

  assign verdicts_queue_response_report_s11 = report_valid[LANE_RESPONSE];

  // One report is pushed per candidate, and only one candidate arrives a cycle, so a wait of
  // more than the 16 entries and the candidate of the cycle cannot build up.
  cpf_queue_verdict_fifo #(
      .DEPTH(QUEUE_ENTRIES + 1),
      .LANES(LANES),
      .WIDTH($bits(report_t))
  ) u_verdict_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .queue_fifo_push_valid(report_valid),
      .queue_fifo_push_verdict(report),
      .fifo_queue_overflow(verdicts_queue_overflow),
      .fifo_table_verdict_valid(report_out_valid),
      .fifo_table_verdict(report_out)
  );

  always_comb begin
    queue_table_verdict_valid_s12 = report_out_valid && (report_out.kind != REPORT_ON_TIME) &&
        (report_out.kind != REPORT_LATE);
    case (report_out.kind)
      REPORT_DECREMENT: queue_table_verdict_s12.kind = VERDICT_DECREMENT;
      REPORT_RESTORE: queue_table_verdict_s12.kind = VERDICT_RESTORE;
      default: queue_table_verdict_s12.kind = VERDICT_INCREMENT;
    endcase
    queue_table_verdict_s12.index = report_out.index;
    queue_table_late_valid_s12 = report_out_valid &&
        ((report_out.kind == REPORT_INCREMENT_ON_TIME) || (report_out.kind == REPORT_ON_TIME) ||
         (report_out.kind == REPORT_LATE));
    queue_table_late_s12.late = report_out.kind == REPORT_LATE;
    queue_table_late_s12.index = report_out.index;
  end

endmodule
