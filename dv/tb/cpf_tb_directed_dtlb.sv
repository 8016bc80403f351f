module cpf_tb_directed_dtlb
  import cpf_pkg::*;
  import cpf_tb_directed_pkg::*;
(
    input logic clk,

    input logic cpf_dtlb_req_valid_s10,
    output logic dtlb_cpf_req_ready_s10,
    input cpf_tlb_req_t cpf_dtlb_req_s10,
    output logic dtlb_cpf_rsp_valid_s11,
    output cpf_tlb_rsp_t dtlb_cpf_rsp_s11
);

  logic [PPN_W-1:0] page_map[logic [VPN_W-1:0]];
  cpf_tlb_status_e status_map[logic [VPN_W-1:0]];
  cpf_tlb_rsp_t pending[$];
  longint unsigned pending_due[$];
  probe_log_t probe_log[$];
  longint unsigned edge_count;
  logic ready_enable = 1'b1;
  int unsigned response_delay = 0;

  function automatic logic [PPN_W-1:0] translate(input logic [VPN_W-1:0] vpn);
    return page_map.exists(vpn) ? page_map[vpn] : default_ppn(vpn);
  endfunction

  function automatic logic [PLINE_W-1:0] physical_line(input logic [63:0] address);
    return {translate(address[SV48_VA_W-1:PAGE_OFF_W]), address[PAGE_OFF_W-1:LINE_OFF_W]};
  endfunction

  function automatic void map_page(input logic [63:0] address, input logic [PPN_W-1:0] ppn);
    page_map[address[SV48_VA_W-1:PAGE_OFF_W]] = ppn;
  endfunction

  function automatic void set_status(input logic [63:0] address, input cpf_tlb_status_e status);
    status_map[address[SV48_VA_W-1:PAGE_OFF_W]] = status;
  endfunction

  function automatic void clear();
    page_map.delete();
    status_map.delete();
    pending.delete();
    pending_due.delete();
    probe_log.delete();
  endfunction

  function automatic int unsigned count_status(input cpf_tlb_status_e status);
    int unsigned count;
    count = 0;
    foreach (probe_log[i]) if (probe_log[i].status == status) count++;
    return count;
  endfunction

  // a probe accepted at one edge is answered at the next, or response_delay edges later
  always @(posedge clk) begin
    cpf_tlb_rsp_t response;
    edge_count++;
    if (cpf_dtlb_req_valid_s10 && dtlb_cpf_req_ready_s10) begin
      response.status = status_map.exists(cpf_dtlb_req_s10.vpn) ? status_map[cpf_dtlb_req_s10.vpn] :
          TLB_HIT;
      response.ppn = (response.status == TLB_HIT) ? translate(cpf_dtlb_req_s10.vpn) : '0;
      pending.push_back(response);
      pending_due.push_back(edge_count + response_delay);
      probe_log.push_back('{vpn: cpf_dtlb_req_s10.vpn, asid: cpf_dtlb_req_s10.asid,
                          priv: cpf_dtlb_req_s10.priv, status: response.status,
                          edge_index: edge_count});
    end
    if ((pending.size() != 0) && (pending_due[0] <= edge_count)) begin
      dtlb_cpf_rsp_valid_s11 <= 1'b1;
      dtlb_cpf_rsp_s11 <= pending.pop_front();
      void'(pending_due.pop_front());
    end else begin
      dtlb_cpf_rsp_valid_s11 <= 1'b0;
      dtlb_cpf_rsp_s11 <= '0;
    end
    dtlb_cpf_req_ready_s10 <= ready_enable;
  end

endmodule
