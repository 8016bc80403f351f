module cpf_detector_fifo #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WRITE_WIDTH = 8,
    parameter int unsigned READ_WIDTH = 4,
    parameter type entry_t = logic,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_WIDTH + 1),
    localparam int unsigned READ_COUNT_W = $clog2(READ_WIDTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [WRITE_WIDTH-1:0] push_offer,
    input entry_t [WRITE_WIDTH-1:0] push_entry,
    output logic [WRITE_WIDTH-1:0] push_accept,
    input logic [READ_COUNT_W-1:0] pop_count,
    output logic [READ_COUNT_W-1:0] ready_count,
    output entry_t [READ_WIDTH-1:0] head_entry,
    output logic [COUNT_W-1:0] count
);

  entry_t [DEPTH-1:0] storage_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [WRITE_WIDTH-1:0][PTR_W-1:0] push_slot;
  logic [WRITE_COUNT_W-1:0] push_count;
  logic [COUNT_W-1:0] space;

  // occupancy
  assign count = count_q;
  assign space = COUNT_W'(DEPTH) - count_q;
  assign ready_count = (count_q >= COUNT_W'(READ_WIDTH)) ? READ_COUNT_W'(READ_WIDTH) :
      READ_COUNT_W'(count_q);

  // offered lanes take consecutive slots in lane order, and those past the free space are refused.
  always_comb begin
    for (int i = 0; i < WRITE_WIDTH; i++) begin
      logic [WRITE_COUNT_W-1:0] rank;

      rank = WRITE_COUNT_W'($countones(push_offer & ((WRITE_WIDTH'(1) << i) - 1'b1)));
      push_accept[i] = push_offer[i] && ((COUNT_W + 1)'(rank) < (COUNT_W + 1)'(space));
      push_slot[i] = write_ptr_q + PTR_W'(rank);
    end
    push_count = WRITE_COUNT_W'($countones(push_accept));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (flush) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PTR_W'(push_count);
      read_ptr_q <= read_ptr_q + PTR_W'(pop_count);
      count_q <= count_q + COUNT_W'(push_count) - COUNT_W'(pop_count);
    end
  end

  // storage
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    logic   write_enable;
    entry_t write_data;

    always_comb begin
      write_enable = 1'b0;
      write_data   = '0;
      for (int i = 0; i < WRITE_WIDTH; i++) begin
        if (push_accept[i] && (push_slot[i] == PTR_W'(e))) begin
          write_enable = 1'b1;
          write_data   = write_data | push_entry[i];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (write_enable && !flush) begin
        storage_q[e] <= write_data;
      end
    end
  end

  // head window
  for (genvar k = 0; k < READ_WIDTH; k++) begin : g_head
    assign head_entry[k] = storage_q[read_ptr_q+PTR_W'(k)];
  end

endmodule
