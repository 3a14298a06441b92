// Pulse counters: one saturating counter per pulse input, sampled and
// restarted in the start cycle; a pulse in that cycle restarts the counter
// at one, so it is counted once, in the next interval.
module hk_pulse_cnt
  import hk_pkg::*;
#(
    parameter int unsigned NUM_PULSE = 8,
    parameter int unsigned CNT_W     = 16
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic  [NUM_PULSE-1:0] pulse_in,
    input  logic                  start_all_go_c,
    output word_t [NUM_PULSE-1:0] cnt_fr_words_q
);

  localparam logic [CNT_W-1:0] COUNT_MAX = '1;

  if (NUM_PULSE < MIN_NUM_PULSE || NUM_PULSE > MAX_NUM_PULSE) begin : gen_num_pulse_check
    $fatal(1, "hk_pulse_cnt: NUM_PULSE must be 1 to 32");
  end
  if (CNT_W < MIN_CNT_W || CNT_W > MAX_CNT_W) begin : gen_cnt_w_check
    $fatal(1, "hk_pulse_cnt: CNT_W must be 1 to 16");
  end

  logic [NUM_PULSE-1:0][CNT_W-1:0] count_q;
  logic [NUM_PULSE-1:0][CNT_W-1:0] sample_q;

  for (genvar i = 0; i < NUM_PULSE; i++) begin : gen_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[i] <= '0;
      end else if (start_all_go_c) begin
        count_q[i] <= CNT_W'(pulse_in[i]);
      end else if (pulse_in[i] && (count_q[i] != COUNT_MAX)) begin
        count_q[i] <= count_q[i] + CNT_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sample_q[i] <= '0;
      end else if (start_all_go_c) begin
        sample_q[i] <= count_q[i];
      end
    end

    always_comb begin
      cnt_fr_words_q[i] = WORD_W'(sample_q[i]);
    end
  end

endmodule
