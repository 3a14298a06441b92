// Bound checker for spec_hist's bin memories: one source per port, no
// address past NUM_BINS, nothing but read-and-clear on the bank being read
// out, read data loaded into a register in the cycle it is on the pins and
// decoded in the next, and conservation of counts: the checker keeps each
// word's newest count from the write pins and each bin's tokens in flight,
// so that every accumulation write must be the newest count plus one (or the
// maximum, or a restart at one), no bin is read out or cleared with events
// still in flight, and every bin word sent is the count stored.
module sh_mem_chk
  import sh_pkg::*;
#(
    parameter  int unsigned NUM_BINS    = 1024,
    parameter  int unsigned BIN_COUNT_W = 24,
    localparam int unsigned BIN_W       = bin_width(NUM_BINS),
    localparam int unsigned CHECK_W     = ns_pkg::check_width(BIN_COUNT_W),
    localparam int unsigned CODE_W      = BIN_COUNT_W + CHECK_W
) (
    input logic                                                       clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                                                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input sh_types#(NUM_BINS, BIN_COUNT_W)::token_t                   map_all_token_m,
    input sh_types#(NUM_BINS, BIN_COUNT_W)::rd_cmd_t                  acc_mem_rd_m,
    input sh_types#(NUM_BINS, BIN_COUNT_W)::wr_cmd_t                  acc_mem_wr_w,
    input sh_types#(NUM_BINS, BIN_COUNT_W)::acc_result_t              acc_all_result_c,
    input sh_types#(NUM_BINS, BIN_COUNT_W)::clear_cmd_t               ctrl_mem_clear_q,
    input sh_types#(NUM_BINS, BIN_COUNT_W)::rd_cmd_t                  ro_mem_rd_r,
    input sh_types#(NUM_BINS, BIN_COUNT_W)::wr_cmd_t                  ro_mem_wr_x,
    input ro_err_t                                                    ro_cnt_err_y,
    input logic                                                       ctrl_ro_active_q,
    input logic                                                       ctrl_ro_bank_q,
    input logic                                                       ctrl_all_bank_q,
    input logic                                                       ctrl_cnt_hold_q,
    input logic                                                       ctrl_cnt_swap_a,
    input logic                                                       mem0_rd_en,
    input logic                                          [ BIN_W-1:0] mem0_rd_addr,
    input logic                                                       mem0_wr_en,
    input logic                                          [ BIN_W-1:0] mem0_wr_addr,
    input logic                                          [CODE_W-1:0] mem0_wr_data,
    input logic                                          [CODE_W-1:0] mem0_rd_data,
    input logic                                                       mem1_rd_en,
    input logic                                          [ BIN_W-1:0] mem1_rd_addr,
    input logic                                                       mem1_wr_en,
    input logic                                          [ BIN_W-1:0] mem1_wr_addr,
    input logic                                          [CODE_W-1:0] mem1_wr_data,
    input logic                                          [CODE_W-1:0] mem1_rd_data,
    input logic                                                       out_valid,
    input logic                                                       out_ready,
    input logic                                          [WORD_W-1:0] out_data,
    input logic                                                       out_uncorr,
    input logic                                                       out_last,
    // The read data registers: stage C's raw word and the readout's Y raw word.
    input logic                                          [CODE_W-1:0] raw_word_c,
    input logic                                          [CODE_W-1:0] raw_word_y
);

  localparam int unsigned WORDS = HDR_WORDS + NUM_BINS;
  localparam int unsigned IDX_W = $clog2(WORDS + 1);
  localparam logic [BIN_COUNT_W-1:0] COUNT_MAX = '1;
  // Tokens of one bin in flight: M, D, C and W at most.
  localparam int unsigned FLIGHT_W = 3;
  // Words the checker decodes: C's raw word and the word on the read pins in
  // D, Y's raw word and the word on the read pins in X.
  localparam int unsigned DEC_C = 0;
  localparam int unsigned DEC_D_PINS = 1;
  localparam int unsigned DEC_Y = 2;
  localparam int unsigned DEC_X_PINS = 3;

  logic [1:0] rd_en;
  logic [1:0][BIN_W-1:0] rd_addr;
  logic [1:0] wr_en;
  logic [1:0][BIN_W-1:0] wr_addr;
  logic [1:0][CODE_W-1:0] wr_data;
  logic [1:0][CODE_W-1:0] rd_data;
  logic [1:0] acc_rd_b;
  logic [1:0] ro_rd_b;
  logic [1:0] acc_wr_b;
  logic [1:0] ro_wr_b;
  logic token_in_range;
  logic [BIN_COUNT_W-1:0] w_count;
  logic [CHECK_W-1:0] w_check;
  logic [BIN_COUNT_W-1:0] w_expected;
  logic [BIN_COUNT_W-1:0] stored_w;
  logic [FLIGHT_W-1:0] flight_w;
  logic known_w;
  logic taken;
  logic [IDX_W-1:0] word_q;
  logic [BIN_W-1:0] out_bin;
  logic [BIN_W-1:0] ro_next_q;

  // Per bank and bin: the newest count on the write pins, whether the word
  // was ever written since reset, the tokens in flight and the count the
  // readout found (for the word sent later).
  logic [BIN_COUNT_W-1:0] stored_q[2][NUM_BINS];
  logic known_q[2][NUM_BINS];
  logic [FLIGHT_W-1:0] flight_q[2][NUM_BINS];
  logic [BIN_COUNT_W-1:0] snap_q[2][NUM_BINS];
  /* verilator lint_off UNUSEDSIGNAL */  // the corrected flag does not rule the count written
  sh_types #(NUM_BINS, BIN_COUNT_W)::acc_result_t result_q;
  /* verilator lint_on UNUSEDSIGNAL */
  // In-range tokens of the last four M cycles (valid, bank, bin), newest first.
  logic [3:0] hist_valid_q;
  logic [3:0] hist_bank_q;
  logic [3:0][BIN_W-1:0] hist_bin_q;
  logic [3:0] match;
  // The nearest earlier token of the same bank and bin, by distance.
  logic [3:0] nearest;
  // Whether the tokens now in D and in C take a forwarded count (an earlier
  // token of their bin 1 to 3 cycles ahead), from the checker's own history.
  logic forward_d_q;
  logic forward_c_q;
  // The read pins' word of the token in D, and of the readout bank in X,
  // each as it was at the end of that cycle; a bin word in Y and its bin.
  logic [CODE_W-1:0] d_pins_q;
  logic [CODE_W-1:0] x_pins_q;
  logic y_bin_q;
  logic y_bank_q;
  logic [BIN_W-1:0] y_addr_q;
  logic [3:0][CODE_W-1:0] dec_word;
  logic [3:0][CHECK_W-1:0] dec_check;
  logic [3:0][CHECK_W-1:0] dec_syndrome;
  /* verilator lint_off UNUSEDSIGNAL */  // the corrected word and clean are not needed
  logic [3:0][CODE_W-1:0] dec_flip;
  logic [3:0][CODE_W-1:0] dec_corrected;
  ns_pkg::ecc_status_t [3:0] dec_status;
  /* verilator lint_on UNUSEDSIGNAL */
  // A raw word that is not the word on the pins it was loaded from: the
  // register took an upset after the load.
  logic c_raw_upset;
  logic y_raw_upset;
  // The readout's decode of each bin word in Y, for the word sent later.
  logic uncorr_seen_q[2][NUM_BINS];
  logic [BIN_COUNT_W-1:0] raw_seen_q[2][NUM_BINS];

  ns_hsiao_enc #(
      .DATA_W(BIN_COUNT_W)
  ) u_w_enc (
      .data_in  (w_count),
      .check_out(w_check)
  );

  always_comb begin
    dec_word[DEC_C]      = raw_word_c;
    dec_word[DEC_D_PINS] = d_pins_q;
    dec_word[DEC_Y]      = raw_word_y;
    dec_word[DEC_X_PINS] = x_pins_q;
    for (int k = 0; k < 4; k++) begin
      dec_syndrome[k] = dec_check[k] ^ dec_word[k][CODE_W-1:BIN_COUNT_W];
    end
  end

  for (genvar k = 0; k < 4; k++) begin : gen_decode
    ns_hsiao_enc #(
        .DATA_W(BIN_COUNT_W)
    ) u_check (
        .data_in  (dec_word[k][BIN_COUNT_W-1:0]),
        .check_out(dec_check[k])
    );

    ns_hsiao_dec #(
        .DATA_W(BIN_COUNT_W)
    ) u_decode (
        .codeword_in (dec_word[k]),
        .syndrome_in (dec_syndrome[k]),
        .flip_out    (dec_flip[k]),
        .codeword_out(dec_corrected[k]),
        .status_out  (dec_status[k])
    );
  end

  always_comb begin
    rd_en          = {mem1_rd_en, mem0_rd_en};
    rd_addr        = {mem1_rd_addr, mem0_rd_addr};
    wr_en          = {mem1_wr_en, mem0_wr_en};
    wr_addr        = {mem1_wr_addr, mem0_wr_addr};
    wr_data        = {mem1_wr_data, mem0_wr_data};
    rd_data        = {mem1_rd_data, mem0_rd_data};
    token_in_range = map_all_token_m.valid && (map_all_token_m.kind == KIND_IN_RANGE);
    for (int b = 0; b < 2; b++) begin
      acc_rd_b[b] = acc_mem_rd_m.en && (acc_mem_rd_m.bank == 1'(b));
      ro_rd_b[b]  = ro_mem_rd_r.en && (ro_mem_rd_r.bank == 1'(b));
      acc_wr_b[b] = acc_mem_wr_w.en && (acc_mem_wr_w.bank == 1'(b));
      ro_wr_b[b]  = ro_mem_wr_x.en && (ro_mem_wr_x.bank == 1'(b));
    end
    w_count  = acc_mem_wr_w.codeword[BIN_COUNT_W-1:0];
    stored_w = stored_q[acc_mem_wr_w.bank][acc_mem_wr_w.addr];
    flight_w = flight_q[acc_mem_wr_w.bank][acc_mem_wr_w.addr];
    known_w  = known_q[acc_mem_wr_w.bank][acc_mem_wr_w.addr];
    if (result_q.uncorrectable) begin
      w_expected = BIN_COUNT_W'(1);
    end else if (stored_w == COUNT_MAX) begin
      w_expected = COUNT_MAX;
    end else begin
      w_expected = stored_w + 1'b1;
    end
    taken   = out_valid && out_ready;
    out_bin = BIN_W'(word_q - IDX_W'(HDR_WORDS));
    for (int d = 0; d < 4; d++) begin
      match[d] = token_in_range && hist_valid_q[d] && (hist_bank_q[d] == map_all_token_m.bank) &&
          (hist_bin_q[d] == map_all_token_m.bin);
    end
    nearest = '0;
    for (int d = 0; d < 4; d++) begin
      nearest[d] = match[d] && ((match & ((4'b1 << d) - 4'b1)) == '0);
    end
    c_raw_upset = raw_word_c != d_pins_q;
    y_raw_upset = raw_word_y != x_pins_q;
  end

  // Read data as the pins showed it: for the token in D (its bank's pins) and
  // for the readout's bin in X (the readout bank's pins, cleared in X).
  always_ff @(posedge clk) begin
    d_pins_q <= rd_data[hist_bank_q[0]];
    x_pins_q <= rd_data[ro_mem_wr_x.bank];
    if (ro_mem_wr_x.en) begin
      y_bank_q <= ro_mem_wr_x.bank;
      y_addr_q <= ro_mem_wr_x.addr;
    end
    if (y_bin_q && int'(y_addr_q) < int'(NUM_BINS)) begin
      uncorr_seen_q[y_bank_q][y_addr_q] <= dec_status[DEC_Y].uncorrectable;
      raw_seen_q[y_bank_q][y_addr_q]    <= raw_word_y[BIN_COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_d_q <= 1'b0;
      forward_c_q <= 1'b0;
      y_bin_q     <= 1'b0;
    end else begin
      forward_d_q <= match[2:0] != '0;
      forward_c_q <= forward_d_q;
      y_bin_q     <= ro_mem_wr_x.en;
    end
  end

  // Words taken in the current readout, as sh_io_chk counts them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q    <= '0;
      ro_next_q <= '0;
    end else begin
      if (!ctrl_ro_active_q) begin
        word_q <= '0;
      end else if (taken) begin
        word_q <= out_last ? '0 : word_q + 1'b1;
      end
      if (!ctrl_ro_active_q) begin
        ro_next_q <= '0;
      end else if (ro_mem_rd_r.en) begin
        ro_next_q <= ro_mem_rd_r.addr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        for (int k = 0; k < int'(NUM_BINS); k++) begin
          known_q[b][k]  <= 1'b0;
          flight_q[b][k] <= '0;
        end
      end
      result_q     <= '0;
      hist_valid_q <= '0;
      hist_bank_q  <= '0;
      hist_bin_q   <= '0;
    end else begin
      result_q     <= acc_all_result_c;
      hist_valid_q <= {hist_valid_q[2:0], token_in_range};
      hist_bank_q  <= {hist_bank_q[2:0], map_all_token_m.bank};
      hist_bin_q   <= {hist_bin_q[2:0], map_all_token_m.bin};
      for (int b = 0; b < 2; b++) begin
        if (wr_en[b] && int'(wr_addr[b]) < int'(NUM_BINS)) begin
          stored_q[b][wr_addr[b]] <= wr_data[b][BIN_COUNT_W-1:0];
          known_q[b][wr_addr[b]]  <= 1'b1;
        end
        if (ro_rd_b[b] && int'(ro_mem_rd_r.addr) < int'(NUM_BINS)) begin
          snap_q[b][ro_mem_rd_r.addr] <= stored_q[b][ro_mem_rd_r.addr];
        end
      end
      // One token enters M and one leaves W per cycle at most; both may be
      // of the same bin (distance 3).
      if (token_in_range && !(acc_mem_wr_w.en && acc_mem_wr_w.bank == map_all_token_m.bank &&
                                 acc_mem_wr_w.addr == map_all_token_m.bin)) begin
        flight_q[map_all_token_m.bank][map_all_token_m.bin] <=
            flight_q[map_all_token_m.bank][map_all_token_m.bin] + 1'b1;
      end
      if (acc_mem_wr_w.en && flight_w != '0 && !(token_in_range &&
                                                 acc_mem_wr_w.bank == map_all_token_m.bank &&
                                                 acc_mem_wr_w.addr == map_all_token_m.bin)) begin
        flight_q[acc_mem_wr_w.bank][acc_mem_wr_w.addr] <= flight_w - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- ports
  for (genvar b = 0; b < 2; b++) begin : gen_bank
    a_one_read_source :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !(acc_rd_b[b] && ro_rd_b[b]))
    else $error("sh_mem_chk: two reads on one bank's read port");

    a_one_write_source :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        !(acc_wr_b[b] && ro_wr_b[b]) && !(ctrl_mem_clear_q.en && ro_wr_b[b]))
    else $error("sh_mem_chk: two writes on one bank's write port");

    a_read_pins :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        rd_en[b] == (acc_rd_b[b] || ro_rd_b[b]) && rd_addr[b] == (acc_rd_b[b] ? acc_mem_rd_m.addr :
        ro_rd_b[b] ? ro_mem_rd_r.addr : '0))
    else $error("sh_mem_chk: read pins are not the one read of the bank");

    // CLEAR wins a write port (only an illegal state leaves tokens in flight).
    a_write_pins :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        wr_en[b] == (ctrl_mem_clear_q.en || acc_wr_b[b] || ro_wr_b[b]) && wr_addr[b] == (
        ctrl_mem_clear_q.en ? ctrl_mem_clear_q.addr : acc_wr_b[b] ? acc_mem_wr_w.addr :
        ro_wr_b[b] ? ro_mem_wr_x.addr : '0) && wr_data[b] == (
        (!ctrl_mem_clear_q.en && acc_wr_b[b]) ? acc_mem_wr_w.codeword : '0))
    else $error("sh_mem_chk: write pins are not the one write of the bank");

    a_address_in_range :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        (!rd_en[b] || int'(rd_addr[b]) < int'(NUM_BINS)) &&
        (!wr_en[b] || int'(wr_addr[b]) < int'(NUM_BINS)))
    else $error("sh_mem_chk: an address at or above NUM_BINS on the pins");

    // The bank being read out takes nothing but its read-and-clear writes.
    a_no_write_into_readout_bank :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        ctrl_ro_active_q && (ctrl_ro_bank_q == 1'(b)) |-> !acc_wr_b[b] && !acc_rd_b[b] &&
        (!wr_en[b] || (ro_wr_b[b] && wr_data[b] == '0)))
    else $error("sh_mem_chk: an accumulation access to the bank being read out");
  end

  a_no_token_for_readout_bank :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_ro_active_q && map_all_token_m.valid |-> map_all_token_m.bank != ctrl_ro_bank_q)
  else $error("sh_mem_chk: an event counted into the bank being read out");

  a_readout_bank_not_accumulating :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_ro_active_q |-> ctrl_ro_bank_q != ctrl_all_bank_q)
  else $error("sh_mem_chk: the readout bank is the accumulating bank");

  a_clear_write_zero :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ro_mem_wr_x.en |-> ro_mem_wr_x.codeword == '0 && ro_mem_wr_x.bank == ctrl_ro_bank_q &&
      ctrl_ro_active_q)
  else $error("sh_mem_chk: a read-and-clear write that is not zero or not to the readout bank");

  // Each bin read by the readout (R) is cleared on its bank's write pins in
  // the next cycle (X), the one in which its word is on the read pins.
  a_read_then_clear :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ro_mem_rd_r.en |=> ro_mem_wr_x.en && ro_mem_wr_x.addr == $past(
      ro_mem_rd_r.addr
  ) && ro_mem_wr_x.bank == $past(
      ro_mem_rd_r.bank
  ) && wr_en[ro_mem_wr_x.bank] && wr_addr[ro_mem_wr_x.bank] == ro_mem_wr_x.addr &&
      wr_data[ro_mem_wr_x.bank] == '0)
  else $error("sh_mem_chk: a bin read by the readout is not cleared while its word is on the pins");

  a_clear_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ro_mem_wr_x.en |-> $past(
      ro_mem_rd_r.en
  ) && $past(
      ro_mem_rd_r.addr
  ) == ro_mem_wr_x.addr && $past(
      ro_mem_rd_r.bank
  ) == ro_mem_wr_x.bank)
  else $error("sh_mem_chk: a read-and-clear write without the read before it");

  // The word on the read pins in X is loaded into Y's raw word at the end of
  // X. One bit may differ: a single-event upset of the unprotected register
  // after the load, whose effect the specification states ("Triple modular
  // redundancy", unprotected registers) and the tests plant.
  a_y_raw_word_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) y_bin_q |-> $countones(
      raw_word_y ^ x_pins_q
  ) <= 1)
  else $error("sh_mem_chk: Y's raw word is not the word on the read pins in X");

  // The readout errors are those of the raw word, decoded in Y, the cycle
  // after the clear; nothing is counted without a bin word in Y.
  a_decoded_in_y :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ro_cnt_err_y.corrected == (y_bin_q && dec_status[DEC_Y].corrected) &&
      ro_cnt_err_y.uncorrectable == (y_bin_q && dec_status[DEC_Y].uncorrectable))
  else $error("sh_mem_chk: readout errors are not the decode of Y's raw word");

  a_readout_order :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ro_mem_rd_r.en |-> ctrl_ro_active_q && ro_mem_rd_r.bank == ctrl_ro_bank_q &&
      ro_mem_rd_r.addr == ro_next_q)
  else $error("sh_mem_chk: the readout does not read bin after bin of the readout bank");

  // ---------------------------------------------------------------- conservation
  // No count lost or doubled through the hazard unit: the write of every
  // token is the newest count of its bin plus one (the maximum stays; a
  // double error restarts at one).
  a_no_count_lost_or_doubled :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0 || ctrl_cnt_hold_q)
      acc_mem_wr_w.en |-> known_w && w_count == w_expected)
  else $error("sh_mem_chk: an accumulation write is not the newest count of its bin plus one");

  a_write_has_token :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0 || ctrl_cnt_hold_q)
      acc_mem_wr_w.en |-> flight_w != '0 && result_q.valid && result_q.bank == acc_mem_wr_w.bank &&
      result_q.bin == acc_mem_wr_w.addr)
  else $error("sh_mem_chk: an accumulation write with no event of its bin in flight");

  a_result_flags :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0 || ctrl_cnt_hold_q)
      acc_mem_wr_w.en |-> result_q.saturated == (!result_q.uncorrectable && stored_w == COUNT_MAX)
  )
  else $error("sh_mem_chk: saturated flag wrong");

  // Stage C's outcome: uncorrectable comes alone; corrected may come with
  // saturated (a saturated bin's single error is still reported).
  a_uncorrectable_alone :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      acc_all_result_c.valid && acc_all_result_c.uncorrectable |->
      !acc_all_result_c.saturated && !acc_all_result_c.corrected)
  else $error("sh_mem_chk: stage C result uncorrectable together with saturated or corrected");

  c_corrected_saturated :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      acc_all_result_c.valid && acc_all_result_c.corrected && acc_all_result_c.saturated);

  // The word on the token's read pins in D is loaded into C's raw word at
  // the end of D; one bit may differ, a single-event upset of the register
  // after the load, as for Y's raw word.
  a_c_raw_word_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) hist_valid_q[1] |-> $countones(
      raw_word_c ^ d_pins_q
  ) <= 1)
  else $error("sh_mem_chk: C's raw word is not the word on the read pins in D");

  // Stage C decodes its raw word: a token that takes its base from the RAM
  // reports the decoder's errors, a forwarding token none.
  a_decoded_in_c :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      acc_all_result_c.valid |-> acc_all_result_c.corrected == (!forward_c_q &&
      dec_status[DEC_C].corrected) && acc_all_result_c.uncorrectable == (!forward_c_q &&
      dec_status[DEC_C].uncorrectable))
  else $error("sh_mem_chk: stage C's errors are not the decode of its raw word");

  a_write_codeword :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      acc_mem_wr_w.en |-> acc_mem_wr_w.codeword[CODE_W-1:BIN_COUNT_W] == w_check)
  else $error("sh_mem_chk: an accumulation write with check bits that are not the count's");

  a_result_needs_token :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0 || ctrl_cnt_hold_q)
      acc_all_result_c.valid |=> acc_mem_wr_w.en)
  else $error("sh_mem_chk: a stage C result with no write after it");

  a_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !token_in_range || flight_q[map_all_token_m.bank][map_all_token_m.bin] < 3'd4)
  else $error("sh_mem_chk: more than four events of one bin in flight");

  a_readout_bin_settled :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ro_mem_rd_r.en |-> flight_q[ro_mem_rd_r.bank][ro_mem_rd_r.addr] == '0 &&
      known_q[ro_mem_rd_r.bank][ro_mem_rd_r.addr])
  else $error("sh_mem_chk: a bin read out with events still in flight or never written");

  // Every bin word sent without the flag is the count the RAM held.
  a_readout_word_is_count :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      taken && ctrl_ro_active_q && word_q >= IDX_W'(HDR_WORDS) && !out_uncorr |->
      out_data == WORD_W'(snap_q[ctrl_ro_bank_q][out_bin]))
  else $error("sh_mem_chk: a bin word sent is not the count stored in its bin");

  // Every bin word goes out as Y decoded it: flagged on a double error, then
  // with the data bits as read.
  a_readout_word_as_decoded :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      taken && ctrl_ro_active_q && word_q >= IDX_W'(HDR_WORDS) |->
      out_uncorr == uncorr_seen_q[ctrl_ro_bank_q][out_bin] &&
      (!out_uncorr || out_data == WORD_W'(raw_seen_q[ctrl_ro_bank_q][out_bin])))
  else $error("sh_mem_chk: a bin word sent is not its decode in Y");

  // ---------------------------------------------------------------- cover points
  // The clear winning a write port over a token needs an illegal state, which
  // runs without the checkers.
  // A bin repeating at distance 1, 2, 3 (forwarded from W, H1, H2) and 4
  // (read from the RAM), nearest match only.
  c_forward_from_w :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) nearest[0]);

  c_forward_from_h1 :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) nearest[1]);

  c_forward_from_h2 :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) nearest[2]);

  c_ram_at_distance_4 :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) nearest[3]);

  c_same_bin_three_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) &match[2:0]);

  c_read_write_collision :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      acc_mem_rd_m.en && acc_mem_wr_w.en && acc_mem_rd_m.bank == acc_mem_wr_w.bank &&
      acc_mem_rd_m.addr == acc_mem_wr_w.addr);

  c_same_bin_both_banks :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      token_in_range && acc_mem_wr_w.en && acc_mem_wr_w.bank != map_all_token_m.bank &&
      acc_mem_wr_w.addr == map_all_token_m.bin);

  c_swap_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_cnt_swap_a && token_in_range && hist_valid_q[0]);

  c_underflow :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      map_all_token_m.valid && map_all_token_m.kind == KIND_UNDERFLOW);

  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      map_all_token_m.valid && map_all_token_m.kind == KIND_OVERFLOW);

  c_saturated :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      acc_all_result_c.valid && acc_all_result_c.saturated);

  c_acc_corrected :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      acc_all_result_c.valid && acc_all_result_c.corrected);

  c_acc_restart :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      acc_all_result_c.valid && acc_all_result_c.uncorrectable);

  c_ro_corrected :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) ro_cnt_err_y.corrected);

  c_ro_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) ro_cnt_err_y.uncorrectable);

  // Upsets of the read data registers: in C's raw word on a clean RAM word
  // (corrected), on a word with a single error (restart) and under a
  // forwarding token (ignored); in Y's raw word on a clean word (corrected)
  // and on a word with a single error (flagged).
  c_acc_raw_upset_corrected :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      acc_all_result_c.valid && c_raw_upset && dec_status[DEC_D_PINS].clean &&
      acc_all_result_c.corrected);

  c_acc_raw_upset_restart :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      acc_all_result_c.valid && c_raw_upset && dec_status[DEC_D_PINS].corrected &&
      acc_all_result_c.uncorrectable);

  c_acc_raw_upset_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      acc_all_result_c.valid && c_raw_upset && forward_c_q);

  c_ro_raw_upset_corrected :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      y_bin_q && y_raw_upset && dec_status[DEC_X_PINS].clean && ro_cnt_err_y.corrected);

  c_ro_raw_upset_flagged :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      y_bin_q && y_raw_upset && dec_status[DEC_X_PINS].corrected && ro_cnt_err_y.uncorrectable);

endmodule

bind spec_hist sh_mem_chk #(
    .NUM_BINS   (NUM_BINS),
    .BIN_COUNT_W(BIN_COUNT_W)
) u_sh_mem_chk (
    .*,
    .raw_word_c(u_accum.raw_word_c),
    .raw_word_y(u_readout.raw_word_y)
);
