module cpf_tb_monitor
  import cpf_pkg::*;
#(
    parameter int unsigned COMMIT_WIDTH = COMMIT_WIDTH_DEFAULT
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

  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_FIRST = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_LAST = APB_ADDR_W'(32'h04C + 32'h010 * (NUM_WINDOWS - 1));

  // a context event sampled at edge t governs the request port from edge t + CONTEXT_SETTLE
  localparam int unsigned CONTEXT_SETTLE = 4;
  localparam int unsigned DTLB_OUTSTANDING_MAX = 4;
  // Hits of entries dropped after translation stay until a later request passes them, and
  // entries can translate and drop as demanded many times while one request waits.
  localparam int unsigned TRANSLATION_KEEP = 4096;
  localparam int unsigned TRANSFER_KEEP = 64;
  localparam int unsigned KILL_KEEP = 8;
  localparam int unsigned MESSAGE_LIMIT = 20;

  typedef struct packed {
    logic [ASID_W-1:0] asid;
    logic [PRIV_W-1:0] priv;
  } context_t;

  typedef struct packed {
    logic enable;
    logic [NUM_ENGINES-1:0] engine_enable;
    logic [NUM_WINDOWS-1:0] window_enable;
    logic [NUM_WINDOWS-1:0][PPN_W-1:0] base;
    logic [NUM_WINDOWS-1:0][PPN_W-1:0] limit;
  } shadow_t;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    context_t probe_context;
    longint unsigned edge_index;
  } probe_t;

  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    context_t probe_context;
    longint unsigned edge_index;
  } translation_t;

  typedef struct packed {
    logic [PLINE_W-1:0] pline;
    longint unsigned edge_index;
  } issue_t;

  int unsigned error_count;
  int unsigned issued_count;
  int unsigned cancelled_count;
  int unsigned probe_count;
  int unsigned hit_count;
  int unsigned apb_count;
  string first_error;

  // reset model, checks start once a reset has been applied
  logic reset_meta_q;
  logic reset_done_q;
  logic reset_port_q;
  bit reset_applied = 1'b0;

  // tracking state
  longint unsigned edge_index;
  context_t current_context;
  context_t cycle_context;
  logic cycle_flush;
  context_t context_history[CONTEXT_SETTLE];
  longint unsigned kill_edges[$];
  shadow_t shadow_q;
  probe_t probes[$];
  translation_t translations[$];
  issue_t issues[$];
  logic request_waiting;
  longint unsigned present_edge;
  logic apb_setup_q;
  logic apb_wait_q;
  logic apb_reset_access_q;
  logic held_waiting;
  longint unsigned apb_access_edge;

  function automatic void report_error(input string message);
    if (error_count < MESSAGE_LIMIT) begin
      $display("cpf_tb_monitor: error at %0t: %s", $time, message);
    end
    if (error_count == 0) begin
      first_error = message;
    end
    error_count++;
  endfunction

  function automatic shadow_t shadow_reset();
    shadow_t shadow;
    shadow = '0;
    shadow.enable = 1'b1;
    shadow.engine_enable = '1;
    shadow.window_enable[0] = 1'b1;
    shadow.limit[0] = '1;
    return shadow;
  endfunction

  function automatic logic held_offset(input logic [APB_ADDR_W-1:0] offset);
    return (offset == REG_CTRL) || ((offset >= REG_WIN_FIRST) && (offset <= REG_WIN_LAST) &&
                                    (offset[1:0] == 2'b00));
  endfunction

  function automatic shadow_t shadow_write(input shadow_t shadow,
                                           input logic [APB_ADDR_W-1:0] offset,
                                           input logic [APB_DATA_W-1:0] data);
    shadow_t next;
    int unsigned window;
    next = shadow;
    if (offset == REG_CTRL) begin
      next.enable = data[0];
      next.engine_enable = data[4:1];
    end else if (held_offset(offset)) begin
      window = 32'(offset - REG_WIN_FIRST) >> 4;
      case (offset[3:2])
        2'd0: next.base[window][31:0] = data;
        2'd1: next.base[window][PPN_W-1:32] = data[PPN_W-33:0];
        2'd2: next.limit[window][31:0] = data;
        default: begin
          next.limit[window][PPN_W-1:32] = data[PPN_W-33:0];
          next.window_enable[window] = data[31];
        end
      endcase
    end
    return next;
  endfunction

  function automatic logic shadow_permits(input shadow_t shadow, input logic [PPN_W-1:0] ppn,
                                          input cpf_engine_e engine);
    logic covered;
    covered = 1'b0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (shadow.window_enable[w] && (ppn >= shadow.base[w]) && (ppn <= shadow.limit[w])) begin
        covered = 1'b1;
      end
    end
    return shadow.enable && shadow.engine_enable[engine] && covered;
  endfunction

  function automatic logic context_allowed(input context_t candidate, input logic match_priv);
    logic allowed;
    allowed = 1'b0;
    for (int i = 0; i < CONTEXT_SETTLE; i++) begin
      if ((context_history[i].asid == candidate.asid) &&
          (!match_priv || (context_history[i].priv == candidate.priv))) begin
        allowed = 1'b1;
      end
    end
    return allowed;
  endfunction

  function automatic logic requester_known(input logic [REQUESTER_W-1:0] requester);
    return requester < REQUESTER_W'(NUM_REQUESTERS);
  endfunction

  // synchronized reset as the block sees it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_meta_q <= 1'b0;
      reset_done_q <= 1'b0;
    end else begin
      reset_meta_q <= 1'b1;
      reset_done_q <= reset_meta_q;
    end
  end

  // the outputs are reset at the first edge after rst_n falls
  always_ff @(posedge clk) begin
    reset_port_q <= rst_n && reset_meta_q;
  end

  function automatic void check_idle(input string where);
    if (cpf_dtlb_req_valid_s10) report_error($sformatf("DTLB probe valid in reset (%s)", where));
    if (cpf_l1_req_valid_s12) report_error($sformatf("request valid in reset (%s)", where));
    if (cpf_l1_req_cancel_s12) report_error($sformatf("request cancel in reset (%s)", where));
    if (cpf_apb_pready_s0) report_error($sformatf("PREADY high in reset (%s)", where));
    if (cpf_apb_pslverr_s0) report_error($sformatf("PSLVERR high in reset (%s)", where));
    if (cpf_apb_prdata_s0 != '0) report_error($sformatf("PRDATA nonzero in reset (%s)", where));
  endfunction

  always @(negedge clk) begin
    if (reset_applied && !reset_port_q) begin
      check_idle("mid-cycle");
    end
  end

  always @(posedge clk) begin
    logic probe_accept;
    logic request_transfer;
    logic new_presentation;
    logic apb_access;
    logic apb_complete;
    logic apb_held_write;
    longint unsigned start_edge;
    longint unsigned kill_settled;
    shadow_t shadow_next;
    context_t request_context;
    logic [PPN_W-1:0] request_ppn;
    logic window_old_ok;
    logic window_new_ok;
    logic window_ok;
    cpf_engine_e request_engine;
    int match;

    edge_index++;

    if (!reset_done_q) begin
      if (reset_applied && !reset_port_q) check_idle("at a clock edge");
      reset_applied   = !rst_n || reset_applied;
      current_context = '{asid: '0, priv: PRIV_M};
      for (int i = 0; i < CONTEXT_SETTLE; i++) context_history[i] = current_context;
      kill_edges.delete();
      shadow_q = shadow_reset();
      probes.delete();
      translations.delete();
      issues.delete();
      request_waiting = 1'b0;
      held_waiting = 1'b0;
      apb_setup_q = apb_cpf_psel_s0 && !apb_cpf_penable_s0;
      apb_wait_q = apb_cpf_psel_s0 && apb_cpf_penable_s0;
      apb_reset_access_q = apb_cpf_psel_s0;
    end else begin

      // dtlb probes and in-order responses
      probe_accept = cpf_dtlb_req_valid_s10 && dtlb_cpf_req_ready_s10;
      if (dtlb_cpf_rsp_valid_s11) begin
        if (probes.size() == 0) begin
          report_error("DTLB response with no probe outstanding");
        end else begin
          if (dtlb_cpf_rsp_s11.status == TLB_HIT) begin
            translations.push_back('{ppn: dtlb_cpf_rsp_s11.ppn,
                                   probe_context: probes[0].probe_context, edge_index: edge_index
                                   });
            hit_count++;
            if (translations.size() > TRANSLATION_KEEP) void'(translations.pop_front());
          end
          void'(probes.pop_front());
        end
      end
      if (probe_accept) begin
        probes.push_back(
            '{vpn: cpf_dtlb_req_s10.vpn,
            probe_context: '{asid: cpf_dtlb_req_s10.asid, priv: cpf_dtlb_req_s10.priv},
            edge_index: edge_index});
        probe_count++;
      end
      if (probes.size() > DTLB_OUTSTANDING_MAX) begin
        report_error($sformatf("%0d DTLB probes outstanding", probes.size()));
      end

      // apb: the new setting applies to requests accepted after the completing edge
      apb_access = apb_cpf_psel_s0 && apb_cpf_penable_s0;
      apb_held_write = apb_access && apb_cpf_pwrite_s0 && held_offset(apb_cpf_paddr_s0);
      apb_complete = apb_access && cpf_apb_pready_s0;
      shadow_next = shadow_q;
      if (apb_complete && apb_cpf_pwrite_s0 && !cpf_apb_pslverr_s0) begin
        shadow_next = shadow_write(shadow_q, apb_cpf_paddr_s0, apb_cpf_pwdata_s0);
      end
      if (apb_access && apb_setup_q) begin
        apb_access_edge = edge_index;
      end
      if (apb_cpf_penable_s0 && !apb_cpf_psel_s0) begin
        report_error("PENABLE without PSEL");
      end

      // requester fields
      if (cpf_l1_req_valid_s12 && !requester_known(cpf_l1_req_s12.requester)) begin
        report_error($sformatf("request with unused requester ID %0d", cpf_l1_req_s12.requester));
      end
      // a stride load ID is a 4-bit cPC slice, and a correlation load ID a root index that
      // the reference model checks
      if (cpf_l1_req_valid_s12 && (((cpf_l1_req_s12.requester == REQ_STREAM) ||
                                    (cpf_l1_req_s12.requester == REQ_SPATIAL)) &&
                                   (cpf_l1_req_s12.load_id != '0) ||
                                   (cpf_l1_req_s12.requester == REQ_STRIDE) &&
                                   ((cpf_l1_req_s12.load_id >> 4) != '0))) begin
        report_error($sformatf("request of requester %0d with load ID %0d", cpf_l1_req_s12.requester,
                               cpf_l1_req_s12.load_id));
      end
      if (l1_cpf_fill_valid_s0 && l1_cpf_fill_s0.prefetched && !requester_known(
              l1_cpf_fill_s0.requester
          )) begin
        report_error($sformatf("fill beat with unused requester ID %0d", l1_cpf_fill_s0.requester));
      end
      if (l1_cpf_feedback_valid_s0 && !requester_known(l1_cpf_feedback_s0.requester)) begin
        report_error($sformatf(
                     "L1 feedback with unused requester ID %0d", l1_cpf_feedback_s0.requester));
      end
      if (l2_cpf_feedback_valid_s0 && !requester_known(l2_cpf_feedback_s0.requester)) begin
        report_error($sformatf(
                     "L2 feedback with unused requester ID %0d", l2_cpf_feedback_s0.requester));
      end

      // request port
      request_transfer = cpf_l1_req_valid_s12 && l1_cpf_req_ready_s12;
      new_presentation = cpf_l1_req_valid_s12 && !request_waiting;
      if (new_presentation) begin
        present_edge = edge_index;
      end
      start_edge = present_edge;

      // an access set up during reset takes one wait state at the first sampled edge
      if (apb_access && !cpf_apb_pready_s0 && !apb_reset_access_q) begin
        if (!apb_held_write) begin
          report_error($sformatf("wait state on APB offset 0x%03h", apb_cpf_paddr_s0));
        end else if (!cpf_l1_req_valid_s12) begin
          report_error("held APB write waits with no request presented");
        end else if (held_waiting && new_presentation) begin
          report_error("new request presented while a held APB write waits");
        end
      end

      if (request_transfer) begin
        request_context = '{asid: cpf_l1_req_s12.asid, priv: '0};
        request_ppn = cpf_l1_req_s12.pline[PLINE_W-1:LINE_OFF_W];

        // Entries translate in age order but can issue out of it (an entry waiting for a
        // recheck after a held write lets younger ones pass), and dropped entries leave their
        // hits behind. The newest hit of the page under the request's ASID and a current
        // context is therefore taken as this request's, and hits leave the list only by age.
        match = -1;
        for (int i = 0; i < translations.size(); i++) begin
          if ((translations[i].ppn == request_ppn) &&
              (translations[i].probe_context.asid == cpf_l1_req_s12.asid) &&
              context_allowed(translations[i].probe_context, 1'b1)) begin
            match = i;
          end
        end
        for (int i = 0; i < translations.size(); i++) begin
          if ((match < 0) && (translations[i].ppn == request_ppn)) begin
            match = i;
          end
        end

        if (cpf_l1_req_cancel_s12) begin
          cancelled_count++;
        end else begin
          issued_count++;

          request_engine = cpf_requester_engine(cpf_l1_req_s12.requester);
          window_old_ok  = shadow_permits(shadow_q, request_ppn, request_engine);
          window_new_ok  = shadow_permits(shadow_next, request_ppn, request_engine);
          if (apb_complete && apb_held_write && (start_edge > apb_access_edge)) begin
            window_ok = window_new_ok;
          end else begin
            window_ok = window_old_ok || window_new_ok;
          end
          if (!window_ok) begin
            report_error($sformatf(
                         "request for line 0x%013h (requester %0d) refused by the windows or enables",
                         cpf_l1_req_s12.pline,
                         cpf_l1_req_s12.requester
                         ));
          end

          if (!context_allowed(request_context, 1'b0)) begin
            report_error($sformatf(
                         "request of ASID 0x%04h while ASID 0x%04h is current",
                         cpf_l1_req_s12.asid,
                         context_history[CONTEXT_SETTLE-1].asid
                         ));
          end

          if (match < 0) begin
            report_error(
                $sformatf(
                "request for line 0x%013h has no DTLB hit with its page", cpf_l1_req_s12.pline));
          end else begin
            if (!context_allowed(translations[match].probe_context, 1'b1)) begin
              report_error($sformatf(
                           "request for line 0x%013h probed under ASID 0x%04h privilege %0d",
                           cpf_l1_req_s12.pline,
                           translations[match].probe_context.asid,
                           translations[match].probe_context.priv
                           ));
            end
            if (translations[match].probe_context.asid != cpf_l1_req_s12.asid) begin
              report_error($sformatf(
                           "request ASID 0x%04h differs from its probe ASID 0x%04h",
                           cpf_l1_req_s12.asid,
                           translations[match].probe_context.asid
                           ));
            end
            foreach (issues[i]) begin
              if ((issues[i].pline == cpf_l1_req_s12.pline) &&
                  (issues[i].edge_index > translations[match].edge_index)) begin
                report_error($sformatf(
                             "line 0x%013h held twice in the queue (issued at edges %0d and %0d)",
                             cpf_l1_req_s12.pline,
                             issues[i].edge_index,
                             edge_index
                             ));
              end
            end
          end

          kill_settled = 0;
          foreach (kill_edges[i]) begin
            if (kill_edges[i] + 64'(CONTEXT_SETTLE) <= edge_index) begin
              kill_settled = kill_edges[i];
            end
          end
          if ((kill_settled != 0) && (start_edge < kill_settled + 64'(CONTEXT_SETTLE))) begin
            report_error($sformatf(
                         "request for line 0x%013h presented before the event at edge %0d issued without cancel",
                         cpf_l1_req_s12.pline,
                         kill_settled
                         ));
          end

          issues.push_back('{pline: cpf_l1_req_s12.pline, edge_index: edge_index});
          if (issues.size() > TRANSFER_KEEP) void'(issues.pop_front());
        end

      end
      request_waiting = cpf_l1_req_valid_s12 && !l1_cpf_req_ready_s12;

      // apb master sequencing and shadow update
      if (apb_access && !apb_setup_q && !apb_wait_q) begin
        report_error("APB access phase without a setup phase");
      end
      if ((apb_setup_q || apb_wait_q) && !apb_access) begin
        report_error("APB setup phase not followed by an access phase");
      end
      apb_setup_q = apb_cpf_psel_s0 && !apb_cpf_penable_s0;
      apb_wait_q = apb_access && !cpf_apb_pready_s0;
      apb_reset_access_q = apb_reset_access_q && apb_wait_q;
      held_waiting = apb_held_write && !cpf_apb_pready_s0;
      if (apb_complete) begin
        apb_count++;
      end
      shadow_q = shadow_next;

      // context from the commit stream
      // Queued entries are judged against the context at the end of the cycle, so a change
      // and its return within one cycle (a trap into M and back to U) kills no request.
      cycle_context = current_context;
      cycle_flush   = 1'b0;
      for (int lane = 0; lane < COMMIT_WIDTH; lane++) begin
        if (core_cpf_commit_valid_s0[lane]) begin
          if ((lane > 0) && !core_cpf_commit_valid_s0[lane-1]) begin
            report_error("commit lanes not packed from lane 0");
          end
          if (core_cpf_commit_s0[lane].kind == REC_FLUSH) cycle_flush = 1'b1;
          current_context = '{
              asid: core_cpf_commit_s0[lane].asid,
              priv: core_cpf_commit_s0[lane].priv
          };
        end
      end
      if (cycle_flush || (current_context != cycle_context)) begin
        kill_edges.push_back(edge_index);
        if (kill_edges.size() > KILL_KEEP) void'(kill_edges.pop_front());
      end
      for (int i = CONTEXT_SETTLE - 1; i > 0; i--) begin
        context_history[i] = context_history[i-1];
      end
      context_history[0] = current_context;
    end
  end

  // request handshake
  property p_request_valid_held;
    @(posedge clk) disable iff (!reset_done_q)
    cpf_l1_req_valid_s12 && !l1_cpf_req_ready_s12 |=> cpf_l1_req_valid_s12;
  endproperty

  property p_request_payload_stable;
    @(posedge clk) disable iff (!reset_done_q)
    cpf_l1_req_valid_s12 && !l1_cpf_req_ready_s12 |=> $stable(
        cpf_l1_req_s12
    );
  endproperty

  property p_cancel_with_valid;
    @(posedge clk) disable iff (!reset_done_q) cpf_l1_req_cancel_s12 |-> cpf_l1_req_valid_s12;
  endproperty

  property p_cancel_held;
    @(posedge clk) disable iff (!reset_done_q)
    cpf_l1_req_cancel_s12 && !l1_cpf_req_ready_s12 |=> cpf_l1_req_cancel_s12;
  endproperty

  // apb master side
  property p_apb_access_stable;
    @(posedge clk) disable iff (!reset_done_q)
    apb_cpf_psel_s0 && !(apb_cpf_penable_s0 && cpf_apb_pready_s0) |=>
        $stable(
        apb_cpf_paddr_s0
    ) && $stable(
        apb_cpf_pwrite_s0
    ) && (!apb_cpf_pwrite_s0 || $stable(
        apb_cpf_pwdata_s0
    ));
  endproperty

  a_request_valid_held :
  assert property (p_request_valid_held)
  else report_error("request valid withdrawn while ready was low");

  a_request_payload_stable :
  assert property (p_request_payload_stable)
  else report_error("request payload changed while ready was low");

  a_cancel_with_valid :
  assert property (p_cancel_with_valid)
  else report_error("cancel high without valid");

  a_cancel_held :
  assert property (p_cancel_held)
  else report_error("cancel dropped before the handshake");

  a_apb_access_stable :
  assert property (p_apb_access_stable)
  else report_error("APB address, direction or write data changed during a transfer");

  final begin
    $display(
        "cpf_tb_monitor: %0d errors, %0d issued, %0d cancelled, %0d probes, %0d hits, %0d APB accesses",
        error_count, issued_count, cancelled_count, probe_count, hit_count, apb_count);
  end

endmodule
