module cpf_ct_lookup
  import cpf_pkg::*;
#(
    parameter int unsigned CT_ENTRIES = CT_ENTRIES_DEFAULT,
    parameter bit FULL_KEY = 1'b1
) (
    input logic lookup_valid,
    input cpf_ct_lookup_t lookup_request,
    input cpf_ct_entry_t [CT_ENTRIES-1:0] table_entry,
    output logic lookup_hit,
    output logic lookup_multiple,
    output logic [CT_IDX_W-1:0] lookup_index,
    output cpf_ct_entry_t lookup_entry,
    output logic [CT_ENTRIES-1:0] lookup_match
);

  localparam int unsigned SETS = CT_ENTRIES / CT_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = $clog2(CT_WAYS);
  localparam int unsigned IDX_W = SET_W + WAY_W;

  logic [SET_W-1:0] request_set;
  logic [CT_WAYS-1:0] way_match;
  logic [WAY_W-1:0] way_first;
  logic [WAY_W:0] way_match_count;
  logic index_in_range;
  logic [IDX_W-1:0] entry_index;

  // By key, FULL_KEY=0 matches load producers on cpc, ctx and priv only, because a fill
  // carries no pc tag.
  function automatic logic set_key_equal(input logic valid, input cpf_ct_key_t entry_key,
                                         input logic is_load, input cpf_ct_key_t key);
    logic equal;
    equal = valid && entry_key.cpc == key.cpc && entry_key.ctx == key.ctx &&
        entry_key.priv == key.priv;
    if (FULL_KEY) begin
      equal = equal && entry_key.pctag == key.pctag;
    end else begin
      equal = equal && is_load;
    end
    return equal;
  endfunction

  // set compare
  always_comb begin
    request_set = lookup_request.key.cpc[SET_W-1:0];
    way_first = '0;
    way_match_count = '0;
    for (int way = CT_WAYS - 1; way >= 0; way--) begin
      way_match[way] = lookup_valid & ~lookup_request.by_index & set_key_equal(
        table_entry[{request_set, WAY_W'(way)}].valid,
        table_entry[{request_set, WAY_W'(way)}].key,
        table_entry[{request_set, WAY_W'(way)}].producer.is_load,
        lookup_request.key
      );
      if (way_match[way]) begin
        way_first = WAY_W'(way);
      end
    end
    for (int way = 0; way < CT_WAYS; way++) begin
      way_match_count = way_match_count + (WAY_W + 1)'(way_match[way]);
    end
  end

  // result
  always_comb begin
    index_in_range = {1'b0, lookup_request.index} < (CT_IDX_W + 1)'(CT_ENTRIES);
    entry_index = lookup_request.by_index ? lookup_request.index[IDX_W-1:0] :
        {request_set, way_first};
    lookup_entry = table_entry[entry_index];
    lookup_index = '0;
    lookup_index[IDX_W-1:0] = entry_index;
    if (lookup_request.by_index) begin
      lookup_hit = lookup_valid & index_in_range & lookup_entry.valid &
          (lookup_entry.key == lookup_request.key);
      lookup_multiple = 1'b0;
    end else begin
      lookup_hit = way_match_count == (WAY_W + 1)'(1);
      lookup_multiple = way_match_count > (WAY_W + 1)'(1);
    end
  end

  for (genvar i = 0; i < CT_ENTRIES; i++) begin : g_match
    assign lookup_match[i] = (request_set == SET_W'(i / CT_WAYS)) & way_match[i%CT_WAYS];
  end

endmodule
