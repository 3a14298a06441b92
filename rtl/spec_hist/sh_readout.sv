// Readout of the finished bank: the header words from the period counters,
// then every bin, read (stage R), loaded from the read pins and written back
// to zero (X), decoded (Y), through a four-entry FIFO onto a valid/ready
// stream. A word is issued only when the FIFO will have room for it, so
// back-pressure never loses one. The issue index, stage tags and FIFO
// pointers are one TMR register.
module sh_readout
  import ns_pkg::*;
  import sh_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter  int unsigned NUM_BINS    = 1024,
    parameter  int unsigned BIN_COUNT_W = 24,
    parameter  int unsigned TMR_CTRL    = 1,
    localparam int unsigned CHECK_W     = check_width(BIN_COUNT_W),
    localparam int unsigned CODE_W      = BIN_COUNT_W + CHECK_W
) (
    input  logic                                                     clk,
    /* verilator lint_off SYNCASYNCNET */  // bound checkers sample rst_n to disable assertions
    input  logic                                                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                     ctrl_ro_active_q,
    input  logic                                                     ctrl_ro_bank_q,
    input  logic                                      [PERIOD_W-1:0] ctrl_ro_period_q,
    input  logic                                                     ctrl_ro_late_q,
    input  hdr_counts_t                                              cnt_ro_counts_q,
    input  logic                                      [  CODE_W-1:0] mem0_rd_data,
    input  logic                                      [  CODE_W-1:0] mem1_rd_data,
    input  logic                                                     out_ready,
    output logic                                                     out_valid,
    output logic                                      [  WORD_W-1:0] out_data,
    output logic                                                     out_uncorr,
    output logic                                                     out_last,
    output sh_types#(NUM_BINS, BIN_COUNT_W)::rd_cmd_t                ro_mem_rd_r,
    output sh_types#(NUM_BINS, BIN_COUNT_W)::wr_cmd_t                ro_mem_wr_x,
    output ro_err_t                                                  ro_cnt_err_y,
    output logic                                                     ro_cnt_clear_y,
    output logic                                                     ro_ctrl_done_x,
    output logic                                                     ro_ctrl_mismatch_q
);

  // Readout control, held in TMR: the next word to issue, the words in the
  // read, load and decode stages, the FIFO pointers.
  typedef struct packed {
    logic [index_width(NUM_BINS)-1:0] issue_idx;
    logic                             rd_valid;
    logic [index_width(NUM_BINS)-1:0] rd_idx;
    logic                             cap_valid;
    logic [index_width(NUM_BINS)-1:0] cap_idx;
    logic                             dec_valid;
    logic [index_width(NUM_BINS)-1:0] dec_idx;
    logic [RO_FIFO_PTR_W-1:0]         fifo_wr;
    logic [RO_FIFO_PTR_W-1:0]         fifo_rd;
  } ro_state_t;
  typedef logic [CODE_W-1:0] codeword_t;
  typedef logic [index_width(NUM_BINS)-1:0] index_t;
  typedef logic [CHECK_W-1:0] check_t;
  typedef logic [RO_FIFO_PTR_W-1:0] fifo_ptr_t;
  // FIFO occupancy with the words in flight, one bit wider than a pointer.
  typedef logic [RO_FIFO_PTR_W:0] occupancy_t;

  localparam int unsigned NUM_REP = num_replicas(TMR_CTRL);
  localparam int unsigned BIN_W = bin_width(NUM_BINS);
  localparam int unsigned IDX_W = index_width(NUM_BINS);
  localparam index_t TOTAL_WORDS = IDX_W'(HDR_WORDS + NUM_BINS);
  localparam index_t LAST_WORD = IDX_W'(HDR_WORDS + NUM_BINS - 1);
  localparam index_t FIRST_BIN = IDX_W'(HDR_WORDS);
  localparam index_t RO_ERRORS_WORD = IDX_W'(HDR_RO_ERRORS);
  localparam fifo_ptr_t FIFO_DEPTH_PTR = RO_FIFO_PTR_W'(RO_FIFO_DEPTH);
  localparam occupancy_t FIFO_DEPTH_WIDE = (RO_FIFO_PTR_W + 1)'(RO_FIFO_DEPTH);

  if (NUM_BINS < MIN_NUM_BINS || NUM_BINS > MAX_NUM_BINS) begin : gen_num_bins_check
    $fatal(1, "sh_readout: NUM_BINS must be %0d to %0d", MIN_NUM_BINS, MAX_NUM_BINS);
  end
  if (BIN_COUNT_W < MIN_BIN_COUNT_W || BIN_COUNT_W > MAX_BIN_COUNT_W) begin : gen_count_w_check
    $fatal(1, "sh_readout: BIN_COUNT_W must be %0d to %0d", MIN_BIN_COUNT_W, MAX_BIN_COUNT_W);
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "sh_readout: TMR_CTRL must be 0 or 1");
  end
  if (2 ** (RO_FIFO_PTR_W - 1) != RO_FIFO_DEPTH) begin : gen_fifo_check
    $fatal(1, "sh_readout: the FIFO pointers need one bit above the FIFO index");
  end

  ro_state_t                       ro_q;
  ro_state_t                       ro_next;
  fifo_ptr_t                       fifo_count;
  logic                            fifo_bad;
  logic                            head_valid;
  logic                            pop;
  logic                            rd_word;
  logic                            rd_bin;
  logic                            cap_word;
  logic                            cap_bin;
  logic                            dec_word;
  logic                            dec_bin;
  occupancy_t                      occupancy;
  logic                            issue;
  logic                            push;
  logic                            all_issued;

  codeword_t                       rd_word_x;
  codeword_t                       raw_word_y;
  check_t                          check_recomputed_y;
  check_t                          syndrome_y;
  /* verilator lint_off UNUSEDSIGNAL */  // the flip vector is already applied in the corrected word
  codeword_t                       flip_y;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // a bin word carries the count only; clean is the absence of the other two
  codeword_t                       corrected_y;
  ecc_status_t                     status_y;
  /* verilator lint_on UNUSEDSIGNAL */
  hdr_id_t                         id_word;
  logic        [       WORD_W-1:0] header_word_y;
  ro_word_t                        word_y;

  ro_word_t    [RO_FIFO_DEPTH-1:0] fifo_mem;
  ro_word_t                        head_word;

  logic        [      NUM_REP-1:0] ro_en_rep;
  ro_state_t   [      NUM_REP-1:0] ro_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // one next state serves all replicas, so only voter 0 is read
  ro_state_t   [      NUM_REP-1:0] ro_q_rep;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            ro_mismatch;

  always_comb begin
    ro_q = ro_q_rep[0];
  end

  // A count above the depth (only upsets the voters cannot outvote) empties
  // the FIFO. Stage indices at or beyond the last word are dropped.
  always_comb begin
    fifo_count = ro_q.fifo_wr - ro_q.fifo_rd;
    fifo_bad   = (fifo_count > FIFO_DEPTH_PTR);
    head_valid = (fifo_count != '0) && !fifo_bad;
    pop        = head_valid && out_ready;
    rd_word    = ro_q.rd_valid && (ro_q.rd_idx < TOTAL_WORDS);
    rd_bin     = rd_word && (ro_q.rd_idx >= FIRST_BIN);
    cap_word   = ro_q.cap_valid && (ro_q.cap_idx < TOTAL_WORDS);
    cap_bin    = cap_word && (ro_q.cap_idx >= FIRST_BIN);
    dec_word   = ro_q.dec_valid && (ro_q.dec_idx < TOTAL_WORDS);
    dec_bin    = dec_word && (ro_q.dec_idx >= FIRST_BIN);
    all_issued = (ro_q.issue_idx >= TOTAL_WORDS);
    push       = dec_word && !fifo_bad;
  end

  // Issue only if the FIFO has room for this word once the words in R, X
  // and Y have arrived, counting the word taken in this cycle.
  always_comb begin
    occupancy = occupancy_t'(fifo_count) - occupancy_t'(pop) + occupancy_t'(rd_word) +
                occupancy_t'(cap_word) + occupancy_t'(dec_word);
    issue = ctrl_ro_active_q && !all_issued && !fifo_bad && (occupancy < FIFO_DEPTH_WIDE);
  end

  always_comb begin
    ro_next           = ro_q;
    ro_next.issue_idx = ro_q.issue_idx + IDX_W'(issue);
    ro_next.rd_valid  = issue;
    ro_next.rd_idx    = ro_q.issue_idx;
    ro_next.cap_valid = rd_word;
    ro_next.cap_idx   = ro_q.rd_idx;
    ro_next.dec_valid = cap_word;
    ro_next.dec_idx   = ro_q.cap_idx;
    ro_next.fifo_wr   = ro_q.fifo_wr + RO_FIFO_PTR_W'(push);
    ro_next.fifo_rd   = fifo_bad ? ro_q.fifo_wr : ro_q.fifo_rd + RO_FIFO_PTR_W'(pop);
    if (!ctrl_ro_active_q) begin
      // Idle outside READOUT; leaving READOUT early drops what is left.
      ro_next = '0;
    end
  end

  always_comb begin
    ro_en_rep = '1;
    ro_d_rep  = {NUM_REP{ro_next}};
  end

  ns_tmr_reg #(
      .WIDTH      ($bits(ro_state_t)),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_ro_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (ro_en_rep),
      .d_rep   (ro_d_rep),
      .q_rep   (ro_q_rep),
      .mismatch(ro_mismatch)
  );

  // Stage R: the read of a bin word.
  always_comb begin
    ro_mem_rd_r.en   = rd_bin;
    ro_mem_rd_r.bank = ctrl_ro_bank_q;
    ro_mem_rd_r.addr = BIN_W'(ro_q.rd_idx - FIRST_BIN);
  end

  // Stage X: the bin word on the read pins and its clear. The macros drive
  // their read data late in the cycle, after the falling edge of their clock,
  // so it goes through nothing but the bank multiplexer into Y's raw word.
  always_comb begin
    rd_word_x = ctrl_ro_bank_q ? mem1_rd_data : mem0_rd_data;
  end

  always_comb begin
    ro_mem_wr_x.en       = cap_bin;
    ro_mem_wr_x.bank     = ctrl_ro_bank_q;
    ro_mem_wr_x.addr     = BIN_W'(ro_q.cap_idx - FIRST_BIN);
    ro_mem_wr_x.codeword = '0;
  end

  // Data, loaded in every cycle and read only with a bin word in Y: an
  // enable would put its multiplexer and the larger setup time of an enable
  // flop on the read data's short path.
  always_ff @(posedge clk) begin
    raw_word_y <= rd_word_x;
  end

  // Stage Y: the bin word decoded, or the header word formed.
  // Its own process: it reads the encoder's output, which reads raw_word_y.
  always_comb begin
    syndrome_y = check_recomputed_y ^ raw_word_y[CODE_W-1:BIN_COUNT_W];
  end

  ns_hsiao_enc #(
      .DATA_W(BIN_COUNT_W)
  ) u_check_y (
      .data_in  (raw_word_y[BIN_COUNT_W-1:0]),
      .check_out(check_recomputed_y)
  );

  ns_hsiao_dec #(
      .DATA_W(BIN_COUNT_W)
  ) u_decode_y (
      .codeword_in (raw_word_y),
      .syndrome_in (syndrome_y),
      .flip_out    (flip_y),
      .codeword_out(corrected_y),
      .status_out  (status_y)
  );

  always_comb begin
    id_word.mark   = HDR_MARK;
    id_word.zero   = '0;
    id_word.late   = ctrl_ro_late_q;
    id_word.period = ctrl_ro_period_q;
    unique case (ro_q.dec_idx)
      IDX_W'(HDR_ID): header_word_y = id_word;
      IDX_W'(HDR_LIVE): header_word_y = cnt_ro_counts_q.live;
      IDX_W'(HDR_EVENTS): header_word_y = cnt_ro_counts_q.events;
      IDX_W'(HDR_UNDERFLOW): header_word_y = cnt_ro_counts_q.underflow;
      IDX_W'(HDR_OVERFLOW): header_word_y = cnt_ro_counts_q.overflow;
      IDX_W'(HDR_SATURATED): header_word_y = cnt_ro_counts_q.saturated;
      IDX_W'(HDR_ACC_ERRORS):
      header_word_y = {cnt_ro_counts_q.acc_corr, cnt_ro_counts_q.acc_uncorr};
      IDX_W'(HDR_RO_ERRORS): header_word_y = {cnt_ro_counts_q.ro_corr, cnt_ro_counts_q.ro_uncorr};
      default: header_word_y = '0;
    endcase
  end

  // A double error goes out as read, flagged; a single one corrected.
  always_comb begin
    word_y.last = (ro_q.dec_idx == LAST_WORD);
    if (!dec_bin) begin
      word_y.data   = header_word_y;
      word_y.uncorr = 1'b0;
    end else if (status_y.uncorrectable) begin
      word_y.data   = WORD_W'(raw_word_y[BIN_COUNT_W-1:0]);
      word_y.uncorr = 1'b1;
    end else begin
      word_y.data   = WORD_W'(corrected_y[BIN_COUNT_W-1:0]);
      word_y.uncorr = 1'b0;
    end
  end

  always_comb begin
    ro_cnt_err_y.corrected     = dec_bin && status_y.corrected;
    ro_cnt_err_y.uncorrectable = dec_bin && status_y.uncorrectable;
    ro_cnt_clear_y             = dec_word && (ro_q.dec_idx == RO_ERRORS_WORD);
  end

  // FIFO storage: data, written only with a word and read only while valid.
  always_ff @(posedge clk) begin
    if (push) begin
      fifo_mem[ro_q.fifo_wr[RO_FIFO_PTR_W-2:0]] <= word_y;
    end
  end

  always_comb begin
    head_word = fifo_mem[ro_q.fifo_rd[RO_FIFO_PTR_W-2:0]];
    out_valid = head_valid;
    if (head_valid) begin
      out_data   = head_word.data;
      out_uncorr = head_word.uncorr;
      out_last   = head_word.last;
    end else begin
      out_data   = '0;
      out_uncorr = 1'b0;
      out_last   = 1'b0;
    end
  end

  // Done in the cycle the last word is taken, or at once if nothing is left
  // (only after an upset dropped a word).
  always_comb begin
    ro_ctrl_done_x = ctrl_ro_active_q && all_issued && !rd_word && !cap_word && !dec_word &&
                     ((fifo_count == '0) || ((fifo_count == RO_FIFO_PTR_W'(1)) && pop));
    ro_ctrl_mismatch_q = ro_mismatch;
  end

endmodule
