module cpf_queue_probe
  import cpf_pkg::*;
#(
    parameter int unsigned ENTRIES = QUEUE_ENTRIES,
    parameter int unsigned PROBE_SLOTS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,
    input logic [ENTRIES-1:0] queue_probe_killed,
    input logic queue_probe_load,
    input logic [$clog2(ENTRIES)-1:0] queue_probe_index,
    input cpf_tlb_req_t queue_probe_req,
    input logic [PAGE_OFF_W-LINE_OFF_W-1:0] queue_probe_line,
    output logic probe_queue_room,
    output logic probe_queue_check_s10,
    output logic [$clog2(ENTRIES)-1:0] probe_queue_index_s10,
    output logic [PAGE_OFF_W-LINE_OFF_W-1:0] probe_queue_line_s10,
    output logic probe_dtlb_req_valid_s10,
    input logic dtlb_probe_req_ready_s10,
    output cpf_tlb_req_t probe_dtlb_req_s10,
    input logic dtlb_probe_rsp_valid_s11,
    output logic [$clog2(ENTRIES)-1:0] probe_queue_response_index_s11,
    output logic probe_queue_response_live_s11
);

  localparam int unsigned ENTRY_IDX_W = $clog2(ENTRIES);
  localparam int unsigned SLOT_PTR_W = $clog2(PROBE_SLOTS);
  localparam int unsigned SLOT_COUNT_W = $clog2(PROBE_SLOTS + 1);
  localparam int unsigned PAGE_LINE_W = PAGE_OFF_W - LINE_OFF_W;

  logic probe_valid_q;
  logic probe_live_q;
  logic probe_first_q;
  logic [PAGE_LINE_W-1:0] probe_line_q;
  logic [ENTRY_IDX_W-1:0] probe_index_q;
  cpf_tlb_req_t probe_req_q;
  logic [PROBE_SLOTS-1:0][ENTRY_IDX_W-1:0] slot_index_q;
  logic [PROBE_SLOTS-1:0] slot_live_q;
  logic [SLOT_PTR_W-1:0] slot_head_q;
  logic [SLOT_PTR_W-1:0] slot_tail_q;
  logic [SLOT_COUNT_W-1:0] slot_count_q;
  logic probe_accept;
  logic [SLOT_COUNT_W-1:0] slot_count_next;

  // a probe is loaded only when a slot is sure to be free once the dtlb takes it
  assign probe_accept = probe_valid_q && dtlb_probe_req_ready_s10;
  assign slot_count_next = slot_count_q + SLOT_COUNT_W'(probe_accept) -
      SLOT_COUNT_W'(dtlb_probe_rsp_valid_s11);
  assign probe_queue_room = (!probe_valid_q || probe_accept) &&
      (slot_count_next < SLOT_COUNT_W'(PROBE_SLOTS));

  // the probe valid drives the port, so it takes the reset of the output flops
  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      probe_valid_q <= 1'b0;
    end else if (queue_probe_load && probe_queue_room) begin
      probe_valid_q <= 1'b1;
    end else if (probe_accept) begin
      probe_valid_q <= 1'b0;
    end
  end

  // a probe whose entry is dropped stays presented and its response is discarded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_live_q  <= 1'b0;
      probe_first_q <= 1'b0;
      probe_index_q <= '0;
      slot_index_q  <= '0;
      slot_live_q   <= '0;
      slot_head_q   <= '0;
      slot_tail_q   <= '0;
      slot_count_q  <= '0;
    end else begin
      for (int k = 0; k < PROBE_SLOTS; k++) begin
        slot_live_q[k] <= slot_live_q[k] && !queue_probe_killed[slot_index_q[k]];
      end
      if (probe_accept) begin
        slot_index_q[slot_tail_q] <= probe_index_q;
        slot_live_q[slot_tail_q] <= probe_live_q && !queue_probe_killed[probe_index_q];
        slot_tail_q <= slot_tail_q + 1'b1;
      end
      if (dtlb_probe_rsp_valid_s11) begin
        slot_head_q <= slot_head_q + 1'b1;
      end
      slot_count_q <= slot_count_next;

      if (queue_probe_load && probe_queue_room) begin
        probe_live_q  <= 1'b1;
        probe_first_q <= 1'b1;
        probe_index_q <= queue_probe_index;
      end else begin
        probe_first_q <= 1'b0;
        if (queue_probe_killed[probe_index_q]) begin
          probe_live_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_probe_load && probe_queue_room) begin
      probe_req_q  <= queue_probe_req;
      probe_line_q <= queue_probe_line;
    end
  end

  assign probe_dtlb_req_valid_s10 = probe_valid_q;
  assign probe_dtlb_req_s10 = probe_req_q;

  // the line filters are matched once, in the first cycle of the probe
  assign probe_queue_check_s10 = probe_first_q && probe_live_q;
  assign probe_queue_index_s10 = probe_index_q;
  assign probe_queue_line_s10 = probe_line_q;

  assign probe_queue_response_index_s11 = slot_index_q[slot_head_q];
  assign probe_queue_response_live_s11 = slot_live_q[slot_head_q];

endmodule
