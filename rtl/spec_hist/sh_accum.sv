// Accumulation pipeline of the accumulating bank: read the bin (M), load the
// word on the read pins (D), decode and correct it, increment with saturation
// or restart and encode (C), write (W), then keep the last writes (H1, H2).
// The hazard unit compares every token in D with the writes ahead of it and
// forwards the nearest, so one event per cycle is taken for any bin sequence.
module sh_accum
  import ns_pkg::*;
  import sh_pkg::*;
#(
    parameter  int unsigned NUM_BINS    = 1024,
    parameter  int unsigned BIN_COUNT_W = 24,
    localparam int unsigned CHECK_W     = check_width(BIN_COUNT_W),
    localparam int unsigned CODE_W      = BIN_COUNT_W + CHECK_W
) (
    input  logic                                                       clk,
    /* verilator lint_off SYNCASYNCNET */  // bound checkers sample rst_n to disable assertions
    input  logic                                                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  sh_types#(NUM_BINS, BIN_COUNT_W)::token_t                   map_all_token_m,
    input  logic                                          [CODE_W-1:0] mem0_rd_data,
    input  logic                                          [CODE_W-1:0] mem1_rd_data,
    output sh_types#(NUM_BINS, BIN_COUNT_W)::rd_cmd_t                  acc_mem_rd_m,
    output sh_types#(NUM_BINS, BIN_COUNT_W)::wr_cmd_t                  acc_mem_wr_w,
    output sh_types#(NUM_BINS, BIN_COUNT_W)::acc_result_t              acc_all_result_c
);

  typedef sh_types#(NUM_BINS, BIN_COUNT_W)::token_t token_t;
  typedef sh_types#(NUM_BINS, BIN_COUNT_W)::rd_cmd_t rd_cmd_t;
  typedef sh_types#(NUM_BINS, BIN_COUNT_W)::wr_cmd_t wr_cmd_t;
  typedef sh_types#(NUM_BINS, BIN_COUNT_W)::acc_result_t acc_result_t;
  typedef logic [bin_width(NUM_BINS)-1:0] bin_t;
  typedef logic [BIN_COUNT_W-1:0] count_t;
  typedef logic [CODE_W-1:0] codeword_t;
  typedef logic [CHECK_W-1:0] check_t;
  // One bit per write the hazard unit forwards from: W, H1, H2.
  typedef logic [FWD_DEPTH-1:0] fwd_sel_t;

  localparam count_t COUNT_MAX = '1;
  localparam count_t COUNT_RESTART = BIN_COUNT_W'(1);
  localparam int unsigned FWD_W = 0;
  localparam int unsigned FWD_H1 = 1;
  localparam int unsigned FWD_H2 = 2;

  if (NUM_BINS < MIN_NUM_BINS || NUM_BINS > MAX_NUM_BINS) begin : gen_num_bins_check
    $fatal(1, "sh_accum: NUM_BINS must be %0d to %0d", MIN_NUM_BINS, MAX_NUM_BINS);
  end
  if (BIN_COUNT_W < MIN_BIN_COUNT_W || BIN_COUNT_W > MAX_BIN_COUNT_W) begin : gen_count_w_check
    $fatal(1, "sh_accum: BIN_COUNT_W must be %0d to %0d", MIN_BIN_COUNT_W, MAX_BIN_COUNT_W);
  end
  if (FWD_DEPTH != 3) begin : gen_fwd_depth_check
    $fatal(1, "sh_accum: the hazard unit forwards from W, H1 and H2 only");
  end

  // Stage M: the read of an in-range token.
  logic        read_m;

  // Stage D: the token whose word is on the read pins.
  logic        valid_d;
  logic        bank_d;
  bin_t        bin_d;
  codeword_t   rd_word_d;
  fwd_sel_t    match_d;
  fwd_sel_t    sel_d;

  // Stage C: the word decoded, base count chosen, incremented, encoded.
  logic        valid_c;
  logic        bank_c;
  bin_t        bin_c;
  fwd_sel_t    sel_c;
  codeword_t   raw_word_c;
  check_t      check_recomputed_c;
  check_t      syndrome_c;
  /* verilator lint_off UNUSEDSIGNAL */  // the flip vector is already applied in the corrected word
  codeword_t   flip_c;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // the corrected check bits: the count is encoded again
  codeword_t   decoded_word_c;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // clean is the absence of the other two
  ecc_status_t status_c;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        from_ram_c;
  count_t      base_c;
  logic        uncorrectable_c;
  logic        corrected_c;
  logic        saturated_c;
  count_t      new_count_c;
  check_t      new_check_c;

  // Stage W and the history of the last two writes.
  logic        valid_w;
  logic        bank_w;
  bin_t        bin_w;
  codeword_t   codeword_w;
  count_t      count_w;
  logic        valid_h1;
  logic        bank_h1;
  bin_t        bin_h1;
  count_t      count_h1;
  count_t      count_h2;

  always_comb begin
    read_m            = map_all_token_m.valid && (map_all_token_m.kind == KIND_IN_RANGE);
    acc_mem_rd_m.en   = read_m;
    acc_mem_rd_m.bank = map_all_token_m.bank;
    acc_mem_rd_m.addr = map_all_token_m.bin;
  end

  // Every stage advances every cycle. Valid bits are reset; the fields are
  // loaded with a valid token and read only with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d  <= 1'b0;
      valid_c  <= 1'b0;
      valid_w  <= 1'b0;
      valid_h1 <= 1'b0;
    end else begin
      valid_d  <= read_m;
      valid_c  <= valid_d;
      valid_w  <= valid_c;
      valid_h1 <= valid_w;
    end
  end

  always_ff @(posedge clk) begin
    if (read_m) begin
      bank_d <= map_all_token_m.bank;
      bin_d  <= map_all_token_m.bin;
    end
  end

  // Stage D: the word of the token's bank. The macros drive their read data
  // late in the cycle, after the falling edge of their clock, so it goes
  // through nothing but this multiplexer into C's raw word register.
  always_comb begin
    rd_word_d = bank_d ? mem1_rd_data : mem0_rd_data;
  end

  // Hazard unit. The tokens now in C, W and H1 are in W, H1 and H2 when
  // this token is in C; their writes are newer than the RAM word it read
  // (distances 1, 2 and 3). The nearest holds every earlier count of the bin.
  always_comb begin
    match_d[FWD_W]  = valid_c && (bank_c == bank_d) && (bin_c == bin_d);
    match_d[FWD_H1] = valid_w && (bank_w == bank_d) && (bin_w == bin_d);
    match_d[FWD_H2] = valid_h1 && (bank_h1 == bank_d) && (bin_h1 == bin_d);
    sel_d           = '0;
    if (match_d[FWD_W]) begin
      sel_d[FWD_W] = 1'b1;
    end else if (match_d[FWD_H1]) begin
      sel_d[FWD_H1] = 1'b1;
    end else if (match_d[FWD_H2]) begin
      sel_d[FWD_H2] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d) begin
      bank_c <= bank_d;
      bin_c  <= bin_d;
      sel_c  <= sel_d;
    end
  end

  // Loaded in every cycle, read only with a valid token: an enable would put
  // its multiplexer and the larger setup time of an enable flop on the read
  // data's short path.
  always_ff @(posedge clk) begin
    raw_word_c <= rd_word_d;
  end

  // Stage C: the RAM word's syndrome and correction.
  // Its own process: it reads the encoder's output, which reads raw_word_c.
  always_comb begin
    syndrome_c = check_recomputed_c ^ raw_word_c[CODE_W-1:BIN_COUNT_W];
  end

  ns_hsiao_enc #(
      .DATA_W(BIN_COUNT_W)
  ) u_check_c (
      .data_in  (raw_word_c[BIN_COUNT_W-1:0]),
      .check_out(check_recomputed_c)
  );

  ns_hsiao_dec #(
      .DATA_W(BIN_COUNT_W)
  ) u_decode_c (
      .codeword_in (raw_word_c),
      .syndrome_in (syndrome_c),
      .flip_out    (flip_c),
      .codeword_out(decoded_word_c),
      .status_out  (status_c)
  );

  // A forwarded base ignores the RAM word, errors included: that word is
  // stale and the forwarding write replaces it.
  always_comb begin
    from_ram_c = (sel_c == '0);
    if (sel_c[FWD_W]) begin
      base_c = count_w;
    end else if (sel_c[FWD_H1]) begin
      base_c = count_h1;
    end else if (sel_c[FWD_H2]) begin
      base_c = count_h2;
    end else begin
      base_c = decoded_word_c[BIN_COUNT_W-1:0];
    end
    uncorrectable_c = from_ram_c && status_c.uncorrectable;
    corrected_c     = from_ram_c && status_c.corrected;
    saturated_c     = !uncorrectable_c && (base_c == COUNT_MAX);
    if (uncorrectable_c) begin
      new_count_c = COUNT_RESTART;
    end else if (saturated_c) begin
      new_count_c = COUNT_MAX;
    end else begin
      new_count_c = base_c + BIN_COUNT_W'(1);
    end
  end

  ns_hsiao_enc #(
      .DATA_W(BIN_COUNT_W)
  ) u_encode_c (
      .data_in  (new_count_c),
      .check_out(new_check_c)
  );

  always_comb begin
    acc_all_result_c.valid         = valid_c;
    acc_all_result_c.bank          = bank_c;
    acc_all_result_c.bin           = bin_c;
    acc_all_result_c.saturated     = saturated_c;
    acc_all_result_c.corrected     = corrected_c;
    acc_all_result_c.uncorrectable = uncorrectable_c;
  end

  always_ff @(posedge clk) begin
    if (valid_c) begin
      bank_w     <= bank_c;
      bin_w      <= bin_c;
      codeword_w <= {new_check_c, new_count_c};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_w) begin
      bank_h1  <= bank_w;
      bin_h1   <= bin_w;
      count_h1 <= count_w;
    end
  end

  // H2 keeps only the count: its bank and bin were compared while in H1.
  always_ff @(posedge clk) begin
    if (valid_h1) begin
      count_h2 <= count_h1;
    end
  end

  always_comb begin
    count_w               = codeword_w[BIN_COUNT_W-1:0];
    acc_mem_wr_w.en       = valid_w;
    acc_mem_wr_w.bank     = bank_w;
    acc_mem_wr_w.addr     = bin_w;
    acc_mem_wr_w.codeword = codeword_w;
  end

endmodule
