// Error reporter: registers the corrected and uncorrectable pulses with their
// address and source, the sweep-done and write-back-drop pulses from the
// scrubber, and the OR of every unit's replica disagreement as tmr_err.
module ns_err_report
  import ns_pkg::*;
#(
    parameter int unsigned DATA_W      = 32,
    parameter int unsigned ADDR_W      = 12,
    parameter int unsigned TMR_SOURCES = 1
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // data, codeword and write-back fields serve other units
    input  ns_types#(DATA_W, ADDR_W)::ecc_result_t                   pipe_all_result_s,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                     scrub_rep_sweep_done_s,
    input  logic                                                     scrub_rep_wb_drop_s,
    input  logic                                   [TMR_SOURCES-1:0] all_rep_tmr_err,
    output logic                                                     corr_pulse,
    output logic                                   [     ADDR_W-1:0] corr_addr,
    output logic                                                     uncorr_pulse,
    output logic                                   [     ADDR_W-1:0] uncorr_addr,
    output logic                                                     err_from_scrub,
    output logic                                                     sweep_done,
    output logic                                                     tmr_err,
    output logic                                                     wb_drop
);

  if (DATA_W < MIN_DATA_W || DATA_W > MAX_DATA_W) begin : gen_data_w_check
    $fatal(1, "ns_err_report: DATA_W must be 8 to 64");
  end
  if (ADDR_W < 1 || ADDR_W > 32) begin : gen_addr_w_check
    $fatal(1, "ns_err_report: ADDR_W must be 1 to 32");
  end
  if (TMR_SOURCES < 1) begin : gen_sources_check
    $fatal(1, "ns_err_report: TMR_SOURCES must be at least 1");
  end

  logic result_in_range_s;
  logic uncorr_s;
  logic corr_s;

  // Only a valid in-range result is reported; uncorrectable takes priority
  // so that the two pulses stay exclusive whatever the status holds.
  always_comb begin
    result_in_range_s = pipe_all_result_s.token.valid & ~pipe_all_result_s.token.addr_err;
    uncorr_s          = result_in_range_s & pipe_all_result_s.status.uncorrectable;
    corr_s            = result_in_range_s & pipe_all_result_s.status.corrected & ~uncorr_s;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_pulse   <= 1'b0;
      uncorr_pulse <= 1'b0;
      sweep_done   <= 1'b0;
      wb_drop      <= 1'b0;
      tmr_err      <= 1'b0;
    end else begin
      corr_pulse   <= corr_s;
      uncorr_pulse <= uncorr_s;
      sweep_done   <= scrub_rep_sweep_done_s;
      wb_drop      <= scrub_rep_wb_drop_s;
      tmr_err      <= |all_rep_tmr_err;
    end
  end

  // Addresses and source hold until the next pulse of their kind.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_addr <= '0;
    end else if (corr_s) begin
      corr_addr <= pipe_all_result_s.token.addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncorr_addr <= '0;
    end else if (uncorr_s) begin
      uncorr_addr <= pipe_all_result_s.token.addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_from_scrub <= 1'b0;
    end else if (corr_s | uncorr_s) begin
      err_from_scrub <= pipe_all_result_s.token.src_scrub;
    end
  end

endmodule
