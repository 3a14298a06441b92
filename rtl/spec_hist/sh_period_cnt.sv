// Period counters: one saturating set per bank, counting the tokens that carry
// that bank so that events in flight across a swap land in their own period,
// and the readout path's error counts, which the next readout's header shows.
module sh_period_cnt
  import sh_pkg::*;
#(
    parameter int unsigned NUM_BINS    = 1024,
    parameter int unsigned BIN_COUNT_W = 24
) (
    input  logic                                          clk,
    /* verilator lint_off SYNCASYNCNET */  // bound checkers sample rst_n to disable assertions
    input  logic                                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // the bin of a token or result is not counted
    input  sh_types#(NUM_BINS, BIN_COUNT_W)::token_t      map_all_token_m,
    input  sh_types#(NUM_BINS, BIN_COUNT_W)::acc_result_t acc_all_result_c,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          ctrl_all_bank_q,
    input  logic                                          ctrl_cnt_swap_a,
    input  logic                                          ctrl_cnt_live_q,
    input  logic                                          ctrl_cnt_hold_q,
    input  ro_err_t                                       ro_cnt_err_y,
    input  logic                                          ro_cnt_clear_y,
    output hdr_counts_t                                   cnt_ro_counts_q
);

  localparam int unsigned NUM_BANKS = 2;

  typedef struct packed {
    logic [HDR_COUNT_W-1:0] live;
    logic [HDR_COUNT_W-1:0] events;
    logic [HDR_COUNT_W-1:0] underflow;
    logic [HDR_COUNT_W-1:0] overflow;
    logic [HDR_COUNT_W-1:0] saturated;
    logic [ERR_COUNT_W-1:0] acc_corr;
    logic [ERR_COUNT_W-1:0] acc_uncorr;
  } bank_counts_t;

  function automatic logic [HDR_COUNT_W-1:0] step_wide(input logic [HDR_COUNT_W-1:0] value,
                                                       input logic step);
    return (step && (value != '1)) ? value + HDR_COUNT_W'(1) : value;
  endfunction

  function automatic logic [ERR_COUNT_W-1:0] step_narrow(input logic [ERR_COUNT_W-1:0] value,
                                                         input logic step);
    return (step && (value != '1)) ? value + ERR_COUNT_W'(1) : value;
  endfunction

  bank_counts_t [  NUM_BANKS-1:0] counts_q;
  bank_counts_t [  NUM_BANKS-1:0] counts_next;
  logic         [ERR_COUNT_W-1:0] ro_corr_q;
  logic         [ERR_COUNT_W-1:0] ro_uncorr_q;
  logic         [ERR_COUNT_W-1:0] ro_corr_next;
  logic         [ERR_COUNT_W-1:0] ro_uncorr_next;
  logic                           ro_bank;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    logic token_here;
    logic result_here;
    logic live_here;

    always_comb begin
      token_here  = map_all_token_m.valid && (map_all_token_m.bank == 1'(bank));
      result_here = acc_all_result_c.valid && (acc_all_result_c.bank == 1'(bank));
      live_here   = ctrl_cnt_live_q && (ctrl_all_bank_q == 1'(bank));
    end

    // The bank that starts accumulating at a swap was read out before: its
    // set starts the new period from zero.
    always_comb begin
      if (ctrl_cnt_hold_q || (ctrl_cnt_swap_a && (ctrl_all_bank_q != 1'(bank)))) begin
        counts_next[bank] = '0;
      end else begin
        counts_next[bank].live = step_wide(counts_q[bank].live, live_here);
        counts_next[bank].events = step_wide(counts_q[bank].events, token_here);
        counts_next[bank].underflow = step_wide(
            counts_q[bank].underflow, token_here && (map_all_token_m.kind == KIND_UNDERFLOW));
        counts_next[bank].overflow = step_wide(
            counts_q[bank].overflow, token_here && (map_all_token_m.kind == KIND_OVERFLOW));
        counts_next[bank].saturated =
            step_wide(counts_q[bank].saturated, result_here && acc_all_result_c.saturated);
        counts_next[bank].acc_corr =
            step_narrow(counts_q[bank].acc_corr, result_here && acc_all_result_c.corrected);
        counts_next[bank].acc_uncorr =
            step_narrow(counts_q[bank].acc_uncorr, result_here && acc_all_result_c.uncorrectable);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counts_q[bank] <= '0;
      end else begin
        counts_q[bank] <= counts_next[bank];
      end
    end
  end

  // Readout errors: cleared when header word 7 has shown the previous
  // readout's, then counted over this readout's bins.
  always_comb begin
    if (ctrl_cnt_hold_q || ro_cnt_clear_y) begin
      ro_corr_next   = '0;
      ro_uncorr_next = '0;
    end else begin
      ro_corr_next   = step_narrow(ro_corr_q, ro_cnt_err_y.corrected);
      ro_uncorr_next = step_narrow(ro_uncorr_q, ro_cnt_err_y.uncorrectable);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_corr_q   <= '0;
      ro_uncorr_q <= '0;
    end else begin
      ro_corr_q   <= ro_corr_next;
      ro_uncorr_q <= ro_uncorr_next;
    end
  end

  always_comb begin
    ro_bank                    = !ctrl_all_bank_q;
    cnt_ro_counts_q.live       = counts_q[ro_bank].live;
    cnt_ro_counts_q.events     = counts_q[ro_bank].events;
    cnt_ro_counts_q.underflow  = counts_q[ro_bank].underflow;
    cnt_ro_counts_q.overflow   = counts_q[ro_bank].overflow;
    cnt_ro_counts_q.saturated  = counts_q[ro_bank].saturated;
    cnt_ro_counts_q.acc_corr   = counts_q[ro_bank].acc_corr;
    cnt_ro_counts_q.acc_uncorr = counts_q[ro_bank].acc_uncorr;
    cnt_ro_counts_q.ro_corr    = ro_corr_q;
    cnt_ro_counts_q.ro_uncorr  = ro_uncorr_q;
  end

endmodule
