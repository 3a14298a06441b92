// evt_builder shared definitions: buffer word types and formats, timestamp
// geometry, parameter limits, the capture entry and the latency bound.
package eb_pkg;

  // Buffer words and their fields, fixed by the word format.
  localparam int unsigned WORD_W = 32;
  localparam int unsigned TYPE_W = 2;
  localparam int unsigned CH_FIELD_W = 4;
  localparam int unsigned HEIGHT_FIELD_W = 12;
  localparam int unsigned STATUS_CODE_W = 4;

  // Timestamp: the fine part goes into every hit word, the epoch into epoch words.
  localparam int unsigned TS_W = 44;
  localparam int unsigned FINE_W = 14;
  localparam int unsigned EPOCH_W = TS_W - FINE_W;

  // Lost-hit count in a status word, and the lost_count output.
  localparam int unsigned LOST_W = 26;
  localparam int unsigned LOST_TOTAL_W = 32;

  // Parameter limits.
  localparam int unsigned MIN_NUM_CH = 2;
  localparam int unsigned MAX_NUM_CH = 2 ** CH_FIELD_W;
  localparam int unsigned MIN_PH_W = 1;
  localparam int unsigned MAX_PH_W = HEIGHT_FIELD_W;
  localparam int unsigned MIN_FIFO_DEPTH = 2;
  localparam int unsigned MAX_FIFO_DEPTH = 256;

  // Strobe to wr_req of an isolated hit: capture, push, FIFO, request.
  localparam int unsigned LATENCY_MIN = 3;
  // Most words one capture can put into the stream: epoch, then status for a
  // loss counted after that epoch word, the epoch again, hit.
  localparam int unsigned WORDS_PER_CAPTURE_MAX = 4;

  typedef enum logic [TYPE_W-1:0] {
    WORD_EMPTY  = 2'b00,
    WORD_HIT    = 2'b01,
    WORD_EPOCH  = 2'b10,
    WORD_STATUS = 2'b11
  } word_type_e;

  typedef enum logic [STATUS_CODE_W-1:0] {STATUS_LOST = 4'b0001} status_code_e;

  typedef struct packed {
    word_type_e                kind;
    logic [CH_FIELD_W-1:0]     channel;
    logic [FINE_W-1:0]         fine;
    logic [HEIGHT_FIELD_W-1:0] height;
  } hit_word_t;

  typedef struct packed {
    word_type_e         kind;
    logic [EPOCH_W-1:0] epoch;
  } epoch_word_t;

  typedef struct packed {
    word_type_e        kind;
    status_code_e      code;
    logic [LOST_W-1:0] count;
  } status_word_t;

  typedef logic [WORD_W-1:0] word_t;

  // A capture register: the hit's full timestamp and its zero-extended height.
  typedef struct packed {
    logic [TS_W-1:0]           time_stamp;
    logic [HEIGHT_FIELD_W-1:0] height;
  } capture_t;

  /* verilator coverage_off */  // constant functions: never called by a process, so never run in simulation
  // Strobe to wr_req bound for a hit that is not lost, with the ring never
  // short of space and a grant at least every frame_len cycles: ahead of its
  // word are at most fifo_depth FIFO words, four words for each other
  // capture and its own three.
  function automatic int unsigned latency_max(
      input int unsigned frame_len, input int unsigned fifo_depth, input int unsigned num_ch);
    return LATENCY_MIN + frame_len * (fifo_depth + WORDS_PER_CAPTURE_MAX * num_ch - 1);
  endfunction

  // Bits of a count from 0 to max_value.
  function automatic int unsigned count_width(input int unsigned max_value);
    return $clog2(max_value + 1);
  endfunction

  // The age matrix without its always-zero diagonal.
  function automatic int unsigned age_matrix_bits(input int unsigned num_ch);
    return num_ch * (num_ch - 1);
  endfunction
  /* verilator coverage_on */

  // Where the age register stores older[row][col], row != col: row by row,
  // each row without its diagonal entry.
  function automatic int unsigned age_matrix_bit(input int unsigned row, input int unsigned col,
                                                 input int unsigned num_ch);
    return row * (num_ch - 1) + ((col > row) ? col - 1 : col);
  endfunction

endpackage
