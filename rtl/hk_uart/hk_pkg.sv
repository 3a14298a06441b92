// hk_uart shared definitions: word and divisor widths, parameter limits, the
// frame layout and its byte positions, the character's bit steps, the framer
// modes, and the packed state structs held in TMR.
package hk_pkg;

  // Housekeeping words, pulse counts and the overrun count go out as 16-bit
  // big-endian words; the line carries 8-bit characters.
  localparam int unsigned WORD_W = 16;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned OVR_W = 16;
  localparam int unsigned FCNT_W = 16;
  localparam int unsigned CRC_W = 16;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [BYTE_W-1:0] byte_t;

  // Parameter limits.
  localparam int unsigned MIN_NUM_HK = 1;
  localparam int unsigned MAX_NUM_HK = 32;
  localparam int unsigned MIN_NUM_PULSE = 1;
  localparam int unsigned MAX_NUM_PULSE = 32;
  localparam int unsigned MIN_CNT_W = 1;
  localparam int unsigned MAX_CNT_W = WORD_W;
  localparam int unsigned MIN_PERIOD_W = 1;
  localparam int unsigned MAX_PERIOD_W = 32;

  // Parity of a character, the PARITY parameter.
  localparam int unsigned PARITY_NONE = 0;
  localparam int unsigned PARITY_EVEN = 1;
  localparam int unsigned PARITY_ODD = 2;

  // Baud divisor: clock cycles per bit in sixteenths, a 16-bit integer part
  // above a 4-bit fraction. Below two cycles per bit it is raised to two.
  localparam int unsigned DIV_FRAC_W = 4;
  localparam int unsigned DIV_INT_W = 16;
  localparam int unsigned DIV_W = DIV_INT_W + DIV_FRAC_W;
  localparam logic [DIV_W-1:0] MIN_BAUD_DIV = DIV_W'(32);

  typedef struct packed {
    logic [DIV_INT_W-1:0]  int_part;
    logic [DIV_FRAC_W-1:0] frac_part;
  } baud_div_t;

  // Frame layout: two sync bytes, the frame counter, the length byte, the
  // words, the CRC. Byte positions from the first sync byte.
  localparam byte_t SYNC_HI = 8'hEB;
  localparam byte_t SYNC_LO = 8'h90;
  localparam int unsigned BYTE_SYNC_HI = 0;
  localparam int unsigned BYTE_SYNC_LO = 1;
  localparam int unsigned BYTE_FCNT_HI = 2;
  localparam int unsigned BYTE_FCNT_LO = 3;
  localparam int unsigned BYTE_LEN = 4;
  localparam int unsigned BYTE_WORDS = 5;

  // CRC-16/CCITT-FALSE: no reflection, no final XOR.
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [CRC_W-1:0] CRC_INIT = 16'hFFFF;

  // Words in a frame: housekeeping words, pulse counts, the overrun count.
  function automatic int unsigned num_words(input int unsigned num_hk,
                                            input int unsigned num_pulse);
    return num_hk + num_pulse + 1;
  endfunction

  // The length byte: bytes of words between it and the CRC.
  function automatic int unsigned frame_len(input int unsigned num_hk,
                                            input int unsigned num_pulse);
    return 2 * num_words(num_hk, num_pulse);
  endfunction

  // Bytes on the line per frame, sync to CRC.
  function automatic int unsigned frame_bytes(input int unsigned num_hk,
                                              input int unsigned num_pulse);
    return BYTE_WORDS + frame_len(num_hk, num_pulse) + 2;
  endfunction

  // Byte index bits: just enough for the frame, so that every bit of the
  // framer state toggles in operation and no replica bit is a constant.
  function automatic int unsigned byte_idx_width(input int unsigned num_hk,
                                                 input int unsigned num_pulse);
    return $clog2(frame_bytes(num_hk, num_pulse));
  endfunction

  // Character steps on the line, LSB first after the start bit.
  localparam int unsigned BIT_START = 0;
  localparam int unsigned BIT_DATA_FIRST = 1;
  localparam int unsigned BIT_DATA_LAST = 8;
  localparam int unsigned BIT_IDX_W = 4;

  typedef logic [BIT_IDX_W-1:0] bit_idx_t;

  // Bits per character: start, eight data bits, parity if any, stop bits.
  function automatic int unsigned char_bits(input int unsigned parity,
                                            input int unsigned stop_bits);
    return 1 + BYTE_W + ((parity != PARITY_NONE) ? 1 : 0) + stop_bits;
  endfunction

  // Parity bit position; meaningful only with parity.
  localparam int unsigned BIT_PARITY = BIT_DATA_LAST + 1;

  // Bits the shift register holds: start, data and parity. The stop bits
  // are the ones shifted in behind them.
  function automatic int unsigned shift_bits(input int unsigned parity);
    return 1 + BYTE_W + ((parity != PARITY_NONE) ? 1 : 0);
  endfunction

  // Framer mode, two bits apart so that one upset of a single copy lands on
  // an illegal code, which the framer leaves for FR_IDLE.
  typedef enum logic [1:0] {
    FR_IDLE = 2'b00,
    FR_SEND = 2'b11
  } fr_mode_e;

  // Bit clock state: the divisor latched at the frame start, the cycles left
  // in the current bit after this one, and the fraction accumulator.
  typedef struct packed {
    baud_div_t             div;
    logic [DIV_INT_W-1:0]  bit_left;
    logic [DIV_FRAC_W-1:0] frac_acc;
  } baud_state_t;

endpackage
