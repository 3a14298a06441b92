// Frame start: a trigger strobe or a period counter held in TMR raises a
// start request; a request while a frame is sent is dropped and counted as
// an overrun, and that count is sampled and cleared in the start cycle.
module hk_start
  import hk_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter int unsigned PERIOD_W = 32,
    parameter int unsigned TMR_CTRL = 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 trigger,
    input  logic  [PERIOD_W-1:0] period,
    input  logic                 fr_all_active_q,
    output logic                 start_all_go_c,
    output word_t                start_fr_ovr_q,
    output logic                 start_fr_mismatch_q
);

  localparam int unsigned NUM_REP = num_replicas(TMR_CTRL);
  localparam logic [OVR_W-1:0] OVR_MAX = '1;

  if (PERIOD_W < MIN_PERIOD_W || PERIOD_W > MAX_PERIOD_W) begin : gen_period_w_check
    $fatal(1, "hk_start: PERIOD_W must be 1 to 32");
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "hk_start: TMR_CTRL must be 0 or 1");
  end

  logic [PERIOD_W-1:0]               period_cnt_q;
  logic [PERIOD_W-1:0]               period_next;
  logic                              period_off;
  logic                              period_tick;
  logic                              request;
  logic                              overrun;
  logic [ NUM_REP-1:0]               period_en_rep;
  logic [ NUM_REP-1:0][PERIOD_W-1:0] period_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // one next value serves all replicas, so only voter 0 is read
  logic [ NUM_REP-1:0][PERIOD_W-1:0] period_q_rep;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   OVR_W-1:0]               ovr_count_q;
  logic [   OVR_W-1:0]               ovr_sample_q;

  always_comb begin
    period_cnt_q = period_q_rep[0];
  end

  // The tick compares against the period of this cycle, so a new period
  // at or below the count plus one ticks at once instead of wrapping.
  always_comb begin
    period_off  = (period == '0);
    period_tick = !period_off && (period_cnt_q >= period - PERIOD_W'(1));
    if (period_off || period_tick) begin
      period_next = '0;
    end else begin
      period_next = period_cnt_q + PERIOD_W'(1);
    end
  end

  // The counter changes in every cycle but those in which it rests at 0.
  always_comb begin
    period_en_rep = {NUM_REP{period_next != period_cnt_q}};
    period_d_rep  = {NUM_REP{period_next}};
  end

  ns_tmr_reg #(
      .WIDTH      (PERIOD_W),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_period_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (period_en_rep),
      .d_rep   (period_d_rep),
      .q_rep   (period_q_rep),
      .mismatch(start_fr_mismatch_q)
  );

  // A trigger and a tick in one cycle are one request.
  always_comb begin
    request        = trigger || period_tick;
    start_all_go_c = request && !fr_all_active_q;
    overrun        = request && fr_all_active_q;
  end

  // Data, not control: an upset gives one wrong count in one frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovr_count_q <= '0;
    end else if (start_all_go_c) begin
      ovr_count_q <= '0;
    end else if (overrun && (ovr_count_q != OVR_MAX)) begin
      ovr_count_q <= ovr_count_q + OVR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovr_sample_q <= '0;
    end else if (start_all_go_c) begin
      ovr_sample_q <= ovr_count_q;
    end
  end

  always_comb begin
    start_fr_ovr_q = ovr_sample_q;
  end

endmodule
