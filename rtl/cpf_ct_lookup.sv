module cpf_ct_lookup
  import cpf_pkg::*;
#(
    parameter int unsigned CT_ENTRIES = CT_ENTRIES_DEFAULT,
    parameter bit SEARCH = 1'b1,
    parameter bit BY_INDEX = 1'b0,
    parameter bit FULL_KEY = 1'b1,
    parameter int unsigned PAYLOAD_W = 1
) (
    input logic lookup_valid,
    input cpf_ct_lookup_t lookup_request,
    input logic [CT_ENTRIES-1:0] table_live,
    input cpf_ct_key_t [CT_ENTRIES-1:0] table_key,
    input logic [CT_ENTRIES-1:0][PAYLOAD_W-1:0] table_payload,
    output logic lookup_hit,
    output logic lookup_multiple,
    output logic [CT_IDX_W-1:0] lookup_index,
    output logic [CT_ENTRIES-1:0] lookup_match,
    output logic [CT_ENTRIES-1:0] lookup_select,
    output logic [PAYLOAD_W-1:0] lookup_payload
);

  localparam int unsigned SETS = CT_ENTRIES / CT_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = $clog2(CT_WAYS);
  localparam int unsigned IDX_W = SET_W + WAY_W;

  logic index_in_range;
  logic [CT_ENTRIES-1:0] index_select;

  // FULL_KEY=0 leaves out the PC tag, because a fill carries none
  function automatic logic key_equal(input cpf_ct_key_t entry_key, input cpf_ct_key_t key);
    logic equal;
    equal = entry_key.cpc == key.cpc && entry_key.ctx == key.ctx && entry_key.priv == key.priv;
    if (FULL_KEY) begin
      equal = equal && entry_key.pctag == key.pctag;
    end
    return equal;
  endfunction

  // index decode
  always_comb begin
    index_in_range = {1'b0, lookup_request.index} < (CT_IDX_W + 1)'(CT_ENTRIES);
    for (int i = 0; i < CT_ENTRIES; i++) begin
      index_select[i] = lookup_valid & index_in_range &
          (lookup_request.index[IDX_W-1:0] == IDX_W'(i));
    end
  end

  if (SEARCH) begin : g_search
    logic [CT_WAYS-1:0] way_match;
    logic [CT_WAYS-1:0] way_first;
    logic [WAY_W-1:0] way_index;
    logic [WAY_W:0] way_count;
    logic [CT_ENTRIES-1:0] key_match;
    logic by_index;

    assign by_index = BY_INDEX && lookup_request.by_index;

    // key compare, with the ways folded across sets since only one set can match
    // the valid is applied after the fold, because a requester's valid can come later than its
    // key, and the way select of the read does not need it
    always_comb begin
      for (int i = 0; i < CT_ENTRIES; i++) begin
        key_match[i] = table_live[i] & key_equal(table_key[i], lookup_request.key);
      end
      way_match = '0;
      for (int i = 0; i < CT_ENTRIES; i++) begin
        way_match[i%CT_WAYS] = way_match[i%CT_WAYS] | key_match[i];
      end
    end

    // lowest matching way
    always_comb begin
      way_first = CT_WAYS'(cpf_lowest_onehot(PICK_W'(way_match)));
      way_index = WAY_W'(cpf_lowest_index(PICK_W'(way_match)));
      way_count = '0;
      for (int way = 0; way < CT_WAYS; way++) begin
        way_count = way_count + (WAY_W + 1)'(way_match[way]);
      end
    end

    always_comb begin
      lookup_index = '0;
      for (int i = 0; i < CT_ENTRIES; i++) begin
        lookup_match[i] = ~by_index & lookup_valid & key_match[i];
      end
      if (by_index) begin
        lookup_index[IDX_W-1:0] = lookup_request.index[IDX_W-1:0];
        lookup_hit = |(index_select & key_match);
        lookup_multiple = 1'b0;
        lookup_select = index_select;
      end else begin
        lookup_index[IDX_W-1:0] = {lookup_request.key.cpc[SET_W-1:0], way_index};
        lookup_hit = lookup_valid & (way_count == (WAY_W + 1)'(1));
        lookup_multiple = lookup_valid & (way_count > (WAY_W + 1)'(1));
        for (int i = 0; i < CT_ENTRIES; i++) begin
          lookup_select[i] = lookup_match[i] & way_first[i%CT_WAYS];
        end
      end
    end

    // payload read
    // the set is chosen from the request alone, beside the compare, so only the way select
    // follows the match
    logic [SET_W-1:0] read_set;
    logic [CT_WAYS-1:0] read_way;
    logic [CT_WAYS-1:0][PAYLOAD_W-1:0] set_payload;

    assign read_set = by_index ? lookup_request.index[IDX_W-1:WAY_W] :
        lookup_request.key.cpc[SET_W-1:0];

    always_comb begin
      for (int way = 0; way < CT_WAYS; way++) begin
        read_way[way] = by_index ? (lookup_valid & index_in_range &
            (lookup_request.index[WAY_W-1:0] == WAY_W'(way))) : way_first[way];
        set_payload[way] = '0;
        for (int set = 0; set < SETS; set++) begin
          set_payload[way] = set_payload[way] |
              (table_payload[set*CT_WAYS+way] & {PAYLOAD_W{read_set == SET_W'(set)}});
        end
      end
      lookup_payload = '0;
      for (int way = 0; way < CT_WAYS; way++) begin
        lookup_payload = lookup_payload | (set_payload[way] & {PAYLOAD_W{read_way[way]}});
      end
    end

  end else begin : g_read
    logic [CT_ENTRIES-1:0] index_read;
    cpf_ct_key_t key_read;
    logic live_read;

    // by index only: the key is read with the payload and compared after the read
    // the read ignores the valid, which only qualifies the hit, to keep it off the read select
    always_comb begin
      for (int i = 0; i < CT_ENTRIES; i++) begin
        index_read[i] = index_in_range & (lookup_request.index[IDX_W-1:0] == IDX_W'(i));
      end
      key_read  = '0;
      live_read = 1'b0;
      for (int i = 0; i < CT_ENTRIES; i++) begin
        key_read  = key_read | (table_key[i] & {$bits(cpf_ct_key_t) {index_read[i]}});
        live_read = live_read | (table_live[i] & index_read[i]);
      end
      lookup_index = '0;
      lookup_index[IDX_W-1:0] = lookup_request.index[IDX_W-1:0];
      lookup_hit = lookup_valid & live_read & key_equal(key_read, lookup_request.key);
      lookup_multiple = 1'b0;
      lookup_match = '0;
      lookup_select = index_select;
    end

    // payload read through the one-hot select
    always_comb begin
      lookup_payload = '0;
      for (int i = 0; i < CT_ENTRIES; i++) begin
        lookup_payload = lookup_payload | (table_payload[i] & {PAYLOAD_W{index_read[i]}});
      end
    end
  end

  logic unused_request;
  assign unused_request = lookup_request.by_index;

endmodule
