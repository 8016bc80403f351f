module cpf_queue_port
  import cpf_pkg::*;
#(
    parameter  int unsigned ENTRIES     = QUEUE_ENTRIES,
    localparam int unsigned ENTRY_IDX_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,
    // the control broadcast is read only in part
    /* verilator lint_off UNUSEDSIGNAL */
    input cpf_control_t ingest_all_control_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CTX_W-1:0] queue_port_ctx,
    input logic [PRIV_W-1:0] queue_port_priv,
    input cpf_queue_entry_t [ENTRIES-1:0] queue_port_entry,
    input logic [ENTRIES-1:0] queue_port_presented,
    input logic [ENTRIES-1:0] queue_port_demanded,
    input logic queue_port_present_valid,
    input logic [ENTRY_IDX_W-1:0] queue_port_present_index,
    input logic queue_port_bypass_valid,
    input logic [ENTRY_IDX_W-1:0] queue_port_bypass_index,
    input logic [PLINE_W-1:0] queue_port_bypass_pline,
    input logic queue_port_bypass_attach,
    input logic queue_port_track_valid,
    input logic [ENTRY_IDX_W-1:0] queue_port_track_index,
    output logic port_queue_load_entry,
    output logic port_queue_load_bypass,
    output logic [ENTRY_IDX_W-1:0] port_queue_index_s12,
    output logic [CTX_W-1:0] port_queue_ctx_s12,
    output logic [PRIV_W-1:0] port_queue_priv_s12,
    output logic port_queue_accept_s12,
    output logic port_queue_flush_cancel_s12,
    output logic port_queue_issue_s12,
    output logic port_queue_late_accept_s12,
    output logic port_queue_track_fire,
    output logic queue_l1_req_valid_s12,
    input logic l1_queue_req_ready_s12,
    output cpf_request_t queue_l1_req_s12,
    output logic queue_l1_req_cancel_s12,
    output logic queue_tracker_alloc_valid_s12,
    output cpf_track_t queue_tracker_alloc_s12,
    output logic queue_arbiter_issued_valid_s12,
    output cpf_requester_e queue_arbiter_issued_requester_s12,
    output logic [LOAD_ID_W-1:0] queue_stride_issued_load_id_s12,
    input logic regs_queue_hold_req,
    output logic queue_regs_hold_ack,
    input logic regs_queue_cfg_changed
);

  // views of shared structs and entries, each read only in part
  /* verilator lint_off UNUSEDSIGNAL */
  cpf_control_t control;
  cpf_queue_entry_t present_entry;
  cpf_queue_entry_t bypass_entry;
  cpf_queue_entry_t issue_entry;
  cpf_queue_entry_t track_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign control = ingest_all_control_s2;

  // a correlation request returns its root entry with the feedback, a stride request its load
  function automatic logic [REQUEST_ID_W-1:0] request_load_id(input logic root_valid,
                                                              input logic [CT_IDX_W-1:0] root_index,
                                                              input logic [LOAD_ID_W-1:0] load_id);
    return root_valid ? root_index : REQUEST_ID_W'(load_id);
  endfunction

  assign present_entry = queue_port_entry[queue_port_present_index];
  assign bypass_entry  = queue_port_entry[queue_port_bypass_index];

  // request register
  logic port_valid_q;
  logic port_cancel_q;
  logic [ENTRY_IDX_W-1:0] port_index_q;
  logic [CTX_W-1:0] port_ctx_q;
  logic [PRIV_W-1:0] port_priv_q;
  cpf_request_t port_req_q;
  logic port_kill;
  logic port_flush_cancel;
  logic port_late_cancel;
  logic port_cancel;
  logic port_accept;
  logic port_issue;
  logic port_late_accept;
  logic port_room;
  logic port_load_entry;
  logic port_load_bypass;

  assign port_kill = control.flush || (port_ctx_q != control.ctx) ||
      (port_priv_q != control.priv) ||
      (control.invalidate && (port_ctx_q == control.invalidate_ctx));
  assign port_flush_cancel = port_valid_q && (port_cancel_q || port_kill);

  // the entry stays live and demanded until the request is taken, unless a kill frees it, and
  // the kill then holds cancel through port_cancel_q
  assign port_late_cancel = port_valid_q && queue_port_presented[port_index_q] &&
      queue_port_demanded[port_index_q];
  assign port_cancel = port_flush_cancel || port_late_cancel;
  assign port_accept = port_valid_q && l1_queue_req_ready_s12;
  assign port_issue = port_accept && !port_cancel;
  assign port_late_accept = port_accept && !port_flush_cancel && port_late_cancel;

  // nothing new is presented while a control or window write waits, nor in the
  // cycle its new setting first applies, when the recheck flags are still being set
  assign port_room = (!port_valid_q || port_accept) && !regs_queue_hold_req &&
      !regs_queue_cfg_changed;
  assign port_load_entry = port_room && queue_port_present_valid;
  assign port_load_bypass = port_room && !queue_port_present_valid && queue_port_bypass_valid &&
      !queue_port_demanded[queue_port_bypass_index];

  // the request register drives the port, so it takes the reset of the output flops
  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      port_valid_q <= 1'b0;
      port_cancel_q <= 1'b0;
      port_index_q <= '0;
      port_ctx_q <= '0;
      port_priv_q <= '0;
    end else if (port_load_entry || port_load_bypass) begin
      port_valid_q <= 1'b1;
      port_cancel_q <= 1'b0;
      port_index_q <= port_load_entry ? queue_port_present_index : queue_port_bypass_index;
      port_ctx_q <= queue_port_ctx;
      port_priv_q <= queue_port_priv;
    end else if (port_accept) begin
      port_valid_q  <= 1'b0;
      port_cancel_q <= 1'b0;
    end else if (port_kill) begin
      port_cancel_q <= port_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (port_load_entry) begin
      port_req_q.pline <= present_entry.line;
      port_req_q.level <= present_entry.level;
      port_req_q.requester <= present_entry.requester;
      port_req_q.load_id <= request_load_id(
          present_entry.root_valid, present_entry.root_index, present_entry.load_id
      );
      port_req_q.asid <= control.asid;
    end else if (port_load_bypass) begin
      port_req_q.pline <= queue_port_bypass_pline;
      // a continuation attached in the response cycle raises the entry to L1 only at the
      // end of that cycle, so the bypass takes its level from the attach
      port_req_q.level <= queue_port_bypass_attach ? LEVEL_L1 : bypass_entry.level;
      port_req_q.requester <= bypass_entry.requester;
      port_req_q.load_id <= request_load_id(
          bypass_entry.root_valid, bypass_entry.root_index, bypass_entry.load_id
      );
      port_req_q.asid <= control.asid;
    end
  end

  assign queue_l1_req_valid_s12 = port_valid_q;
  assign queue_l1_req_s12 = port_req_q;
  assign queue_l1_req_cancel_s12 = port_cancel;
  assign queue_regs_hold_ack = regs_queue_hold_req && (!port_valid_q || l1_queue_req_ready_s12);

  // tracker allocation
  // Track-only entries post their continuation when the issue path leaves the slot free.
  logic issue_track;
  logic track_fire;

  assign issue_entry = queue_port_entry[port_index_q];
  assign track_entry = queue_port_entry[queue_port_track_index];
  assign issue_track = port_issue && (port_req_q.level == LEVEL_L1) && issue_entry.trigger_valid;
  assign track_fire  = !issue_track && queue_port_track_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_tracker_alloc_valid_s12  <= 1'b0;
      queue_arbiter_issued_valid_s12 <= 1'b0;
    end else begin
      queue_tracker_alloc_valid_s12  <= issue_track || track_fire;
      queue_arbiter_issued_valid_s12 <= port_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_track) begin
      queue_tracker_alloc_s12.pline <= port_req_q.pline;
      queue_tracker_alloc_s12.ctx <= port_ctx_q;
      queue_tracker_alloc_s12.priv <= port_priv_q;
      queue_tracker_alloc_s12.trigger <= issue_entry.trigger;
    end else if (track_fire) begin
      queue_tracker_alloc_s12.pline <= track_entry.line;
      queue_tracker_alloc_s12.ctx <= queue_port_ctx;
      queue_tracker_alloc_s12.priv <= queue_port_priv;
      queue_tracker_alloc_s12.trigger <= track_entry.trigger;
    end
    if (port_issue) begin
      queue_arbiter_issued_requester_s12 <= port_req_q.requester;
      queue_stride_issued_load_id_s12 <= issue_entry.load_id;
    end
  end

  assign port_queue_load_entry = port_load_entry;
  assign port_queue_load_bypass = port_load_bypass;
  assign port_queue_index_s12 = port_index_q;
  assign port_queue_ctx_s12 = port_ctx_q;
  assign port_queue_priv_s12 = port_priv_q;
  assign port_queue_accept_s12 = port_accept;
  assign port_queue_flush_cancel_s12 = port_flush_cancel;
  assign port_queue_issue_s12 = port_issue;
  assign port_queue_late_accept_s12 = port_late_accept;
  assign port_queue_track_fire = track_fire;

endmodule
