// Hsiao SEC-DED decoder: from a raw codeword and its syndrome, the one-hot
// flip vector, the corrected codeword and the clean/corrected/uncorrectable
// classification. Purely combinational.
module ns_hsiao_dec
  import ns_pkg::*;
#(
    parameter  int unsigned DATA_W  = 32,
    localparam int unsigned CHECK_W = check_width(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic        [ CODE_W-1:0] codeword_in,
    input  logic        [CHECK_W-1:0] syndrome_in,
    output logic        [ CODE_W-1:0] flip_out,
    output logic        [ CODE_W-1:0] codeword_out,
    output ecc_status_t               status_out
);

  if (DATA_W < MIN_DATA_W || DATA_W > MAX_DATA_W) begin : gen_data_w_check
    $fatal(1, "ns_hsiao_dec: DATA_W must be 8 to 64");
  end

  localparam hsiao_matrix_t HSIAO_H = hsiao_columns(DATA_W);

  // All columns are distinct, so at most one flip bit is set; a single error
  // in a check bit matches its unit-vector column like any data bit.
  always_comb begin
    for (int c = 0; c < int'(CODE_W); c++) begin
      flip_out[c] = (syndrome_in == HSIAO_H[c][CHECK_W-1:0]);
    end
  end

  always_comb begin
    codeword_out = codeword_in ^ flip_out;
  end

  // Even-weight and unmatched odd-weight syndromes are both uncorrectable.
  always_comb begin
    status_out.clean         = (syndrome_in == '0);
    status_out.corrected     = (flip_out != '0);
    status_out.uncorrectable = !status_out.clean && !status_out.corrected;
  end

endmodule
