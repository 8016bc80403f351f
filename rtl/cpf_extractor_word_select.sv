module cpf_extractor_word_select
  import cpf_pkg::*;
(
    input logic [LINE_W-1:0] extractor_select_line_s1,
    input logic [LINE_OFF_W-1:0] extractor_select_offset_s1,
    input cpf_width_e extractor_select_width_s1,
    input logic extractor_select_sign_s1,
    output logic [XLEN-1:0] select_extractor_value_s1
);

  logic [LINE_W+XLEN-1:0] padded_s1;
  logic [XLEN-1:0] raw_s1;

  // bytes past the end of the line read as zero
  assign padded_s1 = {{XLEN{1'b0}}, extractor_select_line_s1};
  assign raw_s1 = padded_s1[{1'b0, extractor_select_offset_s1, 3'b000}+:XLEN];

  always_comb begin
    case (extractor_select_width_s1)
      WIDTH_BYTE:
      select_extractor_value_s1 = {
        {(XLEN - 8) {extractor_select_sign_s1 & raw_s1[7]}}, raw_s1[7:0]
      };
      WIDTH_HALF:
      select_extractor_value_s1 = {
        {(XLEN - 16) {extractor_select_sign_s1 & raw_s1[15]}}, raw_s1[15:0]
      };
      WIDTH_WORD:
      select_extractor_value_s1 = {
        {(XLEN - 32) {extractor_select_sign_s1 & raw_s1[31]}}, raw_s1[31:0]
      };
      default: select_extractor_value_s1 = raw_s1;
    endcase
  end

endmodule
