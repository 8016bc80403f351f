module cpf_queue_demanded
  import cpf_pkg::*;
#(
    parameter int unsigned ENTRIES = QUEUE_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,
    input logic [DEMAND_LANES-1:0] filter_demanded_valid_s1,
    input logic [DEMAND_LANES-1:0][VLINE_W-1:0] filter_demanded_vline_s1,
    input logic [CTX_W-1:0] queue_demanded_ctx,
    input logic [ENTRIES-1:0] queue_demanded_live,
    input logic [ENTRIES-1:0] queue_demanded_watched,
    input logic [ENTRIES-1:0][FILTER_HASH_W-1:0] queue_demanded_hash,
    input logic [ENTRIES-1:0] queue_demanded_release,
    input logic [ENTRIES-1:0] queue_demanded_ready,
    input logic [ENTRIES-1:0] queue_demanded_presented,
    input logic queue_demanded_kill,
    output logic [ENTRIES-1:0] demanded_queue_demanded,
    output logic demanded_queue_drop_valid,
    output logic [ENTRIES-1:0] demanded_queue_drop_onehot,
    output logic [ENTRIES-1:0] demanded_queue_pick_onehot
);


  // access hash register
  // The fold of the line is registered without the context tag, which is added at the compare,
  // so the access is matched with the tag current in the compare cycle.
  logic [DEMAND_LANES-1:0] access_valid_s2;
  logic [DEMAND_LANES-1:0][FILTER_HASH_W-1:0] access_fold_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_valid_s2 <= '0;
    end else begin
      access_valid_s2 <= filter_demanded_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DEMAND_LANES; lane++) begin
      if (filter_demanded_valid_s1[lane]) begin
        access_fold_s2[lane] <= cpf_filter_hash(filter_demanded_vline_s1[lane], CTX_W'(0));
      end
    end
  end

  // compare with every watched entry
  logic [DEMAND_LANES-1:0][FILTER_HASH_W-1:0] access_hash_s2;
  logic [ENTRIES-1:0] match_s2;

  always_comb begin
    for (int lane = 0; lane < DEMAND_LANES; lane++) begin
      access_hash_s2[lane] = access_fold_s2[lane] ^ FILTER_HASH_W'(queue_demanded_ctx);
    end
    for (int i = 0; i < ENTRIES; i++) begin
      match_s2[i] = 1'b0;
      for (int lane = 0; lane < DEMAND_LANES; lane++) begin
        match_s2[i] = match_s2[i] |
            (access_valid_s2[lane] && (access_hash_s2[lane] == queue_demanded_hash[i]));
      end
      match_s2[i] = match_s2[i] && queue_demanded_watched[i];
    end
  end

  // demanded bits
  // A bit is kept only while its entry is live, and an entry is allocated only when it was free
  // for a whole cycle, so a new entry never sees the bit of the one before. The release clears the
  // bit of an entry that takes a continuation in this cycle, even when it matches now. The request
  // cancel is decoded from these bits, so they take the reset of the output flops.
  logic [ENTRIES-1:0] demanded_q;

  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      demanded_q <= '0;
    end else begin
      demanded_q <= queue_demanded_live & ~queue_demanded_release & (demanded_q | match_s2);
    end
  end

  assign demanded_queue_demanded = demanded_q & queue_demanded_live;

  // one drop a cycle, lowest-numbered entry first
  // The pick is made from flops only and the kill gates just the drop, so the late context
  // compare stays off the path that selects the dropped entry's verdict.
  logic [ENTRIES-1:0] droppable;

  always_comb begin
    droppable = demanded_queue_demanded & queue_demanded_ready & ~queue_demanded_presented;
    demanded_queue_pick_onehot = ENTRIES'(cpf_lowest_onehot(PICK_W'(droppable)));
  end

  assign demanded_queue_drop_onehot = queue_demanded_kill ? '0 : demanded_queue_pick_onehot;
  assign demanded_queue_drop_valid  = (|demanded_queue_pick_onehot) && !queue_demanded_kill;

endmodule
