// Formal harness of hk_uart's TMR: two instances with the same inputs, one
// with one replica bit of one TMR register inverted in any cycle (inverters
// inserted by the script on upset_sel); uart_tx and busy equal in every cycle,
// tmr_err high exactly in the cycle after an upset. Reduced size (hk_tmr.sby):
// one word, one pulse input, a 2-bit counter, a 4-bit period. Formal only.
module hk_formal_tmr
  import hk_pkg::*;
#(
    parameter int unsigned NUM_HK    = 1,
    parameter int unsigned NUM_PULSE = 1,
    parameter int unsigned CNT_W     = 2,
    parameter int unsigned PERIOD_W  = 4,
    parameter int unsigned PARITY    = PARITY_NONE,
    parameter int unsigned STOP_BITS = 1,
    // Wide enough to number every replica bit of the upset instance.
    parameter int unsigned UPSET_W   = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input word_t [   NUM_HK-1:0] hk_in,
    input logic  [NUM_PULSE-1:0] pulse_in,
    input logic                  trigger,
    input logic  [ PERIOD_W-1:0] period,
    input logic  [    DIV_W-1:0] baud_div,
    // Selects the replica bit inverted in this cycle; 0 (or a number past
    // the last bit) inverts none. Read by the inserted inverters only.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic  [  UPSET_W-1:0] upset_sel
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned TMR_CTRL = 1;
  localparam int unsigned NUM_REP = 3;
  // The TMR registers, in the order of the specification's table, and a
  // width that holds any of them.
  localparam int unsigned NUM_REGS = 5;
  localparam int unsigned REG_MAX_W = 64;

  typedef struct packed {
    logic uart_tx;
    logic busy;
    logic tmr_err;
  } outputs_t;

  outputs_t clean;
  outputs_t upset;

  hk_uart #(
      .NUM_HK   (NUM_HK),
      .NUM_PULSE(NUM_PULSE),
      .CNT_W    (CNT_W),
      .PERIOD_W (PERIOD_W),
      .PARITY   (PARITY),
      .STOP_BITS(STOP_BITS),
      .TMR_CTRL (TMR_CTRL)
  ) u_clean (
      .clk     (clk),
      .rst_n   (rst_n),
      .hk_in   (hk_in),
      .pulse_in(pulse_in),
      .trigger (trigger),
      .period  (period),
      .baud_div(baud_div),
      .uart_tx (clean.uart_tx),
      .busy    (clean.busy),
      .tmr_err (clean.tmr_err)
  );

  hk_uart #(
      .NUM_HK   (NUM_HK),
      .NUM_PULSE(NUM_PULSE),
      .CNT_W    (CNT_W),
      .PERIOD_W (PERIOD_W),
      .PARITY   (PARITY),
      .STOP_BITS(STOP_BITS),
      .TMR_CTRL (TMR_CTRL)
  ) u_upset (
      .clk     (clk),
      .rst_n   (rst_n),
      .hk_in   (hk_in),
      .pulse_in(pulse_in),
      .trigger (trigger),
      .period  (period),
      .baud_div(baud_div),
      .uart_tx (upset.uart_tx),
      .busy    (upset.busy),
      .tmr_err (upset.tmr_err)
  );

  // The replicas of every TMR register of both instances, as the voters see
  // them (after an inserted inversion), zero-extended to one width.
  typedef logic [NUM_REGS-1:0][NUM_REP-1:0][REG_MAX_W-1:0] replicas_t;

  replicas_t clean_rep;
  replicas_t upset_rep;

  always_comb begin
    for (int k = 0; k < int'(NUM_REP); k++) begin
      clean_rep[0][k] = REG_MAX_W'(u_clean.u_start.u_period_tmr.replica_q[k]);
      clean_rep[1][k] = REG_MAX_W'(u_clean.u_framer.u_state_tmr.replica_q[k]);
      clean_rep[2][k] = REG_MAX_W'(u_clean.u_framer.u_fcnt_tmr.replica_q[k]);
      clean_rep[3][k] = REG_MAX_W'(u_clean.u_baud.u_baud_tmr.replica_q[k]);
      clean_rep[4][k] = REG_MAX_W'(u_clean.u_tx.u_tx_tmr.replica_q[k]);
      upset_rep[0][k] = REG_MAX_W'(u_upset.u_start.u_period_tmr.replica_q[k]);
      upset_rep[1][k] = REG_MAX_W'(u_upset.u_framer.u_state_tmr.replica_q[k]);
      upset_rep[2][k] = REG_MAX_W'(u_upset.u_framer.u_fcnt_tmr.replica_q[k]);
      upset_rep[3][k] = REG_MAX_W'(u_upset.u_baud.u_baud_tmr.replica_q[k]);
      upset_rep[4][k] = REG_MAX_W'(u_upset.u_tx.u_tx_tmr.replica_q[k]);
    end
  end

  // Reset in the first cycle, so that both instances start alike.
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  u_reset_first :
  assume property (@(posedge clk) !first_cycle_q || !rst_n);

  // A disagreement among the upset instance's replicas, seen one cycle later
  // on tmr_err (cycles in reset do not count).
  logic upset_seen;
  logic upset_seen_q;

  always_comb begin
    upset_seen = 1'b0;
    for (int r = 0; r < int'(NUM_REGS); r++) begin
      if ((upset_rep[r][0] != upset_rep[r][1]) || (upset_rep[r][1] != upset_rep[r][2])) begin
        upset_seen = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upset_seen_q <= 1'b0;
    end else begin
      upset_seen_q <= upset_seen;
    end
  end

  // ---------------------------------------------------------------------------
  // The line and busy equal in every cycle; tmr_err low on the clean instance
  // and high on the other exactly in the cycle after an upset.
  // ---------------------------------------------------------------------------
  a_tmr_ports_equal :
  assert property (@(posedge clk) (upset.uart_tx == clean.uart_tx) && (upset.busy == clean.busy));

  a_tmr_err_clean :
  assert property (@(posedge clk) !clean.tmr_err);

  a_tmr_err_upset :
  assert property (@(posedge clk) upset.tmr_err == upset_seen_q);

  // ---------------------------------------------------------------------------
  // Induction helpers: the clean replicas agree; the upset instance differs
  // from the clean one in at most one replica of each register; the data
  // registers (snapshot, pulse counters and samples, overrun count and
  // sample, CRC) are equal.
  // ---------------------------------------------------------------------------
  logic        clean_agree;
  logic        one_replica_off;
  logic        data_equal;
  int unsigned replicas_off;

  always_comb begin
    clean_agree = 1'b1;
    one_replica_off = 1'b1;
    for (int r = 0; r < int'(NUM_REGS); r++) begin
      if ((clean_rep[r][0] != clean_rep[r][1]) || (clean_rep[r][1] != clean_rep[r][2])) begin
        clean_agree = 1'b0;
      end
      replicas_off = 0;
      for (int k = 0; k < int'(NUM_REP); k++) begin
        if (upset_rep[r][k] != clean_rep[r][k]) begin
          replicas_off = replicas_off + 1;
        end
      end
      if (replicas_off > 1) begin
        one_replica_off = 1'b0;
      end
    end
    data_equal = (u_upset.u_snapshot.snap_q == u_clean.u_snapshot.snap_q)
        && (u_upset.u_pulse_cnt.count_q == u_clean.u_pulse_cnt.count_q)
        && (u_upset.u_pulse_cnt.sample_q == u_clean.u_pulse_cnt.sample_q)
        && (u_upset.u_start.ovr_count_q == u_clean.u_start.ovr_count_q)
        && (u_upset.u_start.ovr_sample_q == u_clean.u_start.ovr_sample_q)
        && (u_upset.u_crc.crc_q == u_clean.u_crc.crc_q);
  end

  h_clean_agree :
  assert property (@(posedge clk) clean_agree);

  h_one_replica_off :
  assert property (@(posedge clk) one_replica_off);

  h_data_equal :
  assert property (@(posedge clk) data_equal);

endmodule
