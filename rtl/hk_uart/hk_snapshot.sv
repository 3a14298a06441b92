// Housekeeping snapshot: every word sampled in the start cycle, so that a
// frame carries values of one instant. Data flops: an upset changes one
// frame's word.
module hk_snapshot
  import hk_pkg::*;
#(
    parameter int unsigned NUM_HK = 8
) (
    input  logic               clk,
    input  logic               rst_n,
    input  word_t [NUM_HK-1:0] hk_in,
    input  logic               start_all_go_c,
    output word_t [NUM_HK-1:0] snap_fr_words_q
);

  if (NUM_HK < MIN_NUM_HK || NUM_HK > MAX_NUM_HK) begin : gen_num_hk_check
    $fatal(1, "hk_snapshot: NUM_HK must be 1 to 32");
  end

  word_t [NUM_HK-1:0] snap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_q <= '0;
    end else if (start_all_go_c) begin
      snap_q <= hk_in;
    end
  end

  always_comb begin
    snap_fr_words_q = snap_q;
  end

endmodule
