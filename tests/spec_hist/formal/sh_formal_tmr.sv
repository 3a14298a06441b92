// Formal harness of spec_hist's TMR: two instances with the same inputs and
// the same free RAM read data, one with one replica bit of one TMR register
// inverted in any cycle (inserted by the proof script on upset_sel); every
// output but tmr_err equal in every cycle. Reduced sizes: VALUE_W 4,
// NUM_BINS 8, BIN_COUNT_W 8 (54 replicated bits: 25 bank control, 29 readout).
module sh_formal_tmr
  import sh_pkg::*;
#(
    parameter  int unsigned VALUE_W     = 4,
    parameter  int unsigned NUM_BINS    = 8,
    parameter  int unsigned BIN_COUNT_W = 8,
    // Wide enough to number every replica bit of the upset instance.
    parameter  int unsigned UPSET_W     = 8,
    localparam int unsigned SHIFT_W     = shift_width(VALUE_W),
    localparam int unsigned BIN_W       = bin_width(NUM_BINS),
    localparam int unsigned CODE_W      = BIN_COUNT_W + ns_pkg::check_width(BIN_COUNT_W)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic [VALUE_W-1:0] in_value,
    input logic [VALUE_W-1:0] bin_offset,
    input logic [SHIFT_W-1:0] bin_shift,
    input logic               period_end,
    input logic               out_ready,
    input logic [ CODE_W-1:0] mem0_rd_data,
    input logic [ CODE_W-1:0] mem1_rd_data,
    // Selects the replica bit inverted in this cycle; 0 (or a number past
    // the last bit) inverts none. Read by the inserted inverters only.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [UPSET_W-1:0] upset_sel
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NUM_REP = 3;

  typedef struct packed {
    logic              in_ready;
    logic              out_valid;
    logic [WORD_W-1:0] out_data;
    logic              out_uncorr;
    logic              out_last;
    logic              mem0_rd_en;
    logic [BIN_W-1:0]  mem0_rd_addr;
    logic              mem0_wr_en;
    logic [BIN_W-1:0]  mem0_wr_addr;
    logic [CODE_W-1:0] mem0_wr_data;
    logic              mem1_rd_en;
    logic [BIN_W-1:0]  mem1_rd_addr;
    logic              mem1_wr_en;
    logic [BIN_W-1:0]  mem1_wr_addr;
    logic [CODE_W-1:0] mem1_wr_data;
    logic              corr_pulse;
    logic              uncorr_pulse;
    logic              err_bank;
    logic [BIN_W-1:0]  err_bin;
    logic              acc_bank;
    logic              swap_pending;
  } outputs_t;

  outputs_t clean;
  outputs_t upset;
  // tmr_err reports the upset: it is the one output allowed to differ.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     clean_tmr_err;
  logic     upset_tmr_err;
  /* verilator lint_on UNUSEDSIGNAL */

  spec_hist #(
      .VALUE_W    (VALUE_W),
      .NUM_BINS   (NUM_BINS),
      .BIN_COUNT_W(BIN_COUNT_W),
      .TMR_CTRL   (1)
  ) u_clean (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_value    (in_value),
      .bin_offset  (bin_offset),
      .bin_shift   (bin_shift),
      .period_end  (period_end),
      .out_ready   (out_ready),
      .mem0_rd_data(mem0_rd_data),
      .mem1_rd_data(mem1_rd_data),
      .in_ready    (clean.in_ready),
      .out_valid   (clean.out_valid),
      .out_data    (clean.out_data),
      .out_uncorr  (clean.out_uncorr),
      .out_last    (clean.out_last),
      .mem0_rd_en  (clean.mem0_rd_en),
      .mem0_rd_addr(clean.mem0_rd_addr),
      .mem0_wr_en  (clean.mem0_wr_en),
      .mem0_wr_addr(clean.mem0_wr_addr),
      .mem0_wr_data(clean.mem0_wr_data),
      .mem1_rd_en  (clean.mem1_rd_en),
      .mem1_rd_addr(clean.mem1_rd_addr),
      .mem1_wr_en  (clean.mem1_wr_en),
      .mem1_wr_addr(clean.mem1_wr_addr),
      .mem1_wr_data(clean.mem1_wr_data),
      .corr_pulse  (clean.corr_pulse),
      .uncorr_pulse(clean.uncorr_pulse),
      .err_bank    (clean.err_bank),
      .err_bin     (clean.err_bin),
      .acc_bank    (clean.acc_bank),
      .swap_pending(clean.swap_pending),
      .tmr_err     (clean_tmr_err)
  );

  spec_hist #(
      .VALUE_W    (VALUE_W),
      .NUM_BINS   (NUM_BINS),
      .BIN_COUNT_W(BIN_COUNT_W),
      .TMR_CTRL   (1)
  ) u_upset (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_value    (in_value),
      .bin_offset  (bin_offset),
      .bin_shift   (bin_shift),
      .period_end  (period_end),
      .out_ready   (out_ready),
      .mem0_rd_data(mem0_rd_data),
      .mem1_rd_data(mem1_rd_data),
      .in_ready    (upset.in_ready),
      .out_valid   (upset.out_valid),
      .out_data    (upset.out_data),
      .out_uncorr  (upset.out_uncorr),
      .out_last    (upset.out_last),
      .mem0_rd_en  (upset.mem0_rd_en),
      .mem0_rd_addr(upset.mem0_rd_addr),
      .mem0_wr_en  (upset.mem0_wr_en),
      .mem0_wr_addr(upset.mem0_wr_addr),
      .mem0_wr_data(upset.mem0_wr_data),
      .mem1_rd_en  (upset.mem1_rd_en),
      .mem1_rd_addr(upset.mem1_rd_addr),
      .mem1_wr_en  (upset.mem1_wr_en),
      .mem1_wr_addr(upset.mem1_wr_addr),
      .mem1_wr_data(upset.mem1_wr_data),
      .corr_pulse  (upset.corr_pulse),
      .uncorr_pulse(upset.uncorr_pulse),
      .err_bank    (upset.err_bank),
      .err_bin     (upset.err_bin),
      .acc_bank    (upset.acc_bank),
      .swap_pending(upset.swap_pending),
      .tmr_err     (upset_tmr_err)
  );

  // Reset in the first cycle, so that both instances start alike.
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  u_reset_first :
  assume property (@(posedge clk) !first_cycle_q || !rst_n);

  // ---------------------------------------------------------------------------
  // One replica upset changes no output: every output but tmr_err equal in
  // every cycle.
  // ---------------------------------------------------------------------------
  a_tmr_outputs_equal :
  assert property (@(posedge clk) upset == clean);

  // ---------------------------------------------------------------------------
  // Induction helpers: the clean replicas agree; the upset instance differs
  // from the clean one in at most one replica of each TMR register; every
  // other register of the two instances is equal where it is read (fields
  // loaded with a valid token compared while that token is valid, FIFO
  // entries while they hold a word).
  // ---------------------------------------------------------------------------
  // Widths of the specification's ctrl_state_t and ro_state_t.
  localparam int unsigned CTRL_W = 3 + 3 + BIN_W + PERIOD_W;
  localparam int unsigned RO_W = 4 * index_width(NUM_BINS) + 3 + 2 * RO_FIFO_PTR_W;

  logic        [NUM_REP-1:0][CTRL_W-1:0] clean_ctrl_rep;
  logic        [NUM_REP-1:0][CTRL_W-1:0] upset_ctrl_rep;
  logic        [NUM_REP-1:0][  RO_W-1:0] clean_ro_rep;
  logic        [NUM_REP-1:0][  RO_W-1:0] upset_ro_rep;
  logic                                  clean_agree;
  logic                                  one_replica_off;
  int unsigned                           ctrl_off;
  int unsigned                           ro_off;

  always_comb begin
    clean_ctrl_rep = u_clean.u_bank_ctrl.u_ctrl_tmr.replica_q;
    upset_ctrl_rep = u_upset.u_bank_ctrl.u_ctrl_tmr.replica_q;
    clean_ro_rep = u_clean.u_readout.u_ro_tmr.replica_q;
    upset_ro_rep = u_upset.u_readout.u_ro_tmr.replica_q;
    clean_agree    = (clean_ctrl_rep[0] == clean_ctrl_rep[1])
        && (clean_ctrl_rep[1] == clean_ctrl_rep[2]) && (clean_ro_rep[0] == clean_ro_rep[1])
        && (clean_ro_rep[1] == clean_ro_rep[2]);
    ctrl_off = 0;
    ro_off = 0;
    for (int k = 0; k < int'(NUM_REP); k++) begin
      if (upset_ctrl_rep[k] != clean_ctrl_rep[k]) begin
        ctrl_off = ctrl_off + 1;
      end
      if (upset_ro_rep[k] != clean_ro_rep[k]) begin
        ro_off = ro_off + 1;
      end
    end
    one_replica_off = (ctrl_off <= 1) && (ro_off <= 1);
  end

  h_clean_agree :
  assert property (@(posedge clk) clean_agree);

  h_one_replica_off :
  assert property (@(posedge clk) one_replica_off);

  h_map_equal :
  assert property (@(posedge clk)
      (u_upset.map_all_token_m.valid == u_clean.map_all_token_m.valid)
      && (!u_clean.map_all_token_m.valid || (u_upset.map_all_token_m == u_clean.map_all_token_m)));

  h_accum_valid_equal :
  assert property (@(posedge clk)
      (u_upset.u_accum.valid_d == u_clean.u_accum.valid_d)
      && (u_upset.u_accum.valid_c == u_clean.u_accum.valid_c)
      && (u_upset.u_accum.valid_w == u_clean.u_accum.valid_w)
      && (u_upset.u_accum.valid_h1 == u_clean.u_accum.valid_h1));

  h_accum_d_equal :
  assert property (@(posedge clk) !u_clean.u_accum.valid_d
      || ((u_upset.u_accum.bank_d == u_clean.u_accum.bank_d)
          && (u_upset.u_accum.bin_d == u_clean.u_accum.bin_d)));

  h_accum_c_equal :
  assert property (@(posedge clk) !u_clean.u_accum.valid_c
      || ((u_upset.u_accum.bank_c == u_clean.u_accum.bank_c)
          && (u_upset.u_accum.bin_c == u_clean.u_accum.bin_c)
          && (u_upset.u_accum.sel_c == u_clean.u_accum.sel_c)
          && (u_upset.u_accum.raw_word_c == u_clean.u_accum.raw_word_c)
          && (!u_clean.u_accum.sel_c[2]
              || (u_upset.u_accum.count_h2 == u_clean.u_accum.count_h2))));

  h_accum_w_equal :
  assert property (@(posedge clk) !u_clean.u_accum.valid_w
      || ((u_upset.u_accum.bank_w == u_clean.u_accum.bank_w)
          && (u_upset.u_accum.bin_w == u_clean.u_accum.bin_w)
          && (u_upset.u_accum.codeword_w == u_clean.u_accum.codeword_w)));

  h_accum_h1_equal :
  assert property (@(posedge clk) !u_clean.u_accum.valid_h1
      || ((u_upset.u_accum.bank_h1 == u_clean.u_accum.bank_h1)
          && (u_upset.u_accum.bin_h1 == u_clean.u_accum.bin_h1)
          && (u_upset.u_accum.count_h1 == u_clean.u_accum.count_h1)));

  // Y's raw word, loaded in every cycle from the readout bank's read pins.
  h_ro_raw_equal :
  assert property (@(posedge clk) !u_clean.u_readout.ro_q.dec_valid
      || (u_upset.u_readout.raw_word_y == u_clean.u_readout.raw_word_y));

  h_counters_equal :
  assert property (@(posedge clk)
      (u_upset.u_period_cnt.counts_q == u_clean.u_period_cnt.counts_q)
      && (u_upset.u_period_cnt.ro_corr_q == u_clean.u_period_cnt.ro_corr_q)
      && (u_upset.u_period_cnt.ro_uncorr_q == u_clean.u_period_cnt.ro_uncorr_q));

  // The FIFO entries between the read and write pointers hold words.
  logic [RO_FIFO_PTR_W-1:0] fifo_rd;
  logic [RO_FIFO_PTR_W-1:0] fifo_wr;
  logic                     fifo_equal;

  logic [RO_FIFO_PTR_W-2:0] fifo_slot;

  always_comb begin
    fifo_rd    = u_clean.u_readout.ro_q.fifo_rd;
    fifo_wr    = u_clean.u_readout.ro_q.fifo_wr;
    fifo_equal = 1'b1;
    fifo_slot  = '0;
    for (int k = 0; k < int'(RO_FIFO_DEPTH); k++) begin
      fifo_slot = fifo_rd[RO_FIFO_PTR_W-2:0] + (RO_FIFO_PTR_W - 1)'(k);
      if ((RO_FIFO_PTR_W'(k) < (fifo_wr - fifo_rd))
          && (u_upset.u_readout.fifo_mem[fifo_slot] != u_clean.u_readout.fifo_mem[fifo_slot])) begin
        fifo_equal = 1'b0;
      end
    end
  end

  h_fifo_equal :
  assert property (@(posedge clk) fifo_equal);

  h_report_equal :
  assert property (@(posedge clk)
      (u_upset.u_err_report.corr_q == u_clean.u_err_report.corr_q)
      && (u_upset.u_err_report.uncorr_q == u_clean.u_err_report.uncorr_q)
      && (u_upset.u_err_report.bank_q == u_clean.u_err_report.bank_q)
      && (u_upset.u_err_report.bin_q == u_clean.u_err_report.bin_q));

endmodule
