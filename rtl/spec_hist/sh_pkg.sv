// spec_hist shared definitions: parameter limits, pipeline depths, header
// layout, bank-control states and the packed structs that pass between units.
package sh_pkg;

  import ns_pkg::check_width;

  // Parameter limits.
  localparam int unsigned MIN_VALUE_W = 2;
  localparam int unsigned MAX_VALUE_W = 32;
  localparam int unsigned MIN_NUM_BINS = 8;
  localparam int unsigned MAX_NUM_BINS = 65536;
  localparam int unsigned MIN_BIN_COUNT_W = 8;
  localparam int unsigned MAX_BIN_COUNT_W = 32;

  // Readout words and the header.
  localparam int unsigned WORD_W = 32;
  localparam int unsigned HDR_WORDS = 8;
  localparam logic [7:0] HDR_MARK = 8'hA5;
  localparam int unsigned PERIOD_W = 16;
  localparam int unsigned HDR_COUNT_W = 32;
  localparam int unsigned ERR_COUNT_W = 16;

  // Header word indices.
  localparam int unsigned HDR_ID = 0;
  localparam int unsigned HDR_LIVE = 1;
  localparam int unsigned HDR_EVENTS = 2;
  localparam int unsigned HDR_UNDERFLOW = 3;
  localparam int unsigned HDR_OVERFLOW = 4;
  localparam int unsigned HDR_SATURATED = 5;
  localparam int unsigned HDR_ACC_ERRORS = 6;
  localparam int unsigned HDR_RO_ERRORS = 7;

  // Accumulation: acceptance to write pins, and the writes still newer than
  // the RAM word a token reads (distances 1 to ACC_DEPTH - 1).
  localparam int unsigned ACC_DEPTH = 4;
  localparam int unsigned FWD_DEPTH = ACC_DEPTH - 1;
  // After a swap the old bank's last write is ACC_DEPTH cycles away; the
  // readout starts only after it.
  localparam int unsigned DRAIN_CYCLES = ACC_DEPTH;

  // Readout: issue, read stage R, load stage X, decode stage Y, FIFO, then the output.
  localparam int unsigned RO_FIFO_DEPTH = 4;
  localparam int unsigned RO_FIFO_PTR_W = 3;

  typedef enum logic [2:0] {
    STATE_INIT    = 3'b000,
    STATE_CLEAR   = 3'b001,
    STATE_ACCUM   = 3'b010,
    STATE_DRAIN   = 3'b011,
    STATE_READOUT = 3'b100
  } sh_state_e;

  typedef enum logic [1:0] {
    KIND_IN_RANGE  = 2'd0,
    KIND_UNDERFLOW = 2'd1,
    KIND_OVERFLOW  = 2'd2
  } bin_kind_e;

  // The readout bank's period counters and the readout error counters, as
  // the header shows them.
  typedef struct packed {
    logic [HDR_COUNT_W-1:0] live;
    logic [HDR_COUNT_W-1:0] events;
    logic [HDR_COUNT_W-1:0] underflow;
    logic [HDR_COUNT_W-1:0] overflow;
    logic [HDR_COUNT_W-1:0] saturated;
    logic [ERR_COUNT_W-1:0] acc_corr;
    logic [ERR_COUNT_W-1:0] acc_uncorr;
    logic [ERR_COUNT_W-1:0] ro_corr;
    logic [ERR_COUNT_W-1:0] ro_uncorr;
  } hdr_counts_t;

  // Header word 0.
  typedef struct packed {
    logic [7:0]          mark;
    logic [6:0]          zero;
    logic                late;
    logic [PERIOD_W-1:0] period;
  } hdr_id_t;

  // Readout-path outcome of one decoded bin word.
  typedef struct packed {
    logic corrected;
    logic uncorrectable;
  } ro_err_t;

  // One readout FIFO entry.
  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic              uncorr;
    logic              last;
  } ro_word_t;

  /* verilator coverage_off */  // constant functions: run only at elaboration, never in simulation
  // Bits of a bin address; at least one.
  function automatic int unsigned bin_width(input int unsigned num_bins);
    return (num_bins > 1) ? $clog2(num_bins) : 1;
  endfunction

  // Bits of a readout word index, up to and including the word count.
  function automatic int unsigned index_width(input int unsigned num_bins);
    return $clog2(HDR_WORDS + num_bins + 1);
  endfunction

  // Bits of the bin shift input.
  function automatic int unsigned shift_width(input int unsigned value_w);
    return (value_w > 1) ? $clog2(value_w) : 1;
  endfunction
  /* verilator coverage_on */

  // Width-dependent types. The class is only a parameterized namespace for
  // typedefs: it is never constructed.
  /* verilator lint_off DECLFILENAME */  // a type namespace inside the package, not a file's unit
  /* verilator coverage_off */  // never constructed: its implicit constructor never runs
  class sh_types #(
      int unsigned NUM_BINS    = 1024,
      int unsigned BIN_COUNT_W = 24
  );
    localparam int unsigned BIN_W = bin_width(NUM_BINS);
    localparam int unsigned CHECK_W = check_width(BIN_COUNT_W);
    localparam int unsigned CODE_W = BIN_COUNT_W + CHECK_W;
    localparam int unsigned IDX_W = index_width(NUM_BINS);

    typedef logic [BIN_W-1:0] bin_t;
    typedef logic [BIN_COUNT_W-1:0] count_t;
    typedef logic [CODE_W-1:0] codeword_t;
    typedef logic [IDX_W-1:0] index_t;

    // One event through the accumulation pipeline; bank rides with it.
    typedef struct packed {
      logic             valid;
      logic             bank;
      bin_kind_e        kind;
      logic [BIN_W-1:0] bin;
    } token_t;

    typedef struct packed {
      logic             en;
      logic             bank;
      logic [BIN_W-1:0] addr;
    } rd_cmd_t;

    typedef struct packed {
      logic              en;
      logic              bank;
      logic [BIN_W-1:0]  addr;
      logic [CODE_W-1:0] codeword;
    } wr_cmd_t;

    // The clear after reset: the zero codeword into both banks.
    typedef struct packed {
      logic             en;
      logic [BIN_W-1:0] addr;
    } clear_cmd_t;

    // Stage C's outcome; uncorrectable comes alone, corrected may come with saturated.
    typedef struct packed {
      logic             valid;
      logic             bank;
      logic [BIN_W-1:0] bin;
      logic             saturated;
      logic             corrected;
      logic             uncorrectable;
    } acc_result_t;

  endclass
  /* verilator coverage_on */
  /* verilator lint_on DECLFILENAME */

endpackage
