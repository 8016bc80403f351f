module cpf_tb_directed_apb
  import cpf_pkg::*;
(
    input logic clk,

    output logic apb_cpf_psel_s0,
    output logic apb_cpf_penable_s0,
    output logic apb_cpf_pwrite_s0,
    output logic [APB_ADDR_W-1:0] apb_cpf_paddr_s0,
    output logic [APB_DATA_W-1:0] apb_cpf_pwdata_s0,
    input logic [APB_DATA_W-1:0] cpf_apb_prdata_s0,
    input logic cpf_apb_pready_s0,
    input logic cpf_apb_pslverr_s0
);

  longint unsigned edge_count;
  longint unsigned complete_edge;
  int unsigned wait_cycles;
  logic busy;

  always @(posedge clk) edge_count <= edge_count + 1;

  task automatic idle();
    apb_cpf_psel_s0 <= 1'b0;
    apb_cpf_penable_s0 <= 1'b0;
    apb_cpf_pwrite_s0 <= 1'b0;
    apb_cpf_paddr_s0 <= '0;
    apb_cpf_pwdata_s0 <= '0;
  endtask

  // setup phase from the next edge, access phase until PREADY
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] offset,
                          input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                          output logic slverr);
    while (busy) @(posedge clk);
    busy = 1'b1;
    @(posedge clk);
    apb_cpf_psel_s0 <= 1'b1;
    apb_cpf_penable_s0 <= 1'b0;
    apb_cpf_pwrite_s0 <= write;
    apb_cpf_paddr_s0 <= offset;
    apb_cpf_pwdata_s0 <= wdata;
    @(posedge clk);
    apb_cpf_penable_s0 <= 1'b1;
    wait_cycles = 0;
    forever begin
      @(posedge clk);
      if (cpf_apb_pready_s0) break;
      wait_cycles++;
    end
    rdata = cpf_apb_prdata_s0;
    slverr = cpf_apb_pslverr_s0;
    complete_edge = edge_count + 1;
    idle();
    busy = 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] offset, input logic [APB_DATA_W-1:0] data,
                       output logic slverr);
    logic [APB_DATA_W-1:0] unused;
    transfer(1'b1, offset, data, unused, slverr);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] offset, output logic [APB_DATA_W-1:0] data,
                      output logic slverr);
    transfer(1'b0, offset, '0, data, slverr);
  endtask

  initial begin
    busy = 1'b0;
    idle();
  end

endmodule
