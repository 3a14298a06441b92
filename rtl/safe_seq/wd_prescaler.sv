// Tick prescaler of safe_seq: a counter of PRESCALE cycles in an ns_tmr_reg
// that restarts with every segment, so that every time in ticks is an exact
// number of cycles from the segment's start.
module wd_prescaler
  import wd_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter int unsigned PRESCALE = 50000,
    parameter int unsigned TMR_CTRL = 1
) (
    /* verilator lint_off UNUSEDSIGNAL */  // with PRESCALE = 1 no flop exists to clock or reset
    input  logic clk,
    input  logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic seq_all_restart_c,
    output logic presc_all_tick_q
);

  localparam int unsigned NUM_REP = num_replicas(TMR_CTRL);
  localparam int unsigned PRESC_W = presc_width(PRESCALE);

  if (PRESCALE < 1 || PRESCALE > MAX_PRESCALE) begin : gen_prescale_check
    $fatal(1, "wd_prescaler: PRESCALE must be 1 to %0d", MAX_PRESCALE);
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "wd_prescaler: TMR_CTRL must be 0 or 1");
  end

  if (PRESCALE == 1) begin : gen_every_cycle
    // Every cycle is a tick: no counter, no flop.
    /* verilator lint_off UNUSEDSIGNAL */  // a restart has nothing to restart
    logic restart_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    always_comb begin
      restart_unused   = seq_all_restart_c;
      presc_all_tick_q = 1'b1;
    end
  end else begin : gen_count
    localparam logic [PRESC_W-1:0] LAST_COUNT = PRESC_W'(PRESCALE - 1);

    logic [PRESC_W-1:0]              count_q;
    logic [PRESC_W-1:0]              count_next;
    logic                            tick;
    logic [NUM_REP-1:0]              count_en_rep;
    logic [NUM_REP-1:0][PRESC_W-1:0] count_d_rep;
    /* verilator lint_off UNUSEDSIGNAL */  // one next value serves all replicas, so only voter 0 is read
    logic [NUM_REP-1:0][PRESC_W-1:0] count_q_rep;
    logic                            count_mismatch;
    /* verilator lint_on UNUSEDSIGNAL */

    // At or above the last count (only upsets of several replicas can put
    // it above) is a tick and wraps to 0.
    always_comb begin
      count_q = count_q_rep[0];
      tick    = (count_q >= LAST_COUNT);
      if (seq_all_restart_c || tick) begin
        count_next = '0;
      end else begin
        count_next = count_q + PRESC_W'(1);
      end
      count_en_rep = {NUM_REP{1'b1}};
      count_d_rep  = {NUM_REP{count_next}};
    end

    ns_tmr_reg #(
        .WIDTH      (PRESC_W),
        .TMR_CTRL   (TMR_CTRL),
        .RESET_VALUE('0)
    ) u_presc_tmr (
        .clk     (clk),
        .rst_n   (rst_n),
        .en_rep  (count_en_rep),
        .d_rep   (count_d_rep),
        .q_rep   (count_q_rep),
        .mismatch(count_mismatch)
    );

    always_comb begin
      presc_all_tick_q = tick;
    end
  end

endmodule
