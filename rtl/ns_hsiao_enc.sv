// Hsiao SEC-DED encoder: check bits of a data word, purely combinational.
// Check bit k is the parity of the data bits whose H column has a 1 in row k.
module ns_hsiao_enc
  import ns_pkg::*;
#(
    parameter  int unsigned DATA_W  = 32,
    localparam int unsigned CHECK_W = check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_in,
    output logic [CHECK_W-1:0] check_out
);

  if (DATA_W < MIN_DATA_W || DATA_W > MAX_DATA_W) begin : gen_data_w_check
    $fatal(1, "ns_hsiao_enc: DATA_W must be 8 to 64");
  end

  // Evaluated once at elaboration; the loops below reduce to XOR trees.
  localparam hsiao_matrix_t HSIAO_H = hsiao_columns(DATA_W);

  always_comb begin
    check_out = '0;
    for (int k = 0; k < int'(CHECK_W); k++) begin
      for (int c = 0; c < int'(DATA_W); c++) begin
        if (HSIAO_H[c][k]) begin
          check_out[k] = check_out[k] ^ data_in[c];
        end
      end
    end
  end

endmodule
