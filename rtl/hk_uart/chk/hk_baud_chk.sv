// Bound checker for hk_baud: every bit lasts I or I + 1 cycles of the
// divisor latched at its frame's start (I only when the fraction is 0), and
// bit ends come only while a frame is sent.
module hk_baud_chk
  import hk_pkg::*;
(
    input logic             clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [DIV_W-1:0] baud_div,
    input logic             start_all_go_c,
    input logic             fr_all_active_q,
    input logic             baud_tx_bit_end_q
);

  localparam int unsigned LEN_W = DIV_INT_W + 1;

  baud_div_t             div_q;
  logic      [LEN_W-1:0] bit_len_q;
  logic      [LEN_W-1:0] short_len;

  always_comb begin
    short_len = LEN_W'(div_q.int_part);
  end

  // The divisor of the frame, and the cycles of the current bit so far,
  // this cycle included.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_q     <= '0;
      bit_len_q <= '0;
    end else if (start_all_go_c) begin
      div_q     <= (baud_div < MIN_BAUD_DIV) ? MIN_BAUD_DIV : baud_div;
      bit_len_q <= LEN_W'(1);
    end else if (fr_all_active_q) begin
      bit_len_q <= baud_tx_bit_end_q ? LEN_W'(1) : bit_len_q + LEN_W'(1);
    end
  end

  a_bit_length :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fr_all_active_q && baud_tx_bit_end_q |->
      (bit_len_q == short_len) ||
      ((div_q.frac_part != '0) && (bit_len_q == short_len + LEN_W'(1))))
  else
    $error(
        "hk_baud_chk: a bit of %0d cycles at divisor %0d.%0d/16",
        bit_len_q,
        div_q.int_part,
        div_q.frac_part
    );

  a_bit_end_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      baud_tx_bit_end_q |-> fr_all_active_q)
  else $error("hk_baud_chk: a bit end outside a frame");

  // Cover points: a bit one cycle longer than the integer part, a bit of the
  // integer part with a fraction, and the longest bit.
  c_long_bit :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fr_all_active_q && baud_tx_bit_end_q && (bit_len_q == short_len + LEN_W'(1)));

  c_short_bit_with_fraction :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fr_all_active_q && baud_tx_bit_end_q && (div_q.frac_part != '0) &&
      (bit_len_q == short_len));

  c_longest_bit :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fr_all_active_q && baud_tx_bit_end_q && (bit_len_q == LEN_W'(1) << DIV_INT_W));

endmodule

bind hk_baud hk_baud_chk u_hk_baud_chk (.*);
