module cpf_formal_detector_fifo #(
    parameter  int unsigned DEPTH         = 8,
    parameter  int unsigned WRITE_WIDTH   = 4,
    parameter  int unsigned READ_WIDTH    = 2,
    localparam int unsigned COUNT_W       = $clog2(DEPTH + 1),
    localparam int unsigned READ_COUNT_W  = $clog2(READ_WIDTH + 1),
    localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_WIDTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [WRITE_WIDTH-1:0] push_offer,
    input logic [READ_COUNT_W-1:0] pop_count
);

  // the fifo never looks at its records, so a running sequence number stands for any payload
  localparam int unsigned DATA_W = $clog2(DEPTH) + 2;

  typedef logic [DATA_W-1:0] record_t;

  record_t [WRITE_WIDTH-1:0] push_entry;
  logic [WRITE_WIDTH-1:0] push_accept;
  logic [READ_COUNT_W-1:0] ready_count;
  record_t [READ_WIDTH-1:0] head_entry;
  logic [COUNT_W-1:0] count;

  cpf_detector_fifo #(
      .DEPTH(DEPTH),
      .WRITE_WIDTH(WRITE_WIDTH),
      .READ_WIDTH(READ_WIDTH),
      .entry_t(record_t)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .push_offer(push_offer),
      .push_entry(push_entry),
      .push_accept(push_accept),
      .pop_count(pop_count),
      .ready_count(ready_count),
      .head_entry(head_entry),
      .count(count)
  );

  record_t push_sequence_q;
  record_t pop_sequence_q;
  logic [WRITE_COUNT_W-1:0] offered;
  logic [WRITE_COUNT_W-1:0] accepted;
  logic [COUNT_W-1:0] space;
  logic [WRITE_COUNT_W-1:0] expected_accepted;
  logic flush_q;

  // offered lanes number their records in lane order
  always_comb begin
    offered  = '0;
    accepted = '0;
    for (int lane = 0; lane < WRITE_WIDTH; lane++) begin
      push_entry[lane] = push_sequence_q + DATA_W'(offered);
      offered = offered + WRITE_COUNT_W'(push_offer[lane]);
      accepted = accepted + WRITE_COUNT_W'(push_accept[lane]);
    end
  end

  assign space = COUNT_W'(DEPTH) - count;
  assign expected_accepted = (32'(offered) < 32'(space)) ? offered : WRITE_COUNT_W'(space);

  // a flush discards what is stored and what is offered with it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_sequence_q <= '0;
      pop_sequence_q <= '0;
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
      push_sequence_q <= push_sequence_q + DATA_W'(accepted);
      if (flush) begin
        pop_sequence_q <= push_sequence_q + DATA_W'(accepted);
      end else begin
        pop_sequence_q <= pop_sequence_q + DATA_W'(pop_count);
      end
    end
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
    pop_ready_m : assume (pop_count <= ready_count);
  end

  always_comb begin
    if (rst_n) begin
      count_a : assert (DATA_W'(count) == push_sequence_q - pop_sequence_q);
      bound_a : assert (count <= COUNT_W'(DEPTH));
      ready_a :
      assert (32'(ready_count) == ((32'(count) < READ_WIDTH) ? 32'(count) : READ_WIDTH));
      accepted_a : assert (accepted == expected_accepted);
      accept_offered_a : assert ((push_accept & ~push_offer) == '0);
      flush_empties_a : assert (!flush_q || count == '0);
      pointers_a :
      assert (u_fifo.write_ptr_q == u_fifo.read_ptr_q + $clog2(DEPTH)'(count));
    end
  end

  // head window in order, with the stored records as the induction invariant
  for (genvar slot = 0; slot < READ_WIDTH; slot++) begin : g_head
    always_comb begin
      if (rst_n) begin
        head_a : assert (32'(ready_count) <= slot || head_entry[slot] == pop_sequence_q + DATA_W'(slot));
      end
    end
  end

  localparam int unsigned BANKS = (WRITE_WIDTH > READ_WIDTH) ? WRITE_WIDTH : READ_WIDTH;
  localparam int unsigned ROWS = DEPTH / BANKS;

  // every stored record, by its distance from the read pointer
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic [$clog2(DEPTH)-1:0] distance;

      assign distance = $clog2(DEPTH)'(row * BANKS + bank) - u_fifo.read_ptr_q;

      always_comb begin
        if (rst_n) begin
          stored_a :
          assert (count <= COUNT_W'(distance) ||
                  u_fifo.storage_q[row][bank] == pop_sequence_q + DATA_W'(distance));
        end
      end
    end
  end

endmodule
