// spec_hist top level: energy-spectrum histogrammer with two external 1R1W
// bin RAMs, one accumulating while the other is read out and cleared, Hsiao
// SEC-DED on every bin word and TMR bank and readout control. Wiring only.
module spec_hist
  import sh_pkg::*;
#(
    parameter  int unsigned VALUE_W     = 16,
    parameter  int unsigned NUM_BINS    = 1024,
    parameter  int unsigned BIN_COUNT_W = 24,
    parameter  int unsigned TMR_CTRL    = 1,
    localparam int unsigned SHIFT_W     = shift_width(VALUE_W),
    localparam int unsigned BIN_W       = bin_width(NUM_BINS),
    localparam int unsigned CODE_W      = BIN_COUNT_W + ns_pkg::check_width(BIN_COUNT_W)
) (
    input  logic               clk,
    /* verilator lint_off SYNCASYNCNET */  // bound checkers sample rst_n to disable assertions
    input  logic               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [VALUE_W-1:0] in_value,
    input  logic [VALUE_W-1:0] bin_offset,
    input  logic [SHIFT_W-1:0] bin_shift,
    input  logic               period_end,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [ WORD_W-1:0] out_data,
    output logic               out_uncorr,
    output logic               out_last,
    output logic               mem0_rd_en,
    output logic [  BIN_W-1:0] mem0_rd_addr,
    input  logic [ CODE_W-1:0] mem0_rd_data,
    output logic               mem0_wr_en,
    output logic [  BIN_W-1:0] mem0_wr_addr,
    output logic [ CODE_W-1:0] mem0_wr_data,
    output logic               mem1_rd_en,
    output logic [  BIN_W-1:0] mem1_rd_addr,
    input  logic [ CODE_W-1:0] mem1_rd_data,
    output logic               mem1_wr_en,
    output logic [  BIN_W-1:0] mem1_wr_addr,
    output logic [ CODE_W-1:0] mem1_wr_data,
    output logic               corr_pulse,
    output logic               uncorr_pulse,
    output logic               err_bank,
    output logic [  BIN_W-1:0] err_bin,
    output logic               acc_bank,
    output logic               swap_pending,
    output logic               tmr_err
);

  typedef sh_types#(NUM_BINS, BIN_COUNT_W)::token_t token_t;
  typedef sh_types#(NUM_BINS, BIN_COUNT_W)::rd_cmd_t rd_cmd_t;
  typedef sh_types#(NUM_BINS, BIN_COUNT_W)::wr_cmd_t wr_cmd_t;
  typedef sh_types#(NUM_BINS, BIN_COUNT_W)::clear_cmd_t clear_cmd_t;
  typedef sh_types#(NUM_BINS, BIN_COUNT_W)::acc_result_t acc_result_t;

  if (VALUE_W < MIN_VALUE_W || VALUE_W > MAX_VALUE_W) begin : gen_value_w_check
    $fatal(1, "spec_hist: VALUE_W must be %0d to %0d", MIN_VALUE_W, MAX_VALUE_W);
  end
  if (NUM_BINS < MIN_NUM_BINS || NUM_BINS > MAX_NUM_BINS) begin : gen_num_bins_check
    $fatal(1, "spec_hist: NUM_BINS must be %0d to %0d", MIN_NUM_BINS, MAX_NUM_BINS);
  end
  if (BIN_COUNT_W < MIN_BIN_COUNT_W || BIN_COUNT_W > MAX_BIN_COUNT_W) begin : gen_count_w_check
    $fatal(1, "spec_hist: BIN_COUNT_W must be %0d to %0d", MIN_BIN_COUNT_W, MAX_BIN_COUNT_W);
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "spec_hist: TMR_CTRL must be 0 or 1");
  end

  token_t                     map_all_token_m;
  rd_cmd_t                    acc_mem_rd_m;
  wr_cmd_t                    acc_mem_wr_w;
  acc_result_t                acc_all_result_c;
  logic                       ctrl_map_ready_q;
  logic                       ctrl_all_bank_q;
  logic                       ctrl_cnt_swap_a;
  logic                       ctrl_cnt_live_q;
  logic                       ctrl_cnt_hold_q;
  logic                       ctrl_ro_active_q;
  logic                       ctrl_ro_bank_q;
  logic        [PERIOD_W-1:0] ctrl_ro_period_q;
  logic                       ctrl_ro_late_q;
  clear_cmd_t                 ctrl_mem_clear_q;
  hdr_counts_t                cnt_ro_counts_q;
  rd_cmd_t                    ro_mem_rd_r;
  wr_cmd_t                    ro_mem_wr_x;
  ro_err_t                    ro_cnt_err_y;
  logic                       ro_cnt_clear_y;
  logic                       ro_ctrl_done_x;
  logic                       ro_ctrl_mismatch_q;

  sh_bin_map #(
      .VALUE_W    (VALUE_W),
      .NUM_BINS   (NUM_BINS),
      .BIN_COUNT_W(BIN_COUNT_W)
  ) u_bin_map (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .in_value        (in_value),
      .bin_offset      (bin_offset),
      .bin_shift       (bin_shift),
      .ctrl_map_ready_q(ctrl_map_ready_q),
      .ctrl_all_bank_q (ctrl_all_bank_q),
      .map_all_token_m (map_all_token_m)
  );

  sh_accum #(
      .NUM_BINS   (NUM_BINS),
      .BIN_COUNT_W(BIN_COUNT_W)
  ) u_accum (
      .clk             (clk),
      .rst_n           (rst_n),
      .map_all_token_m (map_all_token_m),
      .mem0_rd_data    (mem0_rd_data),
      .mem1_rd_data    (mem1_rd_data),
      .acc_mem_rd_m    (acc_mem_rd_m),
      .acc_mem_wr_w    (acc_mem_wr_w),
      .acc_all_result_c(acc_all_result_c)
  );

  sh_err_report #(
      .NUM_BINS   (NUM_BINS),
      .BIN_COUNT_W(BIN_COUNT_W)
  ) u_err_report (
      .clk             (clk),
      .rst_n           (rst_n),
      .acc_all_result_c(acc_all_result_c),
      .corr_pulse      (corr_pulse),
      .uncorr_pulse    (uncorr_pulse),
      .err_bank        (err_bank),
      .err_bin         (err_bin)
  );

  sh_bank_ctrl #(
      .NUM_BINS   (NUM_BINS),
      .BIN_COUNT_W(BIN_COUNT_W),
      .TMR_CTRL   (TMR_CTRL)
  ) u_bank_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .period_end        (period_end),
      .ro_ctrl_done_x    (ro_ctrl_done_x),
      .ro_ctrl_mismatch_q(ro_ctrl_mismatch_q),
      .ctrl_map_ready_q  (ctrl_map_ready_q),
      .ctrl_all_bank_q   (ctrl_all_bank_q),
      .ctrl_cnt_swap_a   (ctrl_cnt_swap_a),
      .ctrl_cnt_live_q   (ctrl_cnt_live_q),
      .ctrl_cnt_hold_q   (ctrl_cnt_hold_q),
      .ctrl_ro_active_q  (ctrl_ro_active_q),
      .ctrl_ro_bank_q    (ctrl_ro_bank_q),
      .ctrl_ro_period_q  (ctrl_ro_period_q),
      .ctrl_ro_late_q    (ctrl_ro_late_q),
      .ctrl_mem_clear_q  (ctrl_mem_clear_q),
      .swap_pending      (swap_pending),
      .tmr_err           (tmr_err)
  );

  sh_period_cnt #(
      .NUM_BINS   (NUM_BINS),
      .BIN_COUNT_W(BIN_COUNT_W)
  ) u_period_cnt (
      .clk             (clk),
      .rst_n           (rst_n),
      .map_all_token_m (map_all_token_m),
      .acc_all_result_c(acc_all_result_c),
      .ctrl_all_bank_q (ctrl_all_bank_q),
      .ctrl_cnt_swap_a (ctrl_cnt_swap_a),
      .ctrl_cnt_live_q (ctrl_cnt_live_q),
      .ctrl_cnt_hold_q (ctrl_cnt_hold_q),
      .ro_cnt_err_y    (ro_cnt_err_y),
      .ro_cnt_clear_y  (ro_cnt_clear_y),
      .cnt_ro_counts_q (cnt_ro_counts_q)
  );

  sh_readout #(
      .NUM_BINS   (NUM_BINS),
      .BIN_COUNT_W(BIN_COUNT_W),
      .TMR_CTRL   (TMR_CTRL)
  ) u_readout (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_ro_active_q  (ctrl_ro_active_q),
      .ctrl_ro_bank_q    (ctrl_ro_bank_q),
      .ctrl_ro_period_q  (ctrl_ro_period_q),
      .ctrl_ro_late_q    (ctrl_ro_late_q),
      .cnt_ro_counts_q   (cnt_ro_counts_q),
      .mem0_rd_data      (mem0_rd_data),
      .mem1_rd_data      (mem1_rd_data),
      .out_ready         (out_ready),
      .out_valid         (out_valid),
      .out_data          (out_data),
      .out_uncorr        (out_uncorr),
      .out_last          (out_last),
      .ro_mem_rd_r       (ro_mem_rd_r),
      .ro_mem_wr_x       (ro_mem_wr_x),
      .ro_cnt_err_y      (ro_cnt_err_y),
      .ro_cnt_clear_y    (ro_cnt_clear_y),
      .ro_ctrl_done_x    (ro_ctrl_done_x),
      .ro_ctrl_mismatch_q(ro_ctrl_mismatch_q)
  );

  sh_mem_port #(
      .NUM_BINS   (NUM_BINS),
      .BIN_COUNT_W(BIN_COUNT_W)
  ) u_mem_port (
      .acc_mem_rd_m    (acc_mem_rd_m),
      .ro_mem_rd_r     (ro_mem_rd_r),
      .acc_mem_wr_w    (acc_mem_wr_w),
      .ro_mem_wr_x     (ro_mem_wr_x),
      .ctrl_mem_clear_q(ctrl_mem_clear_q),
      .mem0_rd_en      (mem0_rd_en),
      .mem0_rd_addr    (mem0_rd_addr),
      .mem0_wr_en      (mem0_wr_en),
      .mem0_wr_addr    (mem0_wr_addr),
      .mem0_wr_data    (mem0_wr_data),
      .mem1_rd_en      (mem1_rd_en),
      .mem1_rd_addr    (mem1_rd_addr),
      .mem1_wr_en      (mem1_wr_en),
      .mem1_wr_addr    (mem1_wr_addr),
      .mem1_wr_data    (mem1_wr_data)
  );

  always_comb begin
    in_ready = ctrl_map_ready_q;
    acc_bank = ctrl_all_bank_q;
  end

endmodule
