// Bound checker for hk_uart_tx: each character loaded is sent as its start
// bit, eight data bits LSB first, the parity bit and the stop bits, one bit
// per bit period, and ends at exactly its CHAR_BITS-th bit end.
module hk_tx_chk
  import hk_pkg::*;
#(
    parameter int unsigned PARITY    = PARITY_NONE,
    parameter int unsigned STOP_BITS = 1
) (
    input logic  clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic  fr_all_active_q,
    input logic  fr_tx_load_c,
    input byte_t fr_all_byte_c,
    input logic  baud_tx_bit_end_q,
    input logic  tx_fr_char_end_q,
    input logic  uart_tx
);

  localparam int unsigned CHAR_BITS = char_bits(PARITY, STOP_BITS);
  localparam int unsigned COUNT_W = 5;
  localparam logic [COUNT_W-1:0] LAST_BIT = COUNT_W'(CHAR_BITS - 1);

  logic [CHAR_BITS-1:0] char_line;
  logic [CHAR_BITS-1:0] char_q;
  logic [  COUNT_W-1:0] bits_q;
  logic                 loaded_q;
  logic                 line_expect;

  // The character as it must appear on the line, start bit first; written
  // here from the character table, not from the transmitter's shift register.
  always_comb begin
    char_line = '1;
    char_line[BIT_START] = 1'b0;
    char_line[BIT_DATA_LAST:BIT_DATA_FIRST] = fr_all_byte_c;
    if (PARITY == PARITY_EVEN) begin
      char_line[BIT_PARITY] = ^fr_all_byte_c;
    end else if (PARITY == PARITY_ODD) begin
      char_line[BIT_PARITY] = ~^fr_all_byte_c;
    end
  end

  // The bit of the loaded character that the line must show now.
  always_comb begin
    line_expect = 1'b1;
    for (int b = 0; b < int'(CHAR_BITS); b++) begin
      if (bits_q == COUNT_W'(b)) begin
        line_expect = char_q[b];
      end
    end
  end

  // The character loaded last and the bit ends since its load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      char_q   <= '1;
      bits_q   <= '0;
      loaded_q <= 1'b0;
    end else if (fr_tx_load_c) begin
      char_q   <= char_line;
      bits_q   <= '0;
      loaded_q <= 1'b1;
    end else if (!fr_all_active_q) begin
      bits_q   <= '0;
      loaded_q <= 1'b0;
    end else if (baud_tx_bit_end_q) begin
      bits_q <= bits_q + COUNT_W'(1);
    end
  end

  a_line_bit :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fr_all_active_q && loaded_q |-> (bits_q <= LAST_BIT) && (uart_tx == line_expect))
  else $error("hk_tx_chk: line %0b in bit %0d of character %b", uart_tx, bits_q, char_q);

  a_char_end :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fr_all_active_q |-> tx_fr_char_end_q == (baud_tx_bit_end_q && (bits_q == LAST_BIT)))
  else $error("hk_tx_chk: character end not at bit end %0d", CHAR_BITS);

  a_load_at_char_end :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fr_all_active_q && fr_tx_load_c |-> tx_fr_char_end_q)
  else $error("hk_tx_chk: a character loaded before the last one ended");

  // Cover points: characters all zeros and all ones on the line, and a
  // character loaded at the end of the one before.
  c_char_zero :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fr_all_active_q && fr_tx_load_c && (fr_all_byte_c == '0));

  c_char_ones :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fr_all_active_q && fr_tx_load_c && (fr_all_byte_c == '1));

  if (PARITY != PARITY_NONE) begin : gen_parity
    c_parity_one :
    cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
        fr_all_active_q && (bits_q == COUNT_W'(BIT_PARITY)) && uart_tx);

    c_parity_zero :
    cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
        fr_all_active_q && (bits_q == COUNT_W'(BIT_PARITY)) && !uart_tx);
  end

endmodule

bind hk_uart_tx hk_tx_chk #(
    .PARITY   (PARITY),
    .STOP_BITS(STOP_BITS)
) u_hk_tx_chk (.*);
