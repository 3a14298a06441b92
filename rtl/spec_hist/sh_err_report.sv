// Error reporter of the accumulation path: a one-cycle corrected or
// uncorrectable pulse with the bank and bin of the token, registered from
// stage C, so it comes in the cycle of the token's write.
module sh_err_report
  import sh_pkg::*;
#(
    parameter  int unsigned NUM_BINS    = 1024,
    parameter  int unsigned BIN_COUNT_W = 24,
    localparam int unsigned BIN_W       = bin_width(NUM_BINS)
) (
    input  logic                                                      clk,
    /* verilator lint_off SYNCASYNCNET */  // bound checkers sample rst_n to disable assertions
    input  logic                                                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // saturation is counted, not reported
    input  sh_types#(NUM_BINS, BIN_COUNT_W)::acc_result_t             acc_all_result_c,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                      corr_pulse,
    output logic                                                      uncorr_pulse,
    output logic                                                      err_bank,
    output logic                                          [BIN_W-1:0] err_bin
);

  logic             corr_now;
  logic             uncorr_now;
  logic             corr_q;
  logic             uncorr_q;
  logic             bank_q;
  logic [BIN_W-1:0] bin_q;

  always_comb begin
    corr_now   = acc_all_result_c.valid && acc_all_result_c.corrected;
    uncorr_now = acc_all_result_c.valid && acc_all_result_c.uncorrectable;
  end

  // Bank and bin hold between pulses, so they can be read after the pulse.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_q   <= 1'b0;
      uncorr_q <= 1'b0;
      bank_q   <= 1'b0;
      bin_q    <= '0;
    end else begin
      corr_q   <= corr_now;
      uncorr_q <= uncorr_now;
      if (corr_now || uncorr_now) begin
        bank_q <= acc_all_result_c.bank;
        bin_q  <= acc_all_result_c.bin;
      end
    end
  end

  always_comb begin
    corr_pulse   = corr_q;
    uncorr_pulse = uncorr_q;
    err_bank     = bank_q;
    err_bin      = bin_q;
  end

endmodule
