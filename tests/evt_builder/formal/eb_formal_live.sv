// Formal harness of evt_builder's drain bound: while the readout keeps up
// and a pending request is granted within GRANT_PERIOD cycles, no capture
// register stays full longer than DRAIN_BOUND cycles, whatever the hits.
// Formal only: its own registers start from known values.
module eb_formal_live
  import eb_pkg::*;
#(
    parameter int unsigned NUM_CH = 2,
    parameter int unsigned PH_W = 1,
    parameter int unsigned FIFO_DEPTH = 2,
    parameter int unsigned BUF_DEPTH = 5,
    parameter int unsigned ADDR_W = 3,
    parameter int unsigned TMR_CTRL = 1,
    parameter logic [TS_W-1:0] TS_RESET = '0,
    parameter int unsigned GRANT_PERIOD = 2,
    // Cycles a capture may stay full: up to four words (epoch, status,
    // epoch, hit) for it and for each other capture, each push waiting for
    // a grant once the FIFO is full, plus the cycles from grant to push.
    parameter int unsigned DRAIN_BOUND = GRANT_PERIOD * WORDS_PER_CAPTURE_MAX * NUM_CH + 2,
    localparam int unsigned COUNT_W = count_width(FIFO_DEPTH)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [NUM_CH-1:0]           hit_strobe,
    input logic [NUM_CH-1:0][PH_W-1:0] hit_height,
    input logic                        wr_gnt,
    input logic [ADDR_W-1:0]           rd_ptr
);

  localparam int unsigned WAIT_W = $clog2(GRANT_PERIOD + 1);
  localparam int unsigned AGE_W = $clog2(DRAIN_BOUND + 2);

  logic                     wr_req;
  logic  [      ADDR_W-1:0] wr_addr;
  /* verilator lint_off UNUSEDSIGNAL */  // the ports that the drain bound does not read
  word_t                    wr_data;
  logic  [      ADDR_W-1:0] ring_level;
  logic  [LOST_TOTAL_W-1:0] lost_count;
  logic  [     COUNT_W-1:0] fifo_hwm;
  logic                     tmr_err;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [      ADDR_W-1:0] ring_wr_ptr;

  evt_builder #(
      .NUM_CH    (NUM_CH),
      .PH_W      (PH_W),
      .FIFO_DEPTH(FIFO_DEPTH),
      .BUF_DEPTH (BUF_DEPTH),
      .ADDR_W    (ADDR_W),
      .TMR_CTRL  (TMR_CTRL),
      .TS_RESET  (TS_RESET)
  ) dut (
      .*
  );

  logic [ NUM_CH-1:0]             cap_valid;
  logic [ NUM_CH-1:0]             drain;
  logic [COUNT_W-1:0]             fifo_count;
  logic [ NUM_CH-1:0][NUM_CH-1:0] older;

  always_comb begin
    cap_valid  = dut.cap_arb_valid_c;
    drain      = dut.pack_all_drain_p;
    fifo_count = dut.fifo_ring_count_f;
    older      = dut.u_age_arb.older_q;
  end

  // ---------------------------------------------------------------------------
  // Assumptions: reset in the first cycle; the readout keeps up with the
  // writer (the ring is never short of space); a pending request is granted
  // within GRANT_PERIOD cycles.
  // ---------------------------------------------------------------------------
  logic              first_cycle_q = 1'b1;
  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (wr_req && !wr_gnt) begin
      wait_q <= wait_q + WAIT_W'(1);
    end else begin
      wait_q <= '0;
    end
  end

  u_reset_first :
  assume property (@(posedge clk) !first_cycle_q || !rst_n);

  u_readout_keeps_up :
  assume property (@(posedge clk) rd_ptr == ring_wr_ptr);

  u_grant_in_time :
  assume property (@(posedge clk) !(wr_req && !wr_gnt && (wait_q == WAIT_W'(GRANT_PERIOD - 1))));

  // ---------------------------------------------------------------------------
  // Cycles each capture register has been full without being drained.
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][AGE_W-1:0] full_age_q;
  logic                         ages_bounded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_age_q <= '0;
    end else begin
      for (int c = 0; c < int'(NUM_CH); c++) begin
        if (!cap_valid[c] || drain[c]) begin
          full_age_q[c] <= '0;
        end else if (full_age_q[c] <= AGE_W'(DRAIN_BOUND)) begin
          full_age_q[c] <= full_age_q[c] + AGE_W'(1);
        end
      end
    end
  end

  always_comb begin
    ages_bounded = 1'b1;
    for (int c = 0; c < int'(NUM_CH); c++) begin
      if (full_age_q[c] >= AGE_W'(DRAIN_BOUND)) begin
        ages_bounded = 1'b0;
      end
    end
  end

  a_live_drain_bound :
  assert property (@(posedge clk) ages_bounded);

  // ---------------------------------------------------------------------------
  // Induction helpers, proved with the bound (the block harness proves them
  // in general): the write pointer in the ring, the FIFO count in range, a
  // request only with a word, the wait below the grant period, and an age
  // matrix that relates full channels only, never both ways.
  // ---------------------------------------------------------------------------
  logic matrix_ok;

  always_comb begin
    matrix_ok = 1'b1;
    for (int i = 0; i < int'(NUM_CH); i++) begin
      for (int j = 0; j < int'(NUM_CH); j++) begin
        if (older[i][j] && (older[j][i] || (i == j) || !cap_valid[i] || !cap_valid[j])) begin
          matrix_ok = 1'b0;
        end
      end
    end
  end

  h_ptr_in_ring :
  assert property (@(posedge clk) {1'b0, ring_wr_ptr} < (ADDR_W + 1)'(BUF_DEPTH));

  h_count_in_range :
  assert property (@(posedge clk) fifo_count <= COUNT_W'(FIFO_DEPTH));

  h_req_has_word :
  assert property (@(posedge clk) !wr_req || (fifo_count != '0));

  h_wait_in_period :
  assert property (@(posedge clk) wait_q < WAIT_W'(GRANT_PERIOD));

  h_matrix :
  assert property (@(posedge clk) matrix_ok);

endmodule
