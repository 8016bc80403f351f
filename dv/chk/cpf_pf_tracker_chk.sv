module cpf_pf_tracker_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [TRACKER_ENTRIES-1:0] valid_q,
    input cpf_track_t [TRACKER_ENTRIES-1:0] entry_q,
    input logic [TRACKER_ENTRIES-1:0][TRACKER_AGE_W-1:0] age_q,
    input logic [TRACKER_AGE_W-1:0] tracker_age,
    input logic [TRACKER_ENTRIES-1:0] fill_match,
    input logic alloc_refused,
    input logic alloc_write,
    input logic alloc_merge,
    input logic [5:0] flushed_backlog_q
);

  logic line_twice;

  always_comb begin
    line_twice = 1'b0;
    for (int i = 0; i < TRACKER_ENTRIES; i++) begin
      for (int j = i + 1; j < TRACKER_ENTRIES; j++) begin
        line_twice = line_twice |
            (valid_q[i] && valid_q[j] && (entry_q[i].pline == entry_q[j].pline));
      end
    end
  end

  // one live entry per physical line
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fill_match));

  // refused only when every entry is live
  assert property (@(posedge clk) disable iff (!rst_n) alloc_refused |-> (&valid_q));

  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_write && alloc_merge));

  // no entry outlives its age limit while the limit is steady
  for (genvar i = 0; i < TRACKER_ENTRIES; i++) begin : g_age
    assert property (@(posedge clk) disable iff (!rst_n) $stable(
        tracker_age
    ) && valid_q[i] |-> age_q[i] <= tracker_age);
  end

  assert property (@(posedge clk) disable iff (!rst_n) flushed_backlog_q < 6'd16);

endmodule

bind cpf_pf_tracker cpf_pf_tracker_chk u_pf_tracker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid_q(valid_q),
    .entry_q(entry_q),
    .age_q(age_q),
    .tracker_age(regs_all_cfg.tracker_age),
    .fill_match(fill_match),
    .alloc_refused(alloc_refused),
    .alloc_write(alloc_write),
    .alloc_merge(alloc_merge),
    .flushed_backlog_q(flushed_backlog_q)
);
