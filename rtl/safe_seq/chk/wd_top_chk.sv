// Bound checker for safe_seq: the specification's invariants beside the
// formally proved properties (wd_formal_props_chk): a legal state, LATCHED
// entered and left only by its rules, the output decode, the reset values
// through cycle 0, ctrl_rst_n rising only at a clock edge, high voltage and
// readout rising only by their rules, the repeat count, the cause registers.
module wd_top_chk
  import wd_pkg::*;
#(
    parameter  int unsigned TIME_W       = 16,
    parameter  int unsigned NUM_FAULT    = 8,
    parameter  int unsigned REPEAT_LIMIT = 3,
    parameter  int unsigned COUNT_W      = 8,
    parameter  key_t        EXIT_KEY     = DEFAULT_EXIT_KEY,
    parameter  key_t        HV_KEY       = DEFAULT_HV_KEY,
    parameter  key_t        GROUND_KEY   = DEFAULT_GROUND_KEY,
    localparam int unsigned REPEAT_W     = repeat_width(REPEAT_LIMIT),
    localparam int unsigned NUM_CAUSE    = num_causes(NUM_FAULT)
) (
    input logic                      clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                      kick,
    input logic      [   TIME_W-1:0] timeout_ticks,
    input logic      [NUM_FAULT-1:0] fault_in,
    input logic                      safe_req,
    input logic      [   TIME_W-1:0] warn_ticks,
    input logic      [   TIME_W-1:0] ramp_ticks,
    input logic      [   TIME_W-1:0] reset_ticks,
    input key_t                      cmd_key,
    input logic                      cmd_exit,
    input logic                      cmd_hv_on,
    input logic                      cmd_ground,
    input logic                      cause_clr,
    input logic                      hv_en,
    input logic                      readout_en,
    input logic                      ctrl_rst_n,
    input logic                      warn,
    input logic      [  STATE_W-1:0] seq_state,
    input logic      [ REPEAT_W-1:0] repeat_count,
    input cause_t                    first_cause,
    input cause_t                    last_cause,
    input logic      [NUM_CAUSE-1:0] cause_seen,
    input logic      [  COUNT_W-1:0] fault_count,
    // Inter-unit signals of the top, for the count rule and the cover points.
    input wd_cause_t                 win_flt_cause_c,
    input logic                      win_seq_good_c,
    input logic                      flt_all_event_c,
    input logic                      flt_seq_fatal_c,
    input cause_t                    flt_cause_code_c,
    input logic      [NUM_CAUSE-1:0] flt_cause_set_c,
    // The sequencer's high-voltage flag, for the output rule.
    input logic                      seq_hv_on_q
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [TIME_W-1:0] TIME_MAX = '1;

  logic                   exit_ok;
  logic                   hv_ok;
  logic                   ground_ok;
  logic                   in_run;
  logic                   in_warn;
  logic                   watched;
  logic   [  COUNT_W-1:0] count_expected;
  cause_t                 first_expected;
  // Last cycle's values; not reset, since reset spans a clock edge.
  logic   [  STATE_W-1:0] state_q;
  logic                   hv_q;
  logic                   readout_q;
  logic                   hv_ok_q;
  logic                   ground_ok_q;
  logic                   event_q;
  logic                   cause_clr_q;
  // The last cycle was out of reset: only then did the registers take its
  // event, so only then do the exact-value rules below apply.
  logic                   running_q;
  logic   [  COUNT_W-1:0] count_expected_q;
  cause_t                 first_q;
  cause_t                 first_expected_q;
  cause_t                 last_expected_q;
  logic   [NUM_CAUSE-1:0] seen_q;
  logic   [NUM_CAUSE-1:0] seen_expected_q;
  // Low in reset and in cycle 0, the first cycle with rst_n high; high from the edge that ends
  // cycle 0. Reset with the block, so that a reset between two edges starts cycle 0 again.
  logic                   out_of_reset_q;

  always_comb begin
    exit_ok        = cmd_exit && (cmd_key == EXIT_KEY);
    hv_ok          = cmd_hv_on && (cmd_key == HV_KEY);
    ground_ok      = cmd_ground && (cmd_key == GROUND_KEY);
    in_run         = (seq_state == ST_RUN);
    in_warn        = (seq_state == ST_WARN);
    watched        = in_run || in_warn;
    first_expected = cause_clr ? CAUSE_NONE : first_cause;
    if (flt_all_event_c && first_expected == CAUSE_NONE) begin
      first_expected = flt_cause_code_c;
    end
    count_expected = cause_clr ? '0 : fault_count;
    if (flt_all_event_c && count_expected != COUNT_MAX) begin
      count_expected = count_expected + COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // The time of the last rising edge of clk, for the controller-reset edge rule.
  realtime clk_rise_time;

  always_ff @(posedge clk) begin
    clk_rise_time <= $realtime;
  end

  always_ff @(posedge clk) begin
    state_q          <= seq_state;
    hv_q             <= hv_en;
    readout_q        <= readout_en;
    hv_ok_q          <= hv_ok;
    ground_ok_q      <= ground_ok;
    event_q          <= flt_all_event_c;
    cause_clr_q      <= cause_clr;
    running_q        <= rst_n;
    count_expected_q <= count_expected;
    first_q          <= first_cause;
    first_expected_q <= first_expected;
    last_expected_q  <= flt_all_event_c ? flt_cause_code_c : (cause_clr ? CAUSE_NONE : last_cause);
    seen_q           <= cause_seen;
    seen_expected_q  <= (cause_clr ? '0 : cause_seen) | flt_cause_set_c;
  end

  // ---------------------------------------------------------------- invariants

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      seq_state <= STATE_W'(ST_LATCHED))
  else $error("wd_top_chk: illegal sequencer state");

  a_latched_exit :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      state_q == ST_LATCHED && seq_state != ST_LATCHED |-> ground_ok_q && seq_state == ST_SAFE)
  else $error("wd_top_chk: LATCHED left without a correct ground command");

  a_latched_entry :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      state_q != ST_LATCHED && seq_state == ST_LATCHED |->
      state_q == ST_ENTRY_RESET && repeat_count == REPEAT_W'(REPEAT_LIMIT))
  else $error("wd_top_chk: LATCHED entered other than from ENTRY_RESET at the repeat limit");

  // The registered outputs are the output table's row of the state in every cycle but cycle 0
  // after reset, in which they hold their reset value (a_cycle0_outputs); the reset value is
  // RUN's row but for ctrl_rst_n, so the three rules below hold in cycle 0 as well, and
  // ctrl_rst_n's row is a_ctrl_rst_states. A state planted into every replica breaks these (and
  // the rules that name the state) in its own cycle.
  a_hv_flag :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      hv_en == (watched && seq_hv_on_q))
  else $error("wd_top_chk: hv_en is not the high-voltage flag in RUN and WARN");

  a_warn_state :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) warn == in_warn)
  else $error("wd_top_chk: warn is not exactly the WARN state");

  a_readout_state :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      readout_en == !(seq_state == ST_ENTRY_RESET || seq_state == ST_SAFE ||
                      seq_state == ST_LATCHED))
  else $error("wd_top_chk: readout_en does not follow the state");

  a_readout_rise :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !readout_q && readout_en |-> in_run && state_q == ST_SAFE)
  else $error("wd_top_chk: readout_en rose other than from SAFE into RUN");

  a_hv_rise :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !hv_q && hv_en |-> in_run && state_q == ST_RUN && hv_ok_q && !event_q)
  else $error("wd_top_chk: hv_en rose without an accepted HV command in RUN");

  // With REPEAT_LIMIT = 2**REPEAT_W - 1 the count cannot exceed it at all.
  /* verilator lint_off CMPCONST */
  a_repeat_max :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      repeat_count <= REPEAT_W'(REPEAT_LIMIT))
  else $error("wd_top_chk: repeat count above REPEAT_LIMIT");
  /* verilator lint_on CMPCONST */

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      running_q |-> fault_count == count_expected_q)
  else $error("wd_top_chk: fault_count is not the last count, cleared or not, plus the event");

  a_first_cause :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      first_cause != first_q |-> first_q == CAUSE_NONE || cause_clr_q)
  else $error("wd_top_chk: first_cause changed while holding a cause and without a clear");

  a_first_cause_value :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      running_q |-> first_cause == first_expected_q)
  else $error("wd_top_chk: first_cause is not the first event's code since the clear");

  a_last_cause :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) running_q |-> last_cause == last_expected_q)
  else $error("wd_top_chk: last_cause is not the code of the last event since the clear");

  a_seen_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) running_q |-> cause_seen == seen_expected_q)
  else $error("wd_top_chk: cause_seen is not the sticky OR of the causes since the clear");

  a_seen_fall :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (seen_q & ~cause_seen) != '0 |-> cause_clr_q)
  else $error("wd_top_chk: a cause_seen bit fell without a clear");

  a_reset_values :
  assert property (@(posedge clk) disable iff ($time == 0)
      !rst_n |-> !hv_en && readout_en && !ctrl_rst_n && !warn && seq_state == ST_RUN &&
      repeat_count == '0 && first_cause == CAUSE_NONE && last_cause == CAUSE_NONE &&
      cause_seen == '0 && fault_count == '0)
  else $error("wd_top_chk: an output is not at its reset value during reset");

  // Cycle 0 still shows the reset value of the output register, the controller held in reset;
  // the edge that ends it loads RUN's row (a_ctrl_rst_states then wants ctrl_rst_n high).
  a_cycle0_outputs :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !out_of_reset_q |-> !hv_en && readout_en && !ctrl_rst_n && !warn && seq_state == ST_RUN)
  else $error("wd_top_chk: the outputs in cycle 0 after reset are not their reset values");

  // ctrl_rst_n may drive the controller's reset pin directly: it rises only at a rising edge of
  // clk and never while rst_n is low, so the controller leaves reset at a clock edge. A
  // concurrent assertion samples its operands before the time step of its clocking event:
  // clocked by clk it cannot see a rise between two edges, and clocked by ctrl_rst_n it cannot
  // tell whether clk rose in the same time step. The rule is therefore an immediate assertion at
  // each rising edge of ctrl_rst_n, against the time of the last rising edge of clk.
  always @(posedge ctrl_rst_n) begin
    if ($realtime != 0) begin
      a_ctrl_rst_rise_at_edge :
      assert (rst_n && (clk_rise_time == $realtime))
      else $error("wd_top_chk: ctrl_rst_n rose between clock edges or with rst_n low");
    end
  end

  // ---------------------------------------------------------------- cover points
  // Every state; each kick class; each transition; each command accepted and
  // refused; causes together and alone; the cause registers' corner cases;
  // times at zero and at their maximum; reset in every state.

  c_in_run :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) in_run);
  c_in_warn :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) in_warn);
  c_in_entry_ramp :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) seq_state == ST_ENTRY_RAMP);
  c_in_entry_reset :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) seq_state == ST_ENTRY_RESET);
  c_in_safe :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) seq_state == ST_SAFE);
  c_in_latched :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) seq_state == ST_LATCHED);

  c_good_kick_run :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      in_run && win_seq_good_c && !flt_all_event_c);
  c_good_kick_with_fault :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      in_run && win_seq_good_c && flt_all_event_c);
  c_warn_recovered :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      in_warn && win_seq_good_c ##1 in_run);
  c_warn_kick_not_recovering :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      in_warn && win_seq_good_c ##1 in_warn);
  c_early :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) win_flt_cause_c.early);
  c_wrong_key_run :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      in_run && win_flt_cause_c.wrong_key);
  c_wrong_key_warn :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      in_warn && win_flt_cause_c.wrong_key);
  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      win_flt_cause_c.timeout && !kick);
  c_kick_at_timeout :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      win_flt_cause_c.timeout && kick);
  c_kick_ignored :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) kick && !watched);

  c_fault_recoverable :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      flt_all_event_c && !flt_seq_fatal_c && flt_cause_code_c >= CAUSE_FAULT_BASE);
  c_fault_fatal :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      flt_all_event_c && flt_seq_fatal_c && flt_cause_code_c >= CAUSE_FAULT_BASE);
  c_fault_disabled :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      watched && fault_in != '0 && !flt_all_event_c);
  c_fault_ignored :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !watched && (fault_in != '0 || safe_req) && !flt_all_event_c);
  c_several_causes :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) $countones(
      flt_cause_set_c
  ) >= 2);
  c_safe_req :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      flt_all_event_c && flt_cause_code_c == CAUSE_SW_REQ);

  c_run_to_warn :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) in_run ##1 in_warn);
  c_run_to_ramp :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      in_run ##1 seq_state == ST_ENTRY_RAMP);
  c_warn_expired :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      in_warn ##1 seq_state == ST_ENTRY_RAMP);
  c_ramp_to_reset :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      seq_state == ST_ENTRY_RAMP ##1 seq_state == ST_ENTRY_RESET);
  c_reset_to_safe :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      seq_state == ST_ENTRY_RESET ##1 seq_state == ST_SAFE);
  c_reset_to_latched :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      seq_state == ST_ENTRY_RESET ##1 seq_state == ST_LATCHED);
  c_safe_exit :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      seq_state == ST_SAFE ##1 in_run);
  c_ground :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      seq_state == ST_LATCHED ##1 seq_state == ST_SAFE);

  c_exit_refused :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      seq_state == ST_SAFE && cmd_exit && !exit_ok);
  c_exit_elsewhere :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      seq_state != ST_SAFE && exit_ok);
  c_ground_refused :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      seq_state == ST_LATCHED && cmd_ground && !ground_ok);
  c_hv_on :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) !hv_en ##1 hv_en);
  c_hv_refused_key :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) in_run && cmd_hv_on && !hv_ok);
  c_hv_refused_warn :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) in_warn && hv_ok);
  c_hv_refused_event :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      in_run && hv_ok && flt_all_event_c);
  c_hv_refused_safe :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) !watched && hv_ok);
  c_hv_kept_in_warn :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) in_warn && hv_en);
  c_hv_off_at_entry :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      hv_en ##1 seq_state == ST_ENTRY_RAMP);

  c_clear_alone :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      cause_clr && !flt_all_event_c && fault_count != '0);
  c_clear_with_event :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      cause_clr && flt_all_event_c && fault_count != '0);
  c_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fault_count == COUNT_MAX && flt_all_event_c && !cause_clr);
  c_repeat_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      repeat_count == REPEAT_W'(REPEAT_LIMIT));

  c_timeout_zero :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      win_flt_cause_c.timeout && timeout_ticks == '0);
  c_timeout_max :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      win_flt_cause_c.timeout && timeout_ticks == TIME_MAX);
  c_warn_zero :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      in_warn && warn_ticks == '0 ##1 seq_state == ST_ENTRY_RAMP);
  c_warn_max :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      in_warn && warn_ticks == TIME_MAX ##1 seq_state == ST_ENTRY_RAMP);
  c_ramp_zero :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      seq_state == ST_ENTRY_RAMP && ramp_ticks == '0 ##1 seq_state == ST_ENTRY_RESET);
  c_ramp_max :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      seq_state == ST_ENTRY_RAMP && ramp_ticks == TIME_MAX ##1 seq_state == ST_ENTRY_RESET);
  c_reset_zero :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      seq_state == ST_ENTRY_RESET && reset_ticks == '0 ##1 seq_state != ST_ENTRY_RESET);
  c_reset_max :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      seq_state == ST_ENTRY_RESET && reset_ticks == TIME_MAX ##1 seq_state != ST_ENTRY_RESET);

  // Reset asserted in each state: the state of the last edge before it.
  c_reset_in_run :
  cover property (@(posedge clk) disable iff ($time == 0) !rst_n && state_q == ST_RUN);
  c_reset_in_warn :
  cover property (@(posedge clk) disable iff ($time == 0) !rst_n && state_q == ST_WARN);
  c_reset_in_entry_ramp :
  cover property (@(posedge clk) disable iff ($time == 0) !rst_n && state_q == ST_ENTRY_RAMP);
  c_reset_in_entry_reset :
  cover property (@(posedge clk) disable iff ($time == 0) !rst_n && state_q == ST_ENTRY_RESET);
  c_reset_in_safe :
  cover property (@(posedge clk) disable iff ($time == 0) !rst_n && state_q == ST_SAFE);
  c_reset_in_latched :
  cover property (@(posedge clk) disable iff ($time == 0) !rst_n && state_q == ST_LATCHED);

endmodule

bind safe_seq wd_top_chk #(
    .TIME_W      (TIME_W),
    .NUM_FAULT   (NUM_FAULT),
    .REPEAT_LIMIT(REPEAT_LIMIT),
    .COUNT_W     (COUNT_W),
    .EXIT_KEY    (EXIT_KEY),
    .HV_KEY      (HV_KEY),
    .GROUND_KEY  (GROUND_KEY)
) u_wd_top_chk (
    .seq_hv_on_q(u_seq.hv_on_q),
    .*
);
