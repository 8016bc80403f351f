// Stands in for the RTL cpf_top around the synthesized netlist, whose top
// module is renamed cpf_top_netlist, so the directed testbench runs unchanged.
// The netlist is built at the default parameters only.
module cpf_top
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
    output logic cpf_dtlb_req_valid_s10,
    input logic dtlb_cpf_req_ready_s10,
    output cpf_tlb_req_t cpf_dtlb_req_s10,
    input logic dtlb_cpf_rsp_valid_s11,
    input cpf_tlb_rsp_t dtlb_cpf_rsp_s11,

    // prefetch request
    output logic cpf_l1_req_valid_s12,
    input logic l1_cpf_req_ready_s12,
    output cpf_request_t cpf_l1_req_s12,
    output logic cpf_l1_req_cancel_s12,

    // feedback
    input logic l1_cpf_feedback_valid_s0,
    input cpf_feedback_t l1_cpf_feedback_s0,
    input logic l2_cpf_feedback_valid_s0,
    input cpf_feedback_t l2_cpf_feedback_s0,
    input logic [PRESSURE_W-1:0] mem_cpf_pressure_s0,

    // apb3 slave
    input logic apb_cpf_psel_s0,
    input logic apb_cpf_penable_s0,
    input logic apb_cpf_pwrite_s0,
    input logic [APB_ADDR_W-1:0] apb_cpf_paddr_s0,
    input logic [APB_DATA_W-1:0] apb_cpf_pwdata_s0,
    output logic [APB_DATA_W-1:0] cpf_apb_prdata_s0,
    output logic cpf_apb_pready_s0,
    output logic cpf_apb_pslverr_s0
);

  initial begin
    if ((COMMIT_WIDTH != COMMIT_WIDTH_DEFAULT) || (CT_ENTRIES != CT_ENTRIES_DEFAULT) ||
        (NODE_ENTRIES != NODE_ENTRIES_DEFAULT)) begin
      $fatal(1, "the netlist is synthesized at the default parameters only");
    end
  end

  cpf_top_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .core_cpf_commit_valid_s0(core_cpf_commit_valid_s0),
      .core_cpf_commit_s0(core_cpf_commit_s0),
      .l1_cpf_demand_valid_s0(l1_cpf_demand_valid_s0),
      .l1_cpf_demand_s0(l1_cpf_demand_s0),
      .l1_cpf_fill_valid_s0(l1_cpf_fill_valid_s0),
      .l1_cpf_fill_s0(l1_cpf_fill_s0),
      .cpf_dtlb_req_valid_s10(cpf_dtlb_req_valid_s10),
      .dtlb_cpf_req_ready_s10(dtlb_cpf_req_ready_s10),
      .cpf_dtlb_req_s10(cpf_dtlb_req_s10),
      .dtlb_cpf_rsp_valid_s11(dtlb_cpf_rsp_valid_s11),
      .dtlb_cpf_rsp_s11(dtlb_cpf_rsp_s11),
      .cpf_l1_req_valid_s12(cpf_l1_req_valid_s12),
      .l1_cpf_req_ready_s12(l1_cpf_req_ready_s12),
      .cpf_l1_req_s12(cpf_l1_req_s12),
      .cpf_l1_req_cancel_s12(cpf_l1_req_cancel_s12),
      .l1_cpf_feedback_valid_s0(l1_cpf_feedback_valid_s0),
      .l1_cpf_feedback_s0(l1_cpf_feedback_s0),
      .l2_cpf_feedback_valid_s0(l2_cpf_feedback_valid_s0),
      .l2_cpf_feedback_s0(l2_cpf_feedback_s0),
      .mem_cpf_pressure_s0(mem_cpf_pressure_s0),
      .apb_cpf_psel_s0(apb_cpf_psel_s0),
      .apb_cpf_penable_s0(apb_cpf_penable_s0),
      .apb_cpf_pwrite_s0(apb_cpf_pwrite_s0),
      .apb_cpf_paddr_s0(apb_cpf_paddr_s0),
      .apb_cpf_pwdata_s0(apb_cpf_pwdata_s0),
      .cpf_apb_prdata_s0(cpf_apb_prdata_s0),
      .cpf_apb_pready_s0(cpf_apb_pready_s0),
      .cpf_apb_pslverr_s0(cpf_apb_pslverr_s0)
  );

endmodule
