module cpf_pf_tracker_chk
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [TRACKER_ENTRIES-1:0] valid_q,
    input logic [TRACKER_ENTRIES-1:0][PLINE_W-1:0] entry_pline,
    input logic [TRACKER_ENTRIES-1:0][TRACKER_AGE_W-5:0] age_q,
    input logic [TRACKER_AGE_W-1:0] tracker_age,
    input logic [TRACKER_ENTRIES-1:0] fill_match,
    input logic [TRACKER_ENTRIES-1:0] entry_expired,
    input logic [TRACKER_ENTRIES-1:0] free_onehot,
    input logic [TRACKER_ENTRIES-1:0] merge_match,
    input logic queue_tracker_alloc_valid_s12,
    input cpf_track_t queue_tracker_alloc_s12,
    input logic alloc_refused,
    input logic alloc_write,
    input logic alloc_merge,
    input logic [5:0] flushed_backlog_q,
    input cpf_control_t control,
    input logic [CTX_W-1:0] control_ctx_q,
    input logic [PRIV_W-1:0] control_priv_q
);

  logic line_twice;

  always_comb begin
    line_twice = 1'b0;
    for (int i = 0; i < TRACKER_ENTRIES; i++) begin
      for (int j = i + 1; j < TRACKER_ENTRIES; j++) begin
        line_twice = line_twice | (valid_q[i] && valid_q[j] && (entry_pline[i] == entry_pline[j]));
      end
    end
  end

  // Entries keep no context, which holds only while every live entry was allocated under the
  // tag and privilege registered from the cycle before.
  logic [TRACKER_ENTRIES-1:0][CTX_W-1:0] shadow_ctx;
  logic [TRACKER_ENTRIES-1:0][PRIV_W-1:0] shadow_priv;
  logic context_stale;

  always_ff @(posedge clk) begin
    for (int i = 0; i < TRACKER_ENTRIES; i++) begin
      if (alloc_write && free_onehot[i]) begin
        shadow_ctx[i]  <= queue_tracker_alloc_s12.ctx;
        shadow_priv[i] <= queue_tracker_alloc_s12.priv;
      end
    end
  end

  always_comb begin
    context_stale = 1'b0;
    for (int i = 0; i < TRACKER_ENTRIES; i++) begin
      context_stale = context_stale | (valid_q[i] &&
          ((shadow_ctx[i] != control_ctx_q) || (shadow_priv[i] != control_priv_q)));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !context_stale);

  // one live entry per physical line
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fill_match));

  // refused only when every entry is live
  assert property (@(posedge clk) disable iff (!rst_n) alloc_refused |-> (&valid_q));

  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_write && alloc_merge));

  // lifetime in cycles against the 16-cycle age units, while the limit is steady
  int unsigned life[TRACKER_ENTRIES];
  int unsigned age_steady;
  int unsigned age_steady_q;
  int unsigned age_units;
  logic age_settled;

  assign age_units = int'(tracker_age[TRACKER_AGE_W-1:4]);

  logic [TRACKER_AGE_W-1:0] tracker_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_steady_q <= 0;
    end else begin
      age_steady_q <= age_steady + 1;
    end
  end

  // The count restarts in the cycle in which a new limit is first seen, not one edge later,
  // so no property pairs the new limit with the old count.
  assign age_steady  = (tracker_age != tracker_age_q) ? 0 : age_steady_q;

  // A lower limit expires live entries only at the next tick of the age timer, which can be
  // up to 16 cycles after the limit changes. The bound on the age waits until a tick has
  // surely passed.
  assign age_settled = age_steady >= 16;

  always @(posedge clk) begin
    tracker_age_q <= tracker_age;
    for (int i = 0; i < TRACKER_ENTRIES; i++) begin
      if ((alloc_write && free_onehot[i]) || (alloc_merge && merge_match[i])) begin
        life[i] <= 0;
      end else if (valid_q[i]) begin
        life[i] <= life[i] + 1;
      end
    end
  end

  for (genvar i = 0; i < TRACKER_ENTRIES; i++) begin : g_age
    assert property (@(posedge clk) disable iff (!rst_n)
                     age_settled && valid_q[i] |-> age_q[i] <= tracker_age[TRACKER_AGE_W-1:4]);

    assert property (@(posedge clk) disable iff (!rst_n)
                     valid_q[i] && age_steady > life[i] |-> life[i] < 16 * age_units + 16);

    assert property (@(posedge clk) disable iff (!rst_n)
                     entry_expired[i] && age_steady > life[i] |-> life[i] >= 16 * age_units);
  end

  // every allocation brings a trigger, and a friendly trigger brings its words
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_tracker_alloc_valid_s12 &&
                       queue_tracker_alloc_s12.trigger.kind == TRACK_FRIENDLY |->
                       queue_tracker_alloc_s12.trigger.detail.friendly.word_mask != '0);

  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_tracker_alloc_valid_s12 &&
                       queue_tracker_alloc_s12.trigger.kind == TRACK_HOP |->
                       queue_tracker_alloc_s12.trigger.detail.hop.budget != '0);

  assert property (@(posedge clk) disable iff (!rst_n) flushed_backlog_q < 6'd16);

endmodule

bind cpf_pf_tracker cpf_pf_tracker_chk u_pf_tracker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid_q(valid_q),
    .entry_pline({
      entry_q[15].pline,
      entry_q[14].pline,
      entry_q[13].pline,
      entry_q[12].pline,
      entry_q[11].pline,
      entry_q[10].pline,
      entry_q[9].pline,
      entry_q[8].pline,
      entry_q[7].pline,
      entry_q[6].pline,
      entry_q[5].pline,
      entry_q[4].pline,
      entry_q[3].pline,
      entry_q[2].pline,
      entry_q[1].pline,
      entry_q[0].pline
    }),
    .control(ingest_all_control_s2),
    .control_ctx_q(control_ctx_q),
    .control_priv_q(control_priv_q),
    .age_q(age_q),
    .tracker_age(regs_all_cfg.tracker_age),
    .fill_match(fill_match),
    .entry_expired(entry_expired),
    .free_onehot(free_onehot),
    .merge_match(merge_match),
    .queue_tracker_alloc_valid_s12(queue_tracker_alloc_valid_s12),
    .queue_tracker_alloc_s12(queue_tracker_alloc_s12),
    .alloc_refused(alloc_refused),
    .alloc_write(alloc_write),
    .alloc_merge(alloc_merge),
    .flushed_backlog_q(flushed_backlog_q)
);
