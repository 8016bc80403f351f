module cpf_formal_pf_tracker
  import cpf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cpf_cfg_t regs_all_cfg,
    input cpf_control_t ingest_all_control_s2,
    input logic extractor_tracker_lookup_valid_s1,
    input logic [PLINE_W-1:0] extractor_tracker_pline_s1,
    input logic queue_tracker_alloc_valid_s12,
    input cpf_track_t queue_tracker_alloc_s12
);

  logic tracker_extractor_hit_s1;
  cpf_track_t tracker_extractor_entry_s1;
  logic [TRACKER_ENTRIES-1:0] tracker_queue_valid_s11;
  logic [TRACKER_ENTRIES-1:0][PLINE_W-1:0] tracker_queue_pline_s11;
  logic tracker_queue_alloc_ready_s12;
  cpf_events_t tracker_regs_events;

  cpf_pf_tracker u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingest_all_control_s2(ingest_all_control_s2),
      .extractor_tracker_lookup_valid_s1(extractor_tracker_lookup_valid_s1),
      .extractor_tracker_pline_s1(extractor_tracker_pline_s1),
      .tracker_extractor_hit_s1(tracker_extractor_hit_s1),
      .tracker_extractor_entry_s1(tracker_extractor_entry_s1),
      .tracker_queue_valid_s11(tracker_queue_valid_s11),
      .tracker_queue_pline_s11(tracker_queue_pline_s11),
      .queue_tracker_alloc_valid_s12(queue_tracker_alloc_valid_s12),
      .queue_tracker_alloc_s12(queue_tracker_alloc_s12),
      .tracker_queue_alloc_ready_s12(tracker_queue_alloc_ready_s12),
      .tracker_regs_events(tracker_regs_events)
  );

  logic [TRACKER_ENTRIES-1:0] valid;
  logic [TRACKER_ENTRIES-1:0][PLINE_W-1:0] entry_pline;
  logic [TRACKER_ENTRIES-1:0] line_live;
  logic [TRACKER_ENTRIES-1:0] stored_live;
  logic alloc_taken_q;
  logic [PLINE_W-1:0] alloc_pline_q;

  assign valid = u_tracker.valid_q;

  always_comb begin
    for (int index = 0; index < TRACKER_ENTRIES; index++) begin
      entry_pline[index] = u_tracker.entry_q[index].pline;
      line_live[index]   = valid[index] && (entry_pline[index] == extractor_tracker_pline_s1);
      stored_live[index] = valid[index] && (entry_pline[index] == alloc_pline_q);
    end
  end

  // an allocation that is neither stale nor refused must leave its line live
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_taken_q <= 1'b0;
    end else begin
      alloc_taken_q <= u_tracker.alloc_write || u_tracker.alloc_merge;
    end
  end

  always_ff @(posedge clk) begin
    alloc_pline_q <= queue_tracker_alloc_s12.pline;
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      reset_first_m : assume (!rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      fill_hit_a :
      assert (tracker_extractor_hit_s1 == (extractor_tracker_lookup_valid_s1 && line_live != '0));
      check_view_a :
      assert (tracker_queue_valid_s11 == valid && tracker_queue_pline_s11 == entry_pline);
      fill_hit_single_a : assert ($countones(line_live) <= 1);
      refused_when_full_a : assert (!u_tracker.alloc_refused || valid == '1);
      ready_a : assert (tracker_queue_alloc_ready_s12 == (valid != '1));
      alloc_kept_a : assert (!alloc_taken_q || stored_live != '0);
    end
  end

  for (genvar first = 0; first < TRACKER_ENTRIES; first++) begin : g_first
    for (genvar second = first + 1; second < TRACKER_ENTRIES; second++) begin : g_second
      always_comb begin
        if (rst_n) begin
          line_once_a :
          assert (!(valid[first] && valid[second]) || entry_pline[first] != entry_pline[second]);
        end
      end
    end
  end

endmodule
