// hk_uart top level: housekeeping snapshot, pulse counters, frame start
// with overrun count, framer with CRC-16/CCITT-FALSE, fractional bit clock
// and UART transmitter, control state in TMR. Wiring only.
module hk_uart
  import hk_pkg::*;
#(
    parameter int unsigned NUM_HK    = 8,
    parameter int unsigned NUM_PULSE = 8,
    parameter int unsigned CNT_W     = 16,
    parameter int unsigned PERIOD_W  = 32,
    parameter int unsigned PARITY    = PARITY_NONE,
    parameter int unsigned STOP_BITS = 1,
    parameter int unsigned TMR_CTRL  = 1
) (
    input  logic                  clk,
    /* verilator lint_off SYNCASYNCNET */  // bound checkers sample rst_n to disable assertions
    input  logic                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  word_t [   NUM_HK-1:0] hk_in,
    input  logic  [NUM_PULSE-1:0] pulse_in,
    input  logic                  trigger,
    input  logic  [ PERIOD_W-1:0] period,
    input  logic  [    DIV_W-1:0] baud_div,
    output logic                  uart_tx,
    output logic                  busy,
    output logic                  tmr_err
);

  if (NUM_HK < MIN_NUM_HK || NUM_HK > MAX_NUM_HK) begin : gen_num_hk_check
    $fatal(1, "hk_uart: NUM_HK must be 1 to 32");
  end
  if (NUM_PULSE < MIN_NUM_PULSE || NUM_PULSE > MAX_NUM_PULSE) begin : gen_num_pulse_check
    $fatal(1, "hk_uart: NUM_PULSE must be 1 to 32");
  end
  if (CNT_W < MIN_CNT_W || CNT_W > MAX_CNT_W) begin : gen_cnt_w_check
    $fatal(1, "hk_uart: CNT_W must be 1 to 16");
  end
  if (PERIOD_W < MIN_PERIOD_W || PERIOD_W > MAX_PERIOD_W) begin : gen_period_w_check
    $fatal(1, "hk_uart: PERIOD_W must be 1 to 32");
  end
  if (PARITY > PARITY_ODD) begin : gen_parity_check
    $fatal(1, "hk_uart: PARITY must be 0 (none), 1 (even) or 2 (odd)");
  end
  if (STOP_BITS < 1 || STOP_BITS > 2) begin : gen_stop_check
    $fatal(1, "hk_uart: STOP_BITS must be 1 or 2");
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "hk_uart: TMR_CTRL must be 0 or 1");
  end

  logic                  start_all_go_c;
  word_t                 start_fr_ovr_q;
  logic                  start_fr_mismatch_q;
  word_t [   NUM_HK-1:0] snap_fr_words_q;
  word_t [NUM_PULSE-1:0] cnt_fr_words_q;
  logic                  fr_all_active_q;
  logic                  fr_tx_load_c;
  byte_t                 fr_all_byte_c;
  logic                  fr_crc_init_c;
  logic                  fr_crc_en_c;
  logic  [    CRC_W-1:0] crc_fr_value_q;
  logic                  baud_tx_bit_end_q;
  logic                  baud_fr_mismatch_q;
  logic                  tx_fr_char_end_q;
  logic                  tx_fr_mismatch_q;

  hk_start #(
      .PERIOD_W(PERIOD_W),
      .TMR_CTRL(TMR_CTRL)
  ) u_start (
      .clk                (clk),
      .rst_n              (rst_n),
      .trigger            (trigger),
      .period             (period),
      .fr_all_active_q    (fr_all_active_q),
      .start_all_go_c     (start_all_go_c),
      .start_fr_ovr_q     (start_fr_ovr_q),
      .start_fr_mismatch_q(start_fr_mismatch_q)
  );

  hk_snapshot #(
      .NUM_HK(NUM_HK)
  ) u_snapshot (
      .clk            (clk),
      .rst_n          (rst_n),
      .hk_in          (hk_in),
      .start_all_go_c (start_all_go_c),
      .snap_fr_words_q(snap_fr_words_q)
  );

  hk_pulse_cnt #(
      .NUM_PULSE(NUM_PULSE),
      .CNT_W    (CNT_W)
  ) u_pulse_cnt (
      .clk           (clk),
      .rst_n         (rst_n),
      .pulse_in      (pulse_in),
      .start_all_go_c(start_all_go_c),
      .cnt_fr_words_q(cnt_fr_words_q)
  );

  hk_framer #(
      .NUM_HK   (NUM_HK),
      .NUM_PULSE(NUM_PULSE),
      .TMR_CTRL (TMR_CTRL)
  ) u_framer (
      .clk                (clk),
      .rst_n              (rst_n),
      .start_all_go_c     (start_all_go_c),
      .snap_fr_words_q    (snap_fr_words_q),
      .cnt_fr_words_q     (cnt_fr_words_q),
      .start_fr_ovr_q     (start_fr_ovr_q),
      .crc_fr_value_q     (crc_fr_value_q),
      .tx_fr_char_end_q   (tx_fr_char_end_q),
      .start_fr_mismatch_q(start_fr_mismatch_q),
      .baud_fr_mismatch_q (baud_fr_mismatch_q),
      .tx_fr_mismatch_q   (tx_fr_mismatch_q),
      .fr_all_active_q    (fr_all_active_q),
      .fr_tx_load_c       (fr_tx_load_c),
      .fr_all_byte_c      (fr_all_byte_c),
      .fr_crc_init_c      (fr_crc_init_c),
      .fr_crc_en_c        (fr_crc_en_c),
      .tmr_err            (tmr_err)
  );

  hk_crc16 u_crc (
      .clk           (clk),
      .rst_n         (rst_n),
      .fr_crc_init_c (fr_crc_init_c),
      .fr_crc_en_c   (fr_crc_en_c),
      .fr_all_byte_c (fr_all_byte_c),
      .crc_fr_value_q(crc_fr_value_q)
  );

  hk_baud #(
      .TMR_CTRL(TMR_CTRL)
  ) u_baud (
      .clk               (clk),
      .rst_n             (rst_n),
      .baud_div          (baud_div),
      .start_all_go_c    (start_all_go_c),
      .fr_all_active_q   (fr_all_active_q),
      .baud_tx_bit_end_q (baud_tx_bit_end_q),
      .baud_fr_mismatch_q(baud_fr_mismatch_q)
  );

  hk_uart_tx #(
      .PARITY   (PARITY),
      .STOP_BITS(STOP_BITS),
      .TMR_CTRL (TMR_CTRL)
  ) u_tx (
      .clk              (clk),
      .rst_n            (rst_n),
      .fr_all_active_q  (fr_all_active_q),
      .fr_tx_load_c     (fr_tx_load_c),
      .fr_all_byte_c    (fr_all_byte_c),
      .baud_tx_bit_end_q(baud_tx_bit_end_q),
      .uart_tx          (uart_tx),
      .tx_fr_char_end_q (tx_fr_char_end_q),
      .tx_fr_mismatch_q (tx_fr_mismatch_q)
  );

  always_comb begin
    busy = fr_all_active_q;
  end

endmodule
