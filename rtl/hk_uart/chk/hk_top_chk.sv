// Bound checker for hk_uart: the line idle high outside a frame and in
// reset, busy rising only after a start cycle, and every frame busy for
// exactly floor(FRAME_BITS * D / 16) cycles with FRAME_BITS bit ends.
module hk_top_chk
  import hk_pkg::*;
#(
    parameter int unsigned NUM_HK    = 8,
    parameter int unsigned NUM_PULSE = 8,
    parameter int unsigned PARITY    = PARITY_NONE,
    parameter int unsigned STOP_BITS = 1
) (
    input logic             clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [DIV_W-1:0] baud_div,
    input logic             start_all_go_c,
    input logic             baud_tx_bit_end_q,
    input logic             busy,
    input logic             uart_tx,
    input logic             tmr_err
);

  localparam int unsigned FRAME_BITS = frame_bytes(
      NUM_HK, NUM_PULSE
  ) * char_bits(
      PARITY, STOP_BITS
  );
  // Wide enough for FRAME_BITS times the largest divisor, in cycles.
  localparam int unsigned LEN_W = 32;
  // The divisor values of the test plan's baud rates at 50 MHz.
  localparam logic [DIV_W-1:0] DIV_9600 = DIV_W'(83_333);
  localparam logic [DIV_W-1:0] DIV_57600 = DIV_W'(13_889);
  localparam logic [DIV_W-1:0] DIV_115200 = DIV_W'(6_944);
  localparam logic [DIV_W-1:0] DIV_230400 = DIV_W'(3_472);

  logic [DIV_W-1:0] div_used;
  logic [LEN_W-1:0] frame_cycles;
  logic             busy_prev_q;
  logic             live_q;
  logic             go_prev_q;
  logic [DIV_W-1:0] div_prev_q;
  logic [LEN_W-1:0] expect_len_q;
  logic [LEN_W-1:0] busy_len_q;
  logic [LEN_W-1:0] bit_ends_q;

  always_comb begin
    div_used     = (baud_div < MIN_BAUD_DIV) ? MIN_BAUD_DIV : baud_div;
    frame_cycles = LEN_W'((64'(FRAME_BITS) * 64'(div_used)) >> DIV_FRAC_W);
  end

  // Last cycle's values; not reset, since reset spans a clock edge.
  always_ff @(posedge clk) begin
    busy_prev_q <= busy;
    live_q      <= rst_n;
    go_prev_q   <= start_all_go_c;
    div_prev_q  <= baud_div;
  end

  // Length and bit ends of the frame in progress, counted from the start cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_len_q <= '0;
      busy_len_q   <= '0;
      bit_ends_q   <= '0;
    end else if (start_all_go_c) begin
      expect_len_q <= frame_cycles;
      busy_len_q   <= '0;
      bit_ends_q   <= '0;
    end else if (busy) begin
      busy_len_q <= busy_len_q + LEN_W'(1);
      bit_ends_q <= bit_ends_q + LEN_W'(baud_tx_bit_end_q);
    end
  end

  // The line is high in reset and whenever busy is low and was low in the cycle before.
  a_line_idle_high :
  assert property (@(posedge clk) disable iff ($time == 0)
      uart_tx || (rst_n && (busy || busy_prev_q)))
  else $error("hk_top_chk: uart_tx low outside a frame");

  a_reset_outputs :
  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |-> uart_tx && !busy && !tmr_err)
  else $error("hk_top_chk: outputs not at their reset values during reset");

  a_busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      busy && !busy_prev_q |-> live_q && go_prev_q)
  else $error("hk_top_chk: busy rose without a start cycle before");

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) live_q && go_prev_q |-> busy)
  else $error("hk_top_chk: busy low after a start cycle");

  a_busy_length :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      live_q && busy_prev_q && !busy |-> busy_len_q == expect_len_q)
  else $error("hk_top_chk: frame busy for %0d cycles, %0d expected", busy_len_q, expect_len_q);

  a_frame_bits :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      live_q && busy_prev_q && !busy |-> bit_ends_q == LEN_W'(FRAME_BITS))
  else $error("hk_top_chk: %0d bits in a frame, %0d expected", bit_ends_q, FRAME_BITS);

  // Cover points: a frame sent to its end, a start in the frame's end cycle,
  // reset in a frame, the divisor raised to its minimum, a fraction, the
  // divisor changed during a frame, and the test plan's four baud rates.
  c_frame_done :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) live_q && busy_prev_q && !busy);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      live_q && busy_prev_q && !busy && start_all_go_c);

  c_reset_in_frame :
  cover property (@(posedge clk) disable iff ($time == 0) !rst_n && busy_prev_q);

  c_div_below_min :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      start_all_go_c && (baud_div < MIN_BAUD_DIV));

  c_div_fraction :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      start_all_go_c && (baud_div[DIV_FRAC_W-1:0] != '0) && (baud_div >= MIN_BAUD_DIV));

  c_div_change_in_frame :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      busy && busy_prev_q && (baud_div != div_prev_q));

  c_div_9600 :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      start_all_go_c && (baud_div == DIV_9600));

  c_div_57600 :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      start_all_go_c && (baud_div == DIV_57600));

  c_div_115200 :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      start_all_go_c && (baud_div == DIV_115200));

  c_div_230400 :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      start_all_go_c && (baud_div == DIV_230400));

endmodule

bind hk_uart hk_top_chk #(
    .NUM_HK   (NUM_HK),
    .NUM_PULSE(NUM_PULSE),
    .PARITY   (PARITY),
    .STOP_BITS(STOP_BITS)
) u_hk_top_chk (.*);
