// Bound checker for hk_start: the period counter follows the specification's
// table, a start is a request with busy low, each request with busy high adds
// one to the overrun counter below saturation, and a start samples and clears it.
module hk_start_chk
  import hk_pkg::*;
#(
    parameter int unsigned PERIOD_W = 32
) (
    input logic                 clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                 trigger,
    input logic  [PERIOD_W-1:0] period,
    input logic                 fr_all_active_q,
    input logic                 start_all_go_c,
    input word_t                start_fr_ovr_q,
    input logic  [PERIOD_W-1:0] period_cnt_q,
    input logic  [   OVR_W-1:0] ovr_count_q
);

  localparam logic [OVR_W-1:0] OVR_MAX = '1;

  logic [PERIOD_W-1:0] period_ref_q;
  logic                tick;
  logic                request;
  logic [   OVR_W-1:0] ovr_expect;
  logic [   OVR_W-1:0] ovr_expect_q;
  logic [   OVR_W-1:0] ovr_count_prev_q;
  logic                go_prev_q;
  logic                live_q;

  always_comb begin
    tick    = (period != '0) && (period_ref_q >= period - PERIOD_W'(1));
    request = trigger || tick;
    if (start_all_go_c) begin
      ovr_expect = '0;
    end else if (request && fr_all_active_q && (ovr_count_q != OVR_MAX)) begin
      ovr_expect = ovr_count_q + OVR_W'(1);
    end else begin
      ovr_expect = ovr_count_q;
    end
  end

  // The period counter as the specification's table gives it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_ref_q <= '0;
    end else if ((period == '0) || tick) begin
      period_ref_q <= '0;
    end else begin
      period_ref_q <= period_ref_q + PERIOD_W'(1);
    end
  end

  // Last cycle's values; not reset, since reset spans a clock edge.
  always_ff @(posedge clk) begin
    ovr_expect_q     <= ovr_expect;
    ovr_count_prev_q <= ovr_count_q;
    go_prev_q        <= start_all_go_c;
    live_q           <= rst_n;
  end

  a_period_count :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) period_cnt_q == period_ref_q)
  else $error("hk_start_chk: period counter %0d, %0d expected", period_cnt_q, period_ref_q);

  a_start :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      start_all_go_c == (request && !fr_all_active_q))
  else $error("hk_start_chk: start_all_go_c is not a request with busy low");

  a_overrun_count :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      live_q |-> ovr_count_q == ovr_expect_q)
  else $error("hk_start_chk: overrun counter %0d, %0d expected", ovr_count_q, ovr_expect_q);

  a_overrun_sample :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      live_q && go_prev_q |-> start_fr_ovr_q == ovr_count_prev_q)
  else $error("hk_start_chk: the overrun sample is not the count of its start cycle");

  // Cover points: a start by the trigger, by the period, by both in one
  // cycle; overruns by each, one on a saturated counter; a period at or
  // below the count, which ticks at once.
  c_start_trigger :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      start_all_go_c && trigger && !tick);

  c_start_period :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      start_all_go_c && tick && !trigger);

  c_start_trigger_and_period :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      start_all_go_c && tick && trigger);

  c_overrun_trigger :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) fr_all_active_q && trigger);

  c_overrun_period :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) fr_all_active_q && tick);

  c_overrun_saturated :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fr_all_active_q && request && (ovr_count_q == OVR_MAX));

  c_period_shrunk :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (period != '0) && (period_ref_q > period - PERIOD_W'(1)));

endmodule

bind hk_start hk_start_chk #(.PERIOD_W(PERIOD_W)) u_hk_start_chk (.*);
