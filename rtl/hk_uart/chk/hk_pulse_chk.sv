// Bound checker for hk_pulse_cnt: no pulse lost or counted twice (the pulses
// since reset equal the counts sampled plus the counter until a pulse meets
// a saturated counter), each counter the saturated count of its interval,
// each sample the count of its start cycle, held until the next start.
module hk_pulse_chk
  import hk_pkg::*;
#(
    parameter int unsigned NUM_PULSE = 8,
    parameter int unsigned CNT_W     = 16
) (
    input logic                             clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic  [NUM_PULSE-1:0]            pulse_in,
    input logic                             start_all_go_c,
    input logic  [NUM_PULSE-1:0][CNT_W-1:0] count_q,
    input word_t [NUM_PULSE-1:0]            cnt_fr_words_q
);

  // The tallies wrap alike, so the equation holds modulo 2**TALLY_W.
  localparam int unsigned TALLY_W = CNT_W + 4;
  localparam logic [CNT_W-1:0] COUNT_MAX = '1;

  logic [NUM_PULSE-1:0][TALLY_W-1:0] pulses_q;
  logic [NUM_PULSE-1:0][TALLY_W-1:0] sampled_q;
  logic [NUM_PULSE-1:0]              lost_q;
  logic [NUM_PULSE-1:0][  CNT_W-1:0] interval_q;
  logic [NUM_PULSE-1:0][  CNT_W-1:0] count_prev_q;
  logic                              go_prev_q;
  logic                              live_q;

  // Per input, as the counters are: one process each.
  for (genvar i = 0; i < NUM_PULSE; i++) begin : gen_tally
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pulses_q[i]   <= '0;
        sampled_q[i]  <= '0;
        lost_q[i]     <= 1'b0;
        interval_q[i] <= '0;
      end else begin
        pulses_q[i] <= pulses_q[i] + TALLY_W'(pulse_in[i]);
        if (start_all_go_c) begin
          sampled_q[i]  <= sampled_q[i] + TALLY_W'(count_q[i]);
          interval_q[i] <= CNT_W'(pulse_in[i]);
        end else if (pulse_in[i] && (interval_q[i] != COUNT_MAX)) begin
          interval_q[i] <= interval_q[i] + CNT_W'(1);
        end
        if (!start_all_go_c && pulse_in[i] && (count_q[i] == COUNT_MAX)) begin
          lost_q[i] <= 1'b1;
        end
      end
    end
  end

  // Last cycle's values; not reset, since reset spans a clock edge.
  always_ff @(posedge clk) begin
    count_prev_q <= count_q;
    go_prev_q    <= start_all_go_c;
    live_q       <= rst_n;
  end

  for (genvar i = 0; i < NUM_PULSE; i++) begin : gen_pulse
    a_pulse_counted_once :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        lost_q[i] || (pulses_q[i] == sampled_q[i] + TALLY_W'(count_q[i])))
    else $error("hk_pulse_chk: pulse %0d lost or counted twice", i);

    a_count_of_interval :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0) count_q[i] == interval_q[i])
    else
      $error(
          "hk_pulse_chk: counter %0d is %0d, the saturated count of its interval %0d",
          i,
          count_q[i],
          interval_q[i]
      );

    a_sample_of_start :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        live_q && go_prev_q |-> cnt_fr_words_q[i] == WORD_W'(count_prev_q[i]))
    else $error("hk_pulse_chk: sample %0d is not the count of its start cycle", i);

    a_sample_held :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !start_all_go_c |=> $stable(
        cnt_fr_words_q[i]
    ))
    else $error("hk_pulse_chk: sample %0d changed without a start", i);

    // Cover points: a pulse in a start cycle, a pulse on a saturated
    // counter, a saturated count sampled.
    c_pulse_in_start :
    cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
        start_all_go_c && pulse_in[i]);

    c_pulse_on_saturated :
    cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
        !start_all_go_c && pulse_in[i] && (count_q[i] == COUNT_MAX));

    c_saturated_sampled :
    cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
        start_all_go_c && (count_q[i] == COUNT_MAX));
  end

endmodule

bind hk_pulse_cnt hk_pulse_chk #(
    .NUM_PULSE(NUM_PULSE),
    .CNT_W    (CNT_W)
) u_hk_pulse_chk (.*);
