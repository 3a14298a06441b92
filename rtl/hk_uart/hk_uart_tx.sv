// UART transmitter: a shift register holding the start, data and parity
// bits, bit 0 on the line, shifted at each bit end with ones shifted in for
// the stop bits, and its bit step, both in TMR; all ones between frames.
module hk_uart_tx
  import hk_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter int unsigned PARITY    = PARITY_NONE,
    parameter int unsigned STOP_BITS = 1,
    parameter int unsigned TMR_CTRL  = 1
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  fr_all_active_q,
    input  logic  fr_tx_load_c,
    input  byte_t fr_all_byte_c,
    input  logic  baud_tx_bit_end_q,
    output logic  uart_tx,
    output logic  tx_fr_char_end_q,
    output logic  tx_fr_mismatch_q
);

  localparam int unsigned NUM_REP = num_replicas(TMR_CTRL);
  localparam int unsigned CHAR_BITS = char_bits(PARITY, STOP_BITS);
  localparam int unsigned SHIFT_W = shift_bits(PARITY);
  localparam bit_idx_t LAST_BIT = bit_idx_t'(CHAR_BITS - 1);

  if (PARITY > PARITY_ODD) begin : gen_parity_check
    $fatal(1, "hk_uart_tx: PARITY must be 0 (none), 1 (even) or 2 (odd)");
  end
  if (STOP_BITS < 1 || STOP_BITS > 2) begin : gen_stop_check
    $fatal(1, "hk_uart_tx: STOP_BITS must be 1 or 2");
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "hk_uart_tx: TMR_CTRL must be 0 or 1");
  end

  typedef struct packed {
    logic [SHIFT_W-1:0] shift;
    bit_idx_t           bit_idx;
  } tx_state_t;

  localparam tx_state_t IDLE_STATE = '{shift: '1, bit_idx: '0};

  tx_state_t               tx_q;
  tx_state_t               tx_next;
  logic      [SHIFT_W-1:0] char_new;
  /* verilator lint_off UNUSEDSIGNAL */  // not read without parity
  logic                    parity_bit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    char_end;
  logic      [NUM_REP-1:0] tx_en_rep;
  tx_state_t [NUM_REP-1:0] tx_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // one next state serves all replicas, so only voter 0 is read
  tx_state_t [NUM_REP-1:0] tx_q_rep;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    tx_q = tx_q_rep[0];
  end

  // {parity, data LSB first, start bit}; the ones shifted in behind them
  // are the stop bits and the idle line. Odd parity is even parity inverted.
  always_comb begin
    parity_bit = (^fr_all_byte_c) ^ (PARITY != PARITY_EVEN);
  end

  if (PARITY == PARITY_NONE) begin : gen_no_parity
    always_comb begin
      char_new[BIT_START]                    = 1'b0;
      char_new[BIT_DATA_LAST:BIT_DATA_FIRST] = fr_all_byte_c;
    end
  end else begin : gen_parity
    always_comb begin
      char_new[BIT_START]                    = 1'b0;
      char_new[BIT_DATA_LAST:BIT_DATA_FIRST] = fr_all_byte_c;
      char_new[BIT_PARITY]                   = parity_bit;
    end
  end

  // A step above the last one ends the character like the last stop bit.
  always_comb begin
    char_end = baud_tx_bit_end_q && (tx_q.bit_idx >= LAST_BIT);
  end

  always_comb begin
    if (fr_tx_load_c) begin
      tx_next = '{shift: char_new, bit_idx: '0};
    end else if (!fr_all_active_q) begin
      tx_next = IDLE_STATE;
    end else if (char_end) begin
      tx_next = '{shift: {1'b1, tx_q.shift[SHIFT_W-1:1]}, bit_idx: '0};
    end else begin
      tx_next = '{shift: {1'b1, tx_q.shift[SHIFT_W-1:1]}, bit_idx: tx_q.bit_idx + bit_idx_t'(1)};
    end
  end

  always_comb begin
    tx_en_rep = {NUM_REP{fr_tx_load_c || !fr_all_active_q || baud_tx_bit_end_q}};
    tx_d_rep  = {NUM_REP{tx_next}};
  end

  ns_tmr_reg #(
      .WIDTH      ($bits(tx_state_t)),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE(IDLE_STATE)
  ) u_tx_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (tx_en_rep),
      .d_rep   (tx_d_rep),
      .q_rep   (tx_q_rep),
      .mismatch(tx_fr_mismatch_q)
  );

  // The line is a voted flop: no logic after it that could glitch.
  always_comb begin
    uart_tx          = tx_q.shift[BIT_START];
    tx_fr_char_end_q = char_end;
  end

endmodule
