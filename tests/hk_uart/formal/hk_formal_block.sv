// Formal harness of hk_uart's line and pulse counting: the line idle high
// outside a frame; every pulse counted once, in the counter or one sample,
// until a pulse meets a saturated counter. Free inputs but for a reset in the
// first cycle; run at the defaults and at a reduced size with a 2-bit counter
// (hk_block.sby). Formal only: own registers start known.
module hk_formal_block
  import hk_pkg::*;
#(
    parameter int unsigned NUM_HK    = 1,
    parameter int unsigned NUM_PULSE = 2,
    parameter int unsigned CNT_W     = 2,
    parameter int unsigned PERIOD_W  = 4,
    parameter int unsigned PARITY    = PARITY_NONE,
    parameter int unsigned STOP_BITS = 1,
    parameter int unsigned TMR_CTRL  = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input word_t [   NUM_HK-1:0] hk_in,
    input logic  [NUM_PULSE-1:0] pulse_in,
    input logic                  trigger,
    input logic  [ PERIOD_W-1:0] period,
    input logic  [    DIV_W-1:0] baud_div
);

  // Wide enough that the harness's own tallies never matter modulo their
  // width: the identity below holds modulo 2**TALLY_W as well.
  localparam int unsigned TALLY_W = CNT_W + 4;
  localparam logic [CNT_W-1:0] COUNT_MAX = '1;

  logic uart_tx;
  logic busy;
  /* verilator lint_off UNUSEDSIGNAL */  // the upset harness checks tmr_err
  logic tmr_err;
  /* verilator lint_on UNUSEDSIGNAL */

  hk_uart #(
      .NUM_HK   (NUM_HK),
      .NUM_PULSE(NUM_PULSE),
      .CNT_W    (CNT_W),
      .PERIOD_W (PERIOD_W),
      .PARITY   (PARITY),
      .STOP_BITS(STOP_BITS),
      .TMR_CTRL (TMR_CTRL)
  ) dut (
      .*
  );

  // Reset in the first cycle, so that the design starts from its reset state.
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  u_reset_first :
  assume property (@(posedge clk) !first_cycle_q || !rst_n);

  // ---------------------------------------------------------------------------
  // The line is high in reset and in every cycle in which busy is low and was
  // low in the cycle before.
  // ---------------------------------------------------------------------------
  logic busy_prev_q = 1'b0;

  always_ff @(posedge clk) begin
    busy_prev_q <= busy;
  end

  a_line_idle_high :
  assert property (@(posedge clk) uart_tx || (rst_n && (busy || busy_prev_q)));

  // ---------------------------------------------------------------------------
  // Pulses since reset equal the counts sampled at the starts plus the
  // counter, for each input until a pulse arrives at a saturated counter
  // outside a start cycle (the one way a pulse is lost, by the
  // specification); each sample holds the count of its start cycle.
  // ---------------------------------------------------------------------------
  logic                             start;
  logic  [NUM_PULSE-1:0][CNT_W-1:0] count;
  word_t [NUM_PULSE-1:0]            sample;

  always_comb begin
    start  = dut.start_all_go_c;
    count  = dut.u_pulse_cnt.count_q;
    sample = dut.cnt_fr_words_q;
  end

  logic [NUM_PULSE-1:0][TALLY_W-1:0] pulses_q;
  logic [NUM_PULSE-1:0][TALLY_W-1:0] sampled_q;
  logic [NUM_PULSE-1:0][  CNT_W-1:0] last_sample_q;
  logic [NUM_PULSE-1:0]              lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulses_q      <= '0;
      sampled_q     <= '0;
      last_sample_q <= '0;
      lost_q        <= '0;
    end else begin
      for (int i = 0; i < int'(NUM_PULSE); i++) begin
        pulses_q[i] <= pulses_q[i] + TALLY_W'(pulse_in[i]);
        if (start) begin
          sampled_q[i]     <= sampled_q[i] + TALLY_W'(count[i]);
          last_sample_q[i] <= count[i];
        end
        if (!start && pulse_in[i] && (count[i] == COUNT_MAX)) begin
          lost_q[i] <= 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_PULSE; i++) begin : gen_pulse
    a_pulse_counted_once :
    assert property (@(posedge clk)
        lost_q[i] || (pulses_q[i] == sampled_q[i] + TALLY_W'(count[i])));

    a_sample_of_start :
    assert property (@(posedge clk) sample[i] == WORD_W'(last_sample_q[i]));
  end

endmodule
