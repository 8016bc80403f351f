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

  // slot s sits in bank s mod BANKS, row s / BANKS, so the consecutive slots written or read
  // in one cycle always fall in distinct banks
  localparam int unsigned BANKS = (WRITE_WIDTH > READ_WIDTH) ? WRITE_WIDTH : READ_WIDTH;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROWS = DEPTH / BANKS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if ((BANKS & (BANKS - 1)) != 0 || (DEPTH % BANKS) != 0 || ROWS < 2) begin : g_shape_check
    $error("cpf_detector_fifo: DEPTH must be a multiple of at least two power-of-two banks");
  end

  entry_t [ROWS-1:0][BANKS-1:0] storage_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [WRITE_WIDTH-1:0][BANK_W-1:0] push_bank;
  logic [WRITE_COUNT_W-1:0] push_count;
  logic [COUNT_W-1:0] space;

  logic [BANK_W-1:0] write_bank_base;
  logic [ROW_W-1:0] write_row_base;
  logic [BANK_W-1:0] read_bank_base;
  logic [ROW_W-1:0] read_row_base;

  logic [BANKS-1:0] bank_write;
  entry_t [BANKS-1:0] bank_write_data;
  logic [BANKS-1:0][ROW_W-1:0] bank_write_row;
  logic [BANKS-1:0][ROW_W-1:0] bank_read_row;
  entry_t [BANKS-1:0] bank_read_data;

  assign write_bank_base = write_ptr_q[BANK_W-1:0];
  assign write_row_base = ROW_W'(write_ptr_q >> BANK_W);
  assign read_bank_base = read_ptr_q[BANK_W-1:0];
  assign read_row_base = ROW_W'(read_ptr_q >> BANK_W);

  // occupancy
  assign count = count_q;
  assign space = COUNT_W'(DEPTH) - count_q;
  assign ready_count = (count_q >= COUNT_W'(READ_WIDTH)) ? READ_COUNT_W'(READ_WIDTH) :
      READ_COUNT_W'(count_q);

  // offered lanes take consecutive slots in lane order, and those past the free space are refused
  always_comb begin
    for (int i = 0; i < WRITE_WIDTH; i++) begin
      logic [WRITE_COUNT_W-1:0] rank;

      rank = WRITE_COUNT_W'($countones(push_offer & ((WRITE_WIDTH'(1) << i) - 1'b1)));
      push_accept[i] = push_offer[i] && ((COUNT_W + 1)'(rank) < (COUNT_W + 1)'(space));
      push_bank[i] = write_bank_base + BANK_W'(rank);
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

  // bank write ports, at most one accepted lane lands in each bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_write[b] = 1'b0;
      bank_write_data[b] = '0;
      for (int i = 0; i < WRITE_WIDTH; i++) begin
        if (push_accept[i] && (push_bank[i] == BANK_W'(b))) begin
          bank_write[b] = 1'b1;
          bank_write_data[b] = bank_write_data[b] | push_entry[i];
        end
      end
      bank_write_row[b] = write_row_base + ROW_W'(BANK_W'(b) < write_bank_base);
      bank_read_row[b]  = read_row_base + ROW_W'(BANK_W'(b) < read_bank_base);
    end
  end

  // storage
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      always_ff @(posedge clk) begin
        if (bank_write[b] && (bank_write_row[b] == ROW_W'(r)) && !flush) begin
          storage_q[r][b] <= bank_write_data[b];
        end
      end
    end

    assign bank_read_data[b] = storage_q[bank_read_row[b]][b];
  end

  // head window, rotated from the bank of the read pointer
  for (genvar k = 0; k < READ_WIDTH; k++) begin : g_head
    assign head_entry[k] = bank_read_data[read_bank_base+BANK_W'(k)];
  end

endmodule
