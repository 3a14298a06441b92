// Concurrent forms of safe_seq's formally proved properties: high voltage
// only in RUN and WARN, readout off only after the ramp-down time, the
// controller reset in ENTRY_RESET, LATCHED and cycle 0 after reset and for
// exactly the reset time, SAFE left only after a correct exit command.
module wd_formal_props_chk
  import wd_pkg::*;
#(
    parameter int unsigned PRESCALE = 50000,
    parameter int unsigned TIME_W   = 16,
    parameter key_t        EXIT_KEY = DEFAULT_EXIT_KEY
) (
    input logic               clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [ TIME_W-1:0] ramp_ticks,
    input logic [ TIME_W-1:0] reset_ticks,
    input key_t               cmd_key,
    input logic               cmd_exit,
    input logic               hv_en,
    input logic               readout_en,
    input logic               ctrl_rst_n,
    input logic [STATE_W-1:0] seq_state
);

  // Cycles in a row, up to the last one, with the high voltage off and with
  // the controller in reset, saturating above the longest step; and whether
  // the step time changed during the step now running (the properties hold
  // for constant times).
  localparam longint unsigned STEP_MAX = ((longint'(1) << TIME_W) - 1) * PRESCALE + 1;
  localparam int unsigned RUN_W = $clog2(STEP_MAX + 2);
  localparam logic [RUN_W-1:0] RUN_SAT = RUN_W'(STEP_MAX + 1);

  logic [  RUN_W-1:0] hv_off_run_q;
  logic [  RUN_W-1:0] rst_low_run_q;
  logic               ramp_changed_q;
  logic               reset_changed_q;
  logic [STATE_W-1:0] state_q;
  logic [ TIME_W-1:0] ramp_q;
  logic [ TIME_W-1:0] reset_q;
  // Low in reset and in cycle 0, the first cycle with rst_n high.
  logic               out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hv_off_run_q    <= '0;
      rst_low_run_q   <= '0;
      ramp_changed_q  <= 1'b0;
      reset_changed_q <= 1'b0;
      state_q         <= ST_RUN;
      ramp_q          <= '0;
      reset_q         <= '0;
    end else begin
      if (hv_en) begin
        hv_off_run_q <= '0;
      end else if (hv_off_run_q != RUN_SAT) begin
        hv_off_run_q <= hv_off_run_q + RUN_W'(1);
      end
      if (ctrl_rst_n) begin
        rst_low_run_q <= '0;
      end else if (rst_low_run_q != RUN_SAT) begin
        rst_low_run_q <= rst_low_run_q + RUN_W'(1);
      end
      // A change counts from the step's second cycle; the first cycle's
      // value is the one the step starts with.
      ramp_changed_q <= (seq_state == ST_ENTRY_RAMP) && (state_q == ST_ENTRY_RAMP)
          && (ramp_changed_q || (ramp_ticks != ramp_q));
      reset_changed_q <= (seq_state == ST_ENTRY_RESET) && (state_q == ST_ENTRY_RESET)
          && (reset_changed_q || (reset_ticks != reset_q));
      state_q <= seq_state;
      ramp_q <= ramp_ticks;
      reset_q <= reset_ticks;
    end
  end

  // Off at time zero as well, where the simulator's random initial values (before the
  // first edge of rst_n) are no state of the block.
  a_hv_run_warn :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      hv_en |-> (seq_state == ST_RUN) || (seq_state == ST_WARN))
  else $error("wd_formal_props_chk: hv_en high outside RUN and WARN");

  a_readout_after_ramp :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $fell(
      readout_en
  ) && !ramp_changed_q |-> hv_off_run_q >= RUN_W'($past(
      ramp_ticks
  ) * PRESCALE + 1))
  else $error("wd_formal_props_chk: readout_en fell before the ramp-down time with hv_en low");

  // Cycle 0 after reset holds the output register's reset value, the controller in reset.
  a_ctrl_rst_states :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !ctrl_rst_n == ((seq_state == ST_ENTRY_RESET) || (seq_state == ST_LATCHED) ||
                      !out_of_reset_q))
  else
    $error("wd_formal_props_chk: ctrl_rst_n not low exactly in ENTRY_RESET, LATCHED and cycle 0");

  a_ctrl_rst_time :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (state_q == ST_ENTRY_RESET) && (seq_state != ST_ENTRY_RESET) && !reset_changed_q
      |-> rst_low_run_q == RUN_W'($past(
      reset_ticks
  ) * PRESCALE + 1))
  else $error("wd_formal_props_chk: ctrl_rst_n not low for exactly the reset time");

  a_safe_exit :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (state_q == ST_SAFE) && (seq_state != ST_SAFE)
      |-> $past(
      cmd_exit
  ) && ($past(
      cmd_key
  ) == EXIT_KEY) && (seq_state == ST_RUN))
  else $error("wd_formal_props_chk: SAFE left without a correct exit command");

endmodule

bind safe_seq wd_formal_props_chk #(
    .PRESCALE(PRESCALE),
    .TIME_W  (TIME_W),
    .EXIT_KEY(EXIT_KEY)
) u_wd_formal_props_chk (.*);
