module cpf_tb_directed_l1
  import cpf_pkg::*;
  import cpf_tb_directed_pkg::*;
(
    input logic clk,

    input logic cpf_l1_req_valid_s12,
    output logic l1_cpf_req_ready_s12,
    input cpf_request_t cpf_l1_req_s12,
    input logic cpf_l1_req_cancel_s12,

    output logic l1_cpf_fill_valid_s0,
    output cpf_fill_t l1_cpf_fill_s0
);

  typedef enum logic [1:0] {
    READY_ALWAYS,
    READY_NEVER,
    READY_RANDOM
  } ready_mode_e;

  typedef struct packed {
    cpf_fill_t beat;
    longint unsigned due_edge;
  } scheduled_t;

  // physical memory in 8-byte words, zero where never written
  logic [63:0] memory[logic [PA_W-4:0]];

  ready_mode_e ready_mode = READY_ALWAYS;
  int unsigned ready_percent = 50;
  logic auto_fill = 1'b1;
  int unsigned fill_delay = 20;

  transfer_t transfers[$];
  scheduled_t fills[$];
  longint unsigned fill_edges[$];
  logic [PLINE_W-1:0] fill_lines[$];
  cpf_fill_t fill_log[$];

  // requester and load ID of the prefetch that brought each line
  cpf_requester_e line_requester[logic [PLINE_W-1:0]];
  logic [REQUEST_ID_W-1:0] line_load_id[logic [PLINE_W-1:0]];
  longint unsigned edge_count;
  longint unsigned present_edge;
  logic waiting;

  function automatic void write_word(input logic [PA_W-1:0] address, input logic [63:0] value);
    memory[address[PA_W-1:3]] = value;
  endfunction

  function automatic logic [LINE_W-1:0] line_data(input logic [PLINE_W-1:0] pline);
    logic [LINE_W-1:0] data;
    logic [  PA_W-4:0] word_address;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      word_address   = {pline, 3'(w)};
      data[64*w+:64] = memory.exists(word_address) ? memory[word_address] : '0;
    end
    return data;
  endfunction

  function automatic cpf_fill_t demand_beat(
      input logic [PLINE_W-1:0] pline, input logic [LINE_OFF_W-1:0] offset,
      input logic [CPC_W-1:0] cpc, input logic [ASID_W-1:0] asid, input logic [PRIV_W-1:0] priv);
    cpf_fill_t beat;
    beat = '0;
    beat.data = line_data(pline);
    beat.pline = pline;
    beat.demand = 1'b1;
    beat.source = FILL_FROM_MEMORY;
    beat.offset = offset;
    beat.cpc = cpc;
    beat.asid = asid;
    beat.priv = priv;
    return beat;
  endfunction

  function automatic cpf_fill_t prefetch_beat(input logic [PLINE_W-1:0] pline,
                                              input cpf_requester_e requester);
    cpf_fill_t beat;
    beat = '0;
    beat.data = line_data(pline);
    beat.pline = pline;
    beat.prefetched = 1'b1;
    beat.requester = requester;
    beat.source = FILL_FROM_MEMORY;
    return beat;
  endfunction

  // a demand target merged into the MSHR of a prefetch
  function automatic cpf_fill_t merged_beat(
      input logic [PLINE_W-1:0] pline, input logic [LINE_OFF_W-1:0] offset,
      input logic [CPC_W-1:0] cpc, input logic [ASID_W-1:0] asid, input logic [PRIV_W-1:0] priv);
    cpf_fill_t beat;
    beat = demand_beat(pline, offset, cpc, asid, priv);
    beat.prefetched = line_requester.exists(pline);
    beat.requester = beat.prefetched ? line_requester[pline] : REQ_CORR_DEMAND;
    return beat;
  endfunction

  function automatic cpf_feedback_t feedback_event(input logic [PLINE_W-1:0] pline,
                                                   input cpf_feedback_kind_e kind);
    cpf_feedback_t event_out;
    event_out.kind = kind;
    event_out.requester = line_requester.exists(pline) ? line_requester[pline] : REQ_CORR_DEMAND;
    event_out.load_id = line_load_id.exists(pline) ? line_load_id[pline] : '0;
    return event_out;
  endfunction

  // beats leave in order, one a cycle, each no earlier than its due edge
  function automatic void push_fill(input cpf_fill_t beat, input int unsigned delay);
    fills.push_back('{beat: beat, due_edge: edge_count + delay});
  endfunction

  // a beat that falls due before those already waiting overtakes them
  function automatic void insert_fill(input cpf_fill_t beat, input int unsigned delay);
    longint unsigned due;
    int position;
    due = edge_count + delay;
    position = fills.size();
    while ((position > 0) && (fills[position-1].due_edge > due)) position--;
    fills.insert(position, '{beat: beat, due_edge: due});
  endfunction

  function automatic void clear();
    transfers.delete();
    fills.delete();
    fill_edges.delete();
    fill_lines.delete();
    fill_log.delete();
    line_requester.delete();
    line_load_id.delete();
  endfunction

  function automatic int unsigned issued_count();
    int unsigned count;
    count = 0;
    foreach (transfers[i]) if (!transfers[i].cancel) count++;
    return count;
  endfunction

  task automatic wait_fills_sent();
    while (fills.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  always @(posedge clk) begin
    logic ready_next;
    cpf_fill_t beat;

    edge_count <= edge_count + 1;

    if (cpf_l1_req_valid_s12 && !waiting) present_edge = edge_count + 1;
    if (cpf_l1_req_valid_s12 && l1_cpf_req_ready_s12) begin
      transfers.push_back('{pline: cpf_l1_req_s12.pline, level: cpf_l1_req_s12.level,
                          requester: cpf_l1_req_s12.requester, load_id: cpf_l1_req_s12.load_id,
                          asid: cpf_l1_req_s12.asid, cancel: cpf_l1_req_cancel_s12,
                          present_edge: present_edge, accept_edge: edge_count + 1});
      if (!cpf_l1_req_cancel_s12) begin
        line_requester[cpf_l1_req_s12.pline] = cpf_l1_req_s12.requester;
        line_load_id[cpf_l1_req_s12.pline]   = cpf_l1_req_s12.load_id;
      end
      if (auto_fill && !cpf_l1_req_cancel_s12 && (cpf_l1_req_s12.level == LEVEL_L1)) begin
        push_fill(prefetch_beat(cpf_l1_req_s12.pline, cpf_l1_req_s12.requester), fill_delay);
      end
    end
    waiting = cpf_l1_req_valid_s12 && !l1_cpf_req_ready_s12;

    case (ready_mode)
      READY_ALWAYS: ready_next = 1'b1;
      READY_NEVER: ready_next = 1'b0;
      default: ready_next = ($urandom_range(99) < ready_percent);
    endcase
    l1_cpf_req_ready_s12 <= ready_next;

    // the beat driven now is sampled at the next edge
    if ((fills.size() != 0) && (fills[0].due_edge <= edge_count)) begin
      beat = fills.pop_front().beat;
      if (beat.demand == 1'b0) beat.data = line_data(beat.pline);
      l1_cpf_fill_valid_s0 <= 1'b1;
      l1_cpf_fill_s0 <= beat;
      fill_edges.push_back(edge_count + 2);
      fill_lines.push_back(beat.pline);
      fill_log.push_back(beat);
    end else begin
      l1_cpf_fill_valid_s0 <= 1'b0;
      l1_cpf_fill_s0 <= '0;
    end
  end

endmodule
