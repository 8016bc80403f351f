module cpf_tb_refmodel
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT,
    parameter int unsigned CT_ENTRIES   = CT_ENTRIES_DEFAULT,
    parameter int unsigned NODE_ENTRIES = NODE_ENTRIES_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // commit
    input logic [COMMIT_WIDTH-1:0] core_cpf_commit_valid_s0,
    input cpf_commit_t [COMMIT_WIDTH-1:0] core_cpf_commit_s0,

    // demand
    input logic [1:0] l1_cpf_demand_valid_s0,
    input cpf_demand_t [1:0] l1_cpf_demand_s0,

    // fill snoop
    input logic l1_cpf_fill_valid_s0,
    input cpf_fill_t l1_cpf_fill_s0,

    // dtlb probe
    input logic cpf_dtlb_req_valid_s10,
    input logic dtlb_cpf_req_ready_s10,
    input cpf_tlb_req_t cpf_dtlb_req_s10,
    input logic dtlb_cpf_rsp_valid_s11,
    input cpf_tlb_rsp_t dtlb_cpf_rsp_s11,

    // prefetch request
    input logic cpf_l1_req_valid_s12,
    input logic l1_cpf_req_ready_s12,
    input cpf_request_t cpf_l1_req_s12,
    input logic cpf_l1_req_cancel_s12,

    // feedback
    input logic l1_cpf_feedback_valid_s0,
    input cpf_feedback_t l1_cpf_feedback_s0,
    input logic l2_cpf_feedback_valid_s0,
    input cpf_feedback_t l2_cpf_feedback_s0,
    input logic [PRESSURE_W-1:0] mem_cpf_pressure_s0,

    // apb3
    input logic apb_cpf_psel_s0,
    input logic apb_cpf_penable_s0,
    input logic apb_cpf_pwrite_s0,
    input logic [APB_ADDR_W-1:0] apb_cpf_paddr_s0,
    input logic [APB_DATA_W-1:0] apb_cpf_pwdata_s0,
    input logic [APB_DATA_W-1:0] cpf_apb_prdata_s0,
    input logic cpf_apb_pready_s0,
    input logic cpf_apb_pslverr_s0
);

  import "DPI-C" function chandle cpf_refmodel_create(
    input int commit_width,
    input int ct_entries,
    input int node_entries
  );
  import "DPI-C" function void cpf_refmodel_destroy(input chandle handle);
  import "DPI-C" function void cpf_refmodel_reset(input chandle handle);
  import "DPI-C" function void cpf_refmodel_cycle(
    input chandle handle,
    input longint cycle
  );
  import "DPI-C" function void cpf_refmodel_commit(
    input chandle handle,
    input int kind,
    input longint pc,
    input int insn,
    input int rd,
    input int rs1,
    input int rs2,
    input longint value,
    input longint addr,
    input int priv,
    input int asid
  );
  import "DPI-C" function void cpf_refmodel_demand(
    input chandle handle,
    input int cpc,
    input longint addr,
    input int outcome
  );
  import "DPI-C" function void cpf_refmodel_demand_peer(
    input chandle handle,
    input int cpc,
    input longint addr,
    input int outcome
  );
  import "DPI-C" function void cpf_refmodel_fill(
    input chandle handle,
    input bit [LINE_W-1:0] data,
    input longint pline,
    input int demand,
    input int prefetched,
    input int requester,
    input int poison,
    input int source,
    input int offset,
    input int cpc,
    input int asid,
    input int priv
  );
  import "DPI-C" function void cpf_refmodel_feedback(
    input chandle handle,
    input int level,
    input int kind,
    input int requester,
    input int load_id
  );
  import "DPI-C" function void cpf_refmodel_pressure(
    input chandle handle,
    input int pressure
  );
  import "DPI-C" function int cpf_refmodel_apb(
    input chandle handle,
    input int write,
    input int addr,
    input int wdata,
    input int rdata,
    input int error
  );
  import "DPI-C" function void cpf_refmodel_probe(
    input chandle handle,
    input longint vpn,
    input int asid,
    input int priv
  );
  import "DPI-C" function void cpf_refmodel_response(
    input chandle handle,
    input int status,
    input longint ppn
  );
  import "DPI-C" function int cpf_refmodel_request(
    input chandle handle,
    input longint pline,
    input int level,
    input int requester,
    input int load_id,
    input int asid,
    input int cancel
  );
  import "DPI-C" function void cpf_refmodel_port_state(
    input chandle handle,
    input int request_valid,
    input int probe_valid,
    input int probes_outstanding
  );
  import "DPI-C" function void cpf_refmodel_finish(
    input  chandle handle,
    output longint requests,
    output longint unpredicted,
    output longint mismatches,
    output longint request_exact,
    output longint request_allowed,
    output longint drop_exact,
    output longint drop_allowed
  );
  import "DPI-C" function int cpf_refmodel_event_bounds(
    input  chandle handle,
    input  int     code,
    output longint low,
    output longint high
  );
  import "DPI-C" function int cpf_refmodel_early_bounds(
    input  chandle handle,
    input  int     index,
    output int     low,
    output int     high
  );
  import "DPI-C" function void cpf_refmodel_corr_tally(
    input  chandle handle,
    output longint request_exact,
    output longint request_allowed,
    output longint drop_exact,
    output longint drop_allowed
  );

  localparam int unsigned MESSAGE_LIMIT = 20;

  chandle model;
  longint unsigned cycle;
  int probes_outstanding;
  logic in_reset;

  // the testbench fails the test on these, read after finish_check
  int unsigned error_count;
  int unsigned unpredicted_count;
  int unsigned register_count;
  longint drop_mismatch_count;
  longint checked_count;
  longint corr_request_exact;
  longint corr_request_allowed;
  longint corr_drop_exact;
  longint corr_drop_allowed;
  string first_error;
  bit finished;

  // synchronized reset as the block sees it
  logic reset_meta_q;
  logic reset_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_meta_q <= 1'b0;
      reset_done_q <= 1'b0;
    end else begin
      reset_meta_q <= 1'b1;
      reset_done_q <= reset_meta_q;
    end
  end

  initial begin
    model = cpf_refmodel_create(COMMIT_WIDTH, CT_ENTRIES, NODE_ENTRIES);
    cycle = 0;
    probes_outstanding = 0;
    in_reset = 1'b1;
    error_count = 0;
    unpredicted_count = 0;
    register_count = 0;
    drop_mismatch_count = 0;
    checked_count = 0;
    corr_request_exact = 0;
    corr_request_allowed = 0;
    corr_drop_exact = 0;
    corr_drop_allowed = 0;
    first_error = "";
    finished = 1'b0;
  end

  function automatic void report_error(input string message);
    if (error_count < MESSAGE_LIMIT) $display("refmodel: error at %0t: %s", $time, message);
    if (error_count == 0) first_error = message;
    error_count++;
  endfunction

  function automatic string check_text(input int code);
    case (code)
      1: return "no DTLB hit of this ASID maps to its page";
      2: return "the model predicted no request for this line, requester and ASID";
      3: return "its work was discarded by a flush, context switch or privilege change";
      4: return "the physical page is outside every enabled window";
      5: return "the block or its engine is disabled";
      6: return "its level does not follow from the pressure and accuracy class";
      7: return "it left after its match window";
      8: return "it belongs to a probation chain";
      9: return "cancel without a discard event or a demand access of its line before it";
      10: return "its requester is at the LOW accuracy class with no shadow rise possible";
      11: return "its line was in the demand-line filter when its entry was probed";
      12: return "a demand access of its line while its entry was queued must have cancelled it";
      13: return "its load ID is not its stride trigger's, or not 0 for its requester";
      default: return "unknown check";
    endcase
  endfunction

  always @(posedge clk) begin
    int result;

    cycle++;
    if (!reset_done_q) begin
      if (!in_reset) cpf_refmodel_reset(model);
      in_reset = 1'b1;
      probes_outstanding = 0;
    end else begin
      in_reset = 1'b0;
      cpf_refmodel_cycle(model, longint'(cycle));

      for (int lane = 0; lane < COMMIT_WIDTH; lane++) begin
        if (core_cpf_commit_valid_s0[lane]) begin
          cpf_refmodel_commit(
              model, int'(core_cpf_commit_s0[lane].kind), longint'(core_cpf_commit_s0[lane].pc),
              int'(core_cpf_commit_s0[lane].insn), int'(core_cpf_commit_s0[lane].rd),
              int'(core_cpf_commit_s0[lane].rs1), int'(core_cpf_commit_s0[lane].rs2),
              longint'(core_cpf_commit_s0[lane].value), longint'(core_cpf_commit_s0[lane].addr),
              int'(core_cpf_commit_s0[lane].priv), int'(core_cpf_commit_s0[lane].asid));
        end
      end

      if (&l1_cpf_demand_valid_s0) begin
        cpf_refmodel_demand_peer(model, int'(l1_cpf_demand_s0[1].cpc),
                                 longint'(l1_cpf_demand_s0[1].addr),
                                 int'(l1_cpf_demand_s0[1].outcome));
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (l1_cpf_demand_valid_s0[lane]) begin
          cpf_refmodel_demand(model, int'(l1_cpf_demand_s0[lane].cpc),
                              longint'(l1_cpf_demand_s0[lane].addr),
                              int'(l1_cpf_demand_s0[lane].outcome));
        end
      end

      if (l1_cpf_fill_valid_s0) begin
        cpf_refmodel_fill(
            model, l1_cpf_fill_s0.data, longint'(l1_cpf_fill_s0.pline), int'(l1_cpf_fill_s0.demand),
            int'(l1_cpf_fill_s0.prefetched), int'(l1_cpf_fill_s0.requester),
            int'(l1_cpf_fill_s0.poison), int'(l1_cpf_fill_s0.source), int'(l1_cpf_fill_s0.offset),
            int'(l1_cpf_fill_s0.cpc), int'(l1_cpf_fill_s0.asid), int'(l1_cpf_fill_s0.priv));
      end

      if (l1_cpf_feedback_valid_s0) begin
        cpf_refmodel_feedback(model, 0, int'(l1_cpf_feedback_s0.kind),
                              int'(l1_cpf_feedback_s0.requester), int'(l1_cpf_feedback_s0.load_id));
      end
      if (l2_cpf_feedback_valid_s0) begin
        cpf_refmodel_feedback(model, 1, int'(l2_cpf_feedback_s0.kind),
                              int'(l2_cpf_feedback_s0.requester), int'(l2_cpf_feedback_s0.load_id));
      end
      cpf_refmodel_pressure(model, int'(mem_cpf_pressure_s0));

      if (apb_cpf_psel_s0 && apb_cpf_penable_s0 && cpf_apb_pready_s0) begin
        result = cpf_refmodel_apb(
          model,
          int'(apb_cpf_pwrite_s0),
          int'(apb_cpf_paddr_s0),
          int'(apb_cpf_pwdata_s0),
          int'(cpf_apb_prdata_s0),
          int'(cpf_apb_pslverr_s0)
        );
        if (result != 0) begin
          register_count++;
          report_error($sformatf(
                       "APB %s of offset 0x%03x gave 0x%08x, PSLVERR %0b, not per the map",
                       apb_cpf_pwrite_s0 ? "write" : "read",
                       apb_cpf_paddr_s0,
                       cpf_apb_prdata_s0,
                       cpf_apb_pslverr_s0
                       ));
        end
      end

      // a response always answers an earlier probe, so it goes first
      if (dtlb_cpf_rsp_valid_s11) begin
        cpf_refmodel_response(model, int'(dtlb_cpf_rsp_s11.status), longint'(dtlb_cpf_rsp_s11.ppn));
        if (probes_outstanding > 0) probes_outstanding--;
      end
      if (cpf_dtlb_req_valid_s10 && dtlb_cpf_req_ready_s10) begin
        cpf_refmodel_probe(model, longint'(cpf_dtlb_req_s10.vpn), int'(cpf_dtlb_req_s10.asid),
                           int'(cpf_dtlb_req_s10.priv));
        probes_outstanding++;
      end

      if (cpf_l1_req_valid_s12 && l1_cpf_req_ready_s12) begin
        result = cpf_refmodel_request(
          model,
          longint'(cpf_l1_req_s12.pline),
          int'(cpf_l1_req_s12.level),
          int'(cpf_l1_req_s12.requester),
          int'(cpf_l1_req_s12.load_id),
          int'(cpf_l1_req_s12.asid),
          int'(cpf_l1_req_cancel_s12)
        );
        if (result != 0) begin
          unpredicted_count++;
          report_error($sformatf(
                       "cycle %0d: unpredicted request 0x%0x level %0d requester %0d load ID %0d ASID %0h: %s",
                       cycle,
                       cpf_l1_req_s12.pline,
                       cpf_l1_req_s12.level,
                       cpf_l1_req_s12.requester,
                       cpf_l1_req_s12.load_id,
                       cpf_l1_req_s12.asid,
                       check_text(
                           result
                       )
                       ));
        end
      end

      cpf_refmodel_port_state(model, int'(cpf_l1_req_valid_s12), int'(cpf_dtlb_req_valid_s10),
                              probes_outstanding);
    end
  end

  // the range the model allows for a counter, 0 when it gives none
  function automatic int event_bounds(input int code, output longint low, output longint high);
    return cpf_refmodel_event_bounds(model, code, low, high);
  endfunction

  // the bounds of one entry's early counter, 0 for an index outside the table
  function automatic int early_bounds(input int index, output int low, output int high);
    return cpf_refmodel_early_bounds(model, index, low, high);
  endfunction

  // correlation requests and drops so far, predicted exactly or only allowed
  function automatic void corr_tally(output longint request_exact, output longint request_allowed,
                                     output longint drop_exact, output longint drop_allowed);
    cpf_refmodel_corr_tally(model, request_exact, request_allowed, drop_exact, drop_allowed);
  endfunction

  // call once the 37 event counters have been read over APB with the block idle
  function automatic void finish_check();
    longint requests;
    longint unpredicted;
    longint mismatches;
    if (finished) return;
    finished = 1'b1;
    cpf_refmodel_finish(model, requests, unpredicted, mismatches, corr_request_exact,
                        corr_request_allowed, corr_drop_exact, corr_drop_allowed);
    checked_count = requests;
    drop_mismatch_count = mismatches;
    $display(
        "refmodel: %0d requests checked, %0d unpredicted, %0d drop-count mismatches, %0d register mismatches, correlation requests %0d exact %0d allowed, correlation drops %0d exact %0d allowed",
        requests, unpredicted, mismatches, register_count, corr_request_exact,
        corr_request_allowed, corr_drop_exact, corr_drop_allowed);
    if (mismatches != 0) begin
      if (error_count == 0) first_error = $sformatf("%0d drop-count mismatches", mismatches);
      error_count += int'(mismatches);
    end
  endfunction

  // a run that ends without a check still prints the summary
  final begin
    finish_check();
    cpf_refmodel_destroy(model);
  end

endmodule
