// Formal harness of spec_hist's accumulation path: every write to one watched
// bank and bin is the count of its events at the acceptance of the token
// written (none lost or doubled through the hazard unit), and no accumulation
// read or write touches the readout bank. Reduced sizes: VALUE_W 4,
// NUM_BINS 8, BIN_COUNT_W 8 (saturation at 255 reachable), TMR_CTRL 0 or 1.
module sh_formal_block
  import sh_pkg::*;
#(
    parameter  int unsigned VALUE_W     = 4,
    parameter  int unsigned NUM_BINS    = 8,
    parameter  int unsigned BIN_COUNT_W = 8,
    parameter  int unsigned TMR_CTRL    = 0,
    localparam int unsigned SHIFT_W     = shift_width(VALUE_W),
    localparam int unsigned BIN_W       = bin_width(NUM_BINS),
    localparam int unsigned CHECK_W     = ns_pkg::check_width(BIN_COUNT_W),
    localparam int unsigned CODE_W      = BIN_COUNT_W + CHECK_W
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic [VALUE_W-1:0] in_value,
    input logic [VALUE_W-1:0] bin_offset,
    input logic [SHIFT_W-1:0] bin_shift,
    input logic               period_end,
    input logic               out_ready,
    // The bank and bin whose count the harness follows, constant.
    input logic               watch_bank,
    input logic [  BIN_W-1:0] watch_bin,
    // Read data of the words not followed: anything.
    input logic [ CODE_W-1:0] other_rd_data
);

  typedef logic [BIN_COUNT_W-1:0] count_t;
  typedef logic [CODE_W-1:0] codeword_t;

  localparam count_t COUNT_MAX = '1;

  // The readout stream, the error reports and the status outputs take no
  // part in these properties.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              out_valid;
  logic      [WORD_W-1:0]            out_data;
  logic                              out_uncorr;
  logic                              out_last;
  logic                              corr_pulse;
  logic                              uncorr_pulse;
  logic                              err_bank;
  logic      [ BIN_W-1:0]            err_bin;
  logic                              swap_pending;
  logic                              tmr_err;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              in_ready;
  logic      [       1:0]            rd_en;
  logic      [       1:0][BIN_W-1:0] rd_addr;
  codeword_t [       1:0]            rd_data;
  logic      [       1:0]            wr_en;
  logic      [       1:0][BIN_W-1:0] wr_addr;
  codeword_t [       1:0]            wr_data;
  logic                              acc_bank;

  spec_hist #(
      .VALUE_W    (VALUE_W),
      .NUM_BINS   (NUM_BINS),
      .BIN_COUNT_W(BIN_COUNT_W),
      .TMR_CTRL   (TMR_CTRL)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_value    (in_value),
      .bin_offset  (bin_offset),
      .bin_shift   (bin_shift),
      .period_end  (period_end),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_data    (out_data),
      .out_uncorr  (out_uncorr),
      .out_last    (out_last),
      .mem0_rd_en  (rd_en[0]),
      .mem0_rd_addr(rd_addr[0]),
      .mem0_rd_data(rd_data[0]),
      .mem0_wr_en  (wr_en[0]),
      .mem0_wr_addr(wr_addr[0]),
      .mem0_wr_data(wr_data[0]),
      .mem1_rd_en  (rd_en[1]),
      .mem1_rd_addr(rd_addr[1]),
      .mem1_rd_data(rd_data[1]),
      .mem1_wr_en  (wr_en[1]),
      .mem1_wr_addr(wr_addr[1]),
      .mem1_wr_data(wr_data[1]),
      .corr_pulse  (corr_pulse),
      .uncorr_pulse(uncorr_pulse),
      .err_bank    (err_bank),
      .err_bin     (err_bin),
      .acc_bank    (acc_bank),
      .swap_pending(swap_pending),
      .tmr_err     (tmr_err)
  );

  // ---------------------------------------------------------------------------
  // RAM model: the watched word is stored (1R1W, one-cycle read, the old word
  // on a read at the edge of a write); every other word reads as anything.
  // ---------------------------------------------------------------------------
  codeword_t       word_q;
  codeword_t [1:0] rd_data_q;

  always_ff @(posedge clk) begin
    if (wr_en[watch_bank] && (wr_addr[watch_bank] == watch_bin)) begin
      word_q <= wr_data[watch_bank];
    end
    for (int b = 0; b < 2; b++) begin
      if (rd_en[b]) begin
        rd_data_q[b] <= ((rd_addr[b] == watch_bin) && (1'(b) == watch_bank)) ? word_q
                        : other_rd_data;
      end
    end
  end

  always_comb begin
    rd_data = rd_data_q;
  end

  // ---------------------------------------------------------------------------
  // Shadow count of the watched bin, from the specification's bin mapping:
  // one per accepted in-range event of that bank and bin, saturating at the
  // maximum; zero after a clear (after reset, or the readout's read-and-clear).
  // The count before and after each watched event rides along its token's
  // stages: M, D, C, W (on the write pins, ACC_DEPTH after acceptance), H1.
  // ---------------------------------------------------------------------------
  localparam int unsigned TRACK_DEPTH = ACC_DEPTH + 1;
  localparam int unsigned STAGE_D = 1;
  localparam int unsigned STAGE_C = 2;
  localparam int unsigned STAGE_W = 3;
  localparam int unsigned STAGE_H1 = 4;

  logic   [    VALUE_W-1:0] diff;
  logic   [    VALUE_W-1:0] scaled;
  logic                     in_range;
  logic                     hit;
  count_t                   shadow_q;
  count_t                   shadow_next;
  logic                     clear_watched;
  logic   [TRACK_DEPTH-1:0] exp_valid_q;
  count_t [TRACK_DEPTH-1:0] exp_count_q;
  count_t [TRACK_DEPTH-1:0] exp_base_q;

  always_comb begin
    diff = in_value - bin_offset;
    scaled = (int'(bin_shift) >= VALUE_W) ? '0 : (diff >> bin_shift);
    in_range = (in_value >= bin_offset) && (32'(scaled) < NUM_BINS);
    hit = in_valid && in_ready && in_range && (BIN_W'(scaled) == watch_bin)
        && (acc_bank == watch_bank);
    shadow_next = (shadow_q == COUNT_MAX) ? COUNT_MAX : shadow_q + BIN_COUNT_W'(1);
    clear_watched = wr_en[watch_bank] && (wr_addr[watch_bank] == watch_bin)
        && (wr_data[watch_bank] == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q    <= '0;
      exp_valid_q <= '0;
    end else begin
      if (hit) begin
        shadow_q <= shadow_next;
      end else if (clear_watched) begin
        shadow_q <= '0;
      end
      exp_valid_q <= {exp_valid_q[TRACK_DEPTH-2:0], hit};
    end
  end

  always_ff @(posedge clk) begin
    exp_count_q <= {exp_count_q[TRACK_DEPTH-2:0], shadow_next};
    exp_base_q  <= {exp_base_q[TRACK_DEPTH-2:0], shadow_q};
  end

  // The expected codewords, through the encoder of the code.
  logic [CHECK_W-1:0] exp_check;
  logic [CHECK_W-1:0] base_check;
  logic [CHECK_W-1:0] word_check;

  ns_hsiao_enc #(
      .DATA_W(BIN_COUNT_W)
  ) u_exp_enc (
      .data_in  (exp_count_q[STAGE_W]),
      .check_out(exp_check)
  );

  ns_hsiao_enc #(
      .DATA_W(BIN_COUNT_W)
  ) u_base_enc (
      .data_in  (exp_base_q[STAGE_D]),
      .check_out(base_check)
  );

  ns_hsiao_enc #(
      .DATA_W(BIN_COUNT_W)
  ) u_word_enc (
      .data_in  (word_q[BIN_COUNT_W-1:0]),
      .check_out(word_check)
  );

  // ---------------------------------------------------------------------------
  // Assumptions: reset in the first cycle; the watched word constant and a
  // bin of the histogram.
  // ---------------------------------------------------------------------------
  logic             first_cycle_q = 1'b1;
  logic             watch_bank_q;
  logic [BIN_W-1:0] watch_bin_q;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
    watch_bank_q  <= watch_bank;
    watch_bin_q   <= watch_bin;
  end

  u_reset_first :
  assume property (@(posedge clk) !first_cycle_q || !rst_n);

  u_watch_constant :
  assume property (@(posedge clk) first_cycle_q
      || ((watch_bank == watch_bank_q) && (watch_bin == watch_bin_q)));

  u_watch_in_range :
  assume property (@(posedge clk) 32'(watch_bin) < NUM_BINS);

  // ---------------------------------------------------------------------------
  // No count lost or doubled: the write of a watched token is on the pins
  // ACC_DEPTH cycles after its acceptance with the shadow count of its
  // acceptance; any other write of the watched word is a clear (zero).
  // ---------------------------------------------------------------------------
  a_watched_write_count :
  assert property (@(posedge clk) !rst_n || !exp_valid_q[STAGE_W]
      || (wr_en[watch_bank] && (wr_addr[watch_bank] == watch_bin)
          && (wr_data[watch_bank] == {exp_check, exp_count_q[STAGE_W]})));

  a_watched_write_other :
  assert property (@(posedge clk) !rst_n || exp_valid_q[STAGE_W]
      || !(wr_en[watch_bank] && (wr_addr[watch_bank] == watch_bin))
      || (wr_data[watch_bank] == '0));

  // ---------------------------------------------------------------------------
  // No write into the readout bank: in READOUT, neither accumulation read nor
  // accumulation write goes to the readout bank, and its write pins carry
  // only the readout's read-and-clear.
  // ---------------------------------------------------------------------------
  logic ro_active;
  logic ro_bank;

  always_comb begin
    ro_active = dut.ctrl_ro_active_q;
    ro_bank   = dut.ctrl_ro_bank_q;
  end

  a_no_acc_write_readout_bank :
  assert property (@(posedge clk) !rst_n || !ro_active
      || !(dut.acc_mem_wr_w.en && (dut.acc_mem_wr_w.bank == ro_bank)));

  a_no_acc_read_readout_bank :
  assert property (@(posedge clk) !rst_n || !ro_active
      || !(dut.acc_mem_rd_m.en && (dut.acc_mem_rd_m.bank == ro_bank)));

  a_readout_bank_writes :
  assert property (@(posedge clk) !rst_n || !ro_active || !wr_en[ro_bank]
      || (dut.ro_mem_wr_x.en && (dut.ro_mem_wr_x.bank == ro_bank)
          && (wr_addr[ro_bank] == dut.ro_mem_wr_x.addr) && (wr_data[ro_bank] == '0)));

  // ---------------------------------------------------------------------------
  // Induction helpers of the count proof (sh_count.sby): the watched tokens
  // in the design's stages are the harness's, each with its count; the RAM
  // word is a clean codeword; the shadow is the newest count in flight, else
  // the RAM's; the bank control's state is legal, the readout idle outside
  // READOUT, and no watched token of the readout bank is in flight once the
  // drain has passed it.
  // ---------------------------------------------------------------------------
  sh_pkg::sh_state_e             state;
  logic              [BIN_W-1:0] ptr;
  logic                          watched_m;
  logic                          watched_d;
  logic                          watched_c;
  logic                          watched_w;
  logic                          watched_h1;
  logic                          forward_d;
  count_t                        newest;
  logic                          watch_ro_bank;

  always_comb begin
    state = dut.u_bank_ctrl.ctrl_q.state;
    ptr = dut.u_bank_ctrl.ctrl_q.ptr;
    watched_m  = dut.map_all_token_m.valid && (dut.map_all_token_m.kind == KIND_IN_RANGE)
        && (dut.map_all_token_m.bank == watch_bank) && (dut.map_all_token_m.bin == watch_bin);
    watched_d  = dut.u_accum.valid_d && (dut.u_accum.bank_d == watch_bank)
        && (dut.u_accum.bin_d == watch_bin);
    watched_c  = dut.u_accum.valid_c && (dut.u_accum.bank_c == watch_bank)
        && (dut.u_accum.bin_c == watch_bin);
    watched_w  = dut.u_accum.valid_w && (dut.u_accum.bank_w == watch_bank)
        && (dut.u_accum.bin_w == watch_bin);
    watched_h1 = dut.u_accum.valid_h1 && (dut.u_accum.bank_h1 == watch_bank)
        && (dut.u_accum.bin_h1 == watch_bin);
    forward_d = exp_valid_q[STAGE_C] || exp_valid_q[STAGE_W] || exp_valid_q[STAGE_H1];
    newest = word_q[BIN_COUNT_W-1:0];
    for (int j = STAGE_W; j >= 0; j--) begin
      if (exp_valid_q[j]) begin
        newest = exp_count_q[j];
      end
    end
    watch_ro_bank = (watch_bank != acc_bank);
  end

  h_state_legal :
  assert property (@(posedge clk) !rst_n || (state <= STATE_READOUT));

  h_drain_ptr :
  assert property (@(posedge clk) !rst_n || (state != STATE_DRAIN) || (32'(ptr) < DRAIN_CYCLES));

  h_ro_idle :
  assert property (@(posedge clk) !rst_n || ro_active
      || (!dut.u_readout.ro_q.rd_valid && !dut.u_readout.ro_q.cap_valid
          && !dut.u_readout.ro_q.dec_valid));

  h_stages :
  assert property (@(posedge clk) !rst_n
      || ((watched_m == exp_valid_q[0]) && (watched_d == exp_valid_q[STAGE_D])
          && (watched_c == exp_valid_q[STAGE_C]) && (watched_w == exp_valid_q[STAGE_W])
          && (watched_h1 == exp_valid_q[STAGE_H1])));

  h_exp_step :
  assert property (@(posedge clk) !rst_n
      || ((!exp_valid_q[STAGE_D] || (exp_count_q[STAGE_D] == ((exp_base_q[STAGE_D] == COUNT_MAX)
           ? COUNT_MAX : exp_base_q[STAGE_D] + BIN_COUNT_W'(1))))
          && (!exp_valid_q[STAGE_C] || (exp_count_q[STAGE_C] == ((exp_base_q[STAGE_C] == COUNT_MAX)
           ? COUNT_MAX : exp_base_q[STAGE_C] + BIN_COUNT_W'(1))))));

  h_read_m :
  assert property (@(posedge clk) !rst_n || !exp_valid_q[0]
      || exp_valid_q[STAGE_D] || exp_valid_q[STAGE_C] || exp_valid_q[STAGE_W]
      || (word_q[BIN_COUNT_W-1:0] == exp_base_q[0]));

  h_base_chain_m :
  assert property (@(posedge clk) !rst_n
      || ((!exp_valid_q[0] || !exp_valid_q[STAGE_D] || (exp_base_q[0] == exp_count_q[STAGE_D]))
          && (!exp_valid_q[0] || exp_valid_q[STAGE_D] || !exp_valid_q[STAGE_C]
              || (exp_base_q[0] == exp_count_q[STAGE_C]))
          && (!exp_valid_q[0] || exp_valid_q[STAGE_D] || exp_valid_q[STAGE_C]
              || !exp_valid_q[STAGE_W] || (exp_base_q[0] == exp_count_q[STAGE_W]))));

  h_count_c :
  assert property (@(posedge clk) !rst_n || !exp_valid_q[STAGE_C]
      || ((dut.u_accum.new_count_c == exp_count_q[STAGE_C]) && !dut.u_accum.uncorrectable_c));

  h_count_h1 :
  assert property (@(posedge clk) !rst_n || !exp_valid_q[STAGE_H1]
      || (dut.u_accum.count_h1 == exp_count_q[STAGE_H1]));

  h_read_d :
  assert property (@(posedge clk) !rst_n || !exp_valid_q[STAGE_D] || forward_d
      || (rd_data[watch_bank] == {base_check, exp_base_q[STAGE_D]}));

  h_base_chain :
  assert property (@(posedge clk) !rst_n
      || ((!exp_valid_q[STAGE_D] || !exp_valid_q[STAGE_C]
           || (exp_base_q[STAGE_D] == exp_count_q[STAGE_C]))
          && (!exp_valid_q[STAGE_D] || exp_valid_q[STAGE_C] || !exp_valid_q[STAGE_W]
              || (exp_base_q[STAGE_D] == exp_count_q[STAGE_W]))
          && (!exp_valid_q[STAGE_D] || exp_valid_q[STAGE_C] || exp_valid_q[STAGE_W]
              || !exp_valid_q[STAGE_H1] || (exp_base_q[STAGE_D] == exp_count_q[STAGE_H1]))));

  h_word_clean :
  assert property (@(posedge clk) !rst_n || (state == STATE_INIT) || (state == STATE_CLEAR)
      || (word_q[CODE_W-1:BIN_COUNT_W] == word_check));

  h_shadow_newest :
  assert property (@(posedge clk) !rst_n || (state == STATE_INIT) || (state == STATE_CLEAR)
      || (shadow_q == newest));

  h_clear :
  assert property (@(posedge clk) !rst_n
      || !((state == STATE_INIT) || (state == STATE_CLEAR))
      || ((shadow_q == '0) && (exp_valid_q == '0)
          && ((state == STATE_INIT) || (ptr <= watch_bin) || (word_q == '0))));

  // DRAIN's ptr counts down from DRAIN_CYCLES - 1 after the swap: with ptr
  // p the old bank's last token is at least STAGE_W - p stages on.
  h_drained :
  assert property (@(posedge clk) !rst_n || !watch_ro_bank
      || ((state == STATE_DRAIN) ? ((exp_valid_q & TRACK_DEPTH'((1 << (STAGE_W - 32'(ptr))) - 1)) == '0)
          : (exp_valid_q[STAGE_W:0] == '0)));

endmodule
