// Bound checker for spec_hist's ports: the event input's valid/ready rules,
// the readout output's handshake, and the shape and timing of every readout
// (header word 0 first with its mark, RO_LATENCY cycles after READOUT begins,
// then no gap but back-pressure, exactly HDR_WORDS + NUM_BINS words, out_last
// on the last word only, out_uncorr never on a header word).
module sh_io_chk
  import sh_pkg::*;
#(
    parameter  int unsigned VALUE_W  = 16,
    parameter  int unsigned NUM_BINS = 1024,
    localparam int unsigned WORDS    = HDR_WORDS + NUM_BINS
) (
    input logic               clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic               in_valid,
    input logic               in_ready,
    input logic [VALUE_W-1:0] in_value,
    input logic               out_valid,
    input logic               out_ready,
    input logic [ WORD_W-1:0] out_data,
    input logic               out_uncorr,
    input logic               out_last,
    // ACCUM, DRAIN or READOUT; READOUT; INIT or CLEAR.
    input logic               ctrl_cnt_live_q,
    input logic               ctrl_ro_active_q,
    input logic               ctrl_cnt_hold_q
);

  localparam int unsigned COUNT_W = $clog2(WORDS + 1);
  // Cycles of in_ready low after reset: INIT and the NUM_BINS cycles of CLEAR.
  localparam int unsigned READY_DELAY = NUM_BINS + 1;
  localparam int unsigned DELAY_W = $clog2(READY_DELAY + 2);
  // First READOUT cycle to the first out_valid: issue, R, X, Y, then the FIFO.
  localparam int unsigned RO_LATENCY = 4;
  localparam int unsigned LATENCY_W = $clog2(RO_LATENCY + 2);

  logic                 taken;
  logic [  COUNT_W-1:0] word_q;
  logic [  DELAY_W-1:0] since_reset_q;
  logic                 hold_seen_q;
  logic [LATENCY_W-1:0] ro_cycle_q;

  always_comb begin
    taken = out_valid && out_ready;
  end

  // Words taken in the current readout; a readout left without its last
  // word (reset, illegal state) starts over.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (!ctrl_ro_active_q) begin
      word_q <= '0;
    end else if (taken) begin
      word_q <= out_last ? '0 : word_q + 1'b1;
    end
  end

  // READOUT cycles so far, saturating past RO_LATENCY.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_cycle_q <= '0;
    end else if (!ctrl_ro_active_q) begin
      ro_cycle_q <= '0;
    end else if (ro_cycle_q <= LATENCY_W'(RO_LATENCY)) begin
      ro_cycle_q <= ro_cycle_q + 1'b1;
    end
  end

  // Cycles since the release of reset, saturating beyond the clear; cleared
  // again when an illegal state sends the control back to INIT.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= '0;
      hold_seen_q   <= 1'b1;
    end else begin
      hold_seen_q <= ctrl_cnt_hold_q;
      if (ctrl_cnt_hold_q && !hold_seen_q) begin
        // This INIT cycle stands for cycle 0: the next one is cycle 1.
        since_reset_q <= DELAY_W'(1);
      end else if (since_reset_q <= DELAY_W'(READY_DELAY)) begin
        since_reset_q <= since_reset_q + 1'b1;
      end
    end
  end

  // Every property ignores time 0: with random initial values the simulator
  // can see a clock edge there before any reset has reached the flops.
  a_ready_in_live_states :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) in_ready == ctrl_cnt_live_q)
  else $error("sh_io_chk: in_ready is not high exactly in ACCUM, DRAIN and READOUT");

  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |-> !in_ready && !out_valid)
  else $error("sh_io_chk: in_ready or out_valid high in reset");

  a_ready_delay :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      since_reset_q < DELAY_W'(READY_DELAY) |-> !in_ready)
  else $error("sh_io_chk: in_ready high before NUM_BINS + 1 cycles after reset");

  a_ready_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      since_reset_q == DELAY_W'(READY_DELAY) |-> in_ready)
  else $error("sh_io_chk: in_ready still low NUM_BINS + 1 cycles after reset");

  // The source's obligation: an offer stays, unchanged, until it is taken.
  a_in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      in_valid && !in_ready |=> in_valid && $stable(
      in_value
  ))
  else $error("sh_io_chk: in_valid dropped or in_value changed before in_ready");

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      out_valid && !out_ready && ctrl_ro_active_q |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_uncorr
  ) && $stable(
      out_last
  ))
  else $error("sh_io_chk: out_valid, out_data, out_uncorr or out_last changed before out_ready");

  a_out_zero_idle :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !out_valid |-> out_data == '0 && !out_uncorr && !out_last)
  else $error("sh_io_chk: out_data, out_uncorr or out_last not zero while out_valid is low");

  // Header word 0 is issued in the first READOUT cycle and passes R, X and Y
  // and the FIFO: nothing offered before, and offered on time.
  a_first_word_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_ro_active_q && ro_cycle_q <= LATENCY_W'(RO_LATENCY) |->
      out_valid == (ro_cycle_q == LATENCY_W'(RO_LATENCY)))
  else $error("sh_io_chk: first readout word not offered RO_LATENCY cycles into READOUT");

  // The issue rule keeps the three stages and the FIFO full: once offered,
  // words follow each other until the last is taken, stalls aside.
  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_ro_active_q && out_valid && !(out_ready && out_last) |=> out_valid)
  else $error("sh_io_chk: a gap in the readout stream before its last word");

  a_out_only_in_readout :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      out_valid |-> ctrl_ro_active_q || $past(
      ctrl_ro_active_q
  ))
  else $error("sh_io_chk: out_valid outside READOUT");

  a_header_mark :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      out_valid && word_q == '0 |-> out_data[WORD_W-1-:8] == HDR_MARK && out_data[23:17] == '0)
  else $error("sh_io_chk: the first word of a readout is not header word 0 with HDR_MARK");

  a_last_word_only :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      out_valid && ctrl_ro_active_q |-> out_last == (word_q == COUNT_W'(WORDS - 1)))
  else $error("sh_io_chk: out_last not on word HDR_WORDS + NUM_BINS - 1 alone");

  a_readout_length :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) word_q < COUNT_W'(WORDS))
  else $error("sh_io_chk: a readout longer than HDR_WORDS + NUM_BINS words");

  a_header_not_flagged :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      out_valid && word_q < COUNT_W'(HDR_WORDS) |-> !out_uncorr)
  else $error("sh_io_chk: out_uncorr on a header word");

  // Cover points: back-pressure on a header and on a bin word, the last word
  // held, a full readout, an offer waiting in the clear, a flagged word.
  c_stall_header :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      out_valid && !out_ready && word_q < COUNT_W'(HDR_WORDS));

  c_stall_bin :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      out_valid && !out_ready && word_q >= COUNT_W'(HDR_WORDS));

  c_last_held :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      out_valid && !out_ready && out_last);

  c_readout_done :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) taken && out_last);

  c_offer_in_clear :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) in_valid && ctrl_cnt_hold_q);

  c_flagged_word :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) taken && out_uncorr);

  c_reset_in_readout :
  cover property (@(posedge clk) disable iff ($time == 0) !rst_n && $past(ctrl_ro_active_q));

  c_reset_in_clear :
  cover property (@(posedge clk) disable iff ($time == 0) !rst_n && $past(
      ctrl_cnt_hold_q
  ) && $past(
      rst_n
  ));

endmodule

bind spec_hist sh_io_chk #(
    .VALUE_W (VALUE_W),
    .NUM_BINS(NUM_BINS)
) u_sh_io_chk (.*);
