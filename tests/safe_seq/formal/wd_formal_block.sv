// Formal harness of safe_seq's control properties: high voltage only in RUN
// and WARN, readout off only after the ramp-down time with the high voltage
// off, the controller reset low exactly in ENTRY_RESET, LATCHED and cycle 0
// after reset and for exactly the reset time, SAFE left only after a correct
// exit. Reduced sizes: the parameter defaults, PRESCALE 3 or 1, TMR_CTRL 0, 1.
module wd_formal_block
  import wd_pkg::*;
#(
    parameter  int unsigned PRESCALE     = 3,
    parameter  int unsigned TIME_W       = 3,
    parameter  int unsigned NUM_FAULT    = 2,
    parameter  int unsigned REPEAT_LIMIT = 2,
    parameter  int unsigned COUNT_W      = 3,
    parameter  int unsigned TMR_CTRL     = 0,
    localparam int unsigned REPEAT_W     = repeat_width(REPEAT_LIMIT),
    localparam int unsigned NUM_CAUSE    = num_causes(NUM_FAULT)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 kick,
    input key_t                 kick_key,
    input logic [   TIME_W-1:0] win_open_ticks,
    input logic [   TIME_W-1:0] timeout_ticks,
    input logic [NUM_FAULT-1:0] fault_in,
    input logic [NUM_FAULT-1:0] fault_en,
    input logic [NUM_FAULT-1:0] fault_fatal,
    input logic                 safe_req,
    input logic [   TIME_W-1:0] warn_ticks,
    input logic [   TIME_W-1:0] ramp_ticks,
    input logic [   TIME_W-1:0] reset_ticks,
    input key_t                 cmd_key,
    input logic                 cmd_exit,
    input logic                 cmd_hv_on,
    input logic                 cmd_ground,
    input logic                 cause_clr
);

  // The longest step is (2**TIME_W - 1) * PRESCALE + 1 cycles; the run
  // counters below saturate one above it.
  localparam int unsigned STEP_MAX = ((1 << TIME_W) - 1) * PRESCALE + 1;
  localparam int unsigned RUN_W = $clog2(STEP_MAX + 2);
  localparam logic [RUN_W-1:0] RUN_SAT = RUN_W'(STEP_MAX + 1);

  logic                   hv_en;
  logic                   readout_en;
  logic                   ctrl_rst_n;
  logic                   warn;
  logic   [  STATE_W-1:0] seq_state;
  logic   [ REPEAT_W-1:0] repeat_count;
  cause_t                 first_cause;
  cause_t                 last_cause;
  logic   [NUM_CAUSE-1:0] cause_seen;
  logic   [  COUNT_W-1:0] fault_count;

  safe_seq #(
      .PRESCALE    (PRESCALE),
      .TIME_W      (TIME_W),
      .NUM_FAULT   (NUM_FAULT),
      .REPEAT_LIMIT(REPEAT_LIMIT),
      .COUNT_W     (COUNT_W),
      .TMR_CTRL    (TMR_CTRL)
  ) dut (
      .*
  );

  // The harness's record of the last cycle: state, step times, readout
  // enable and the exit command; the cycles in a row, up to the last one,
  // with the high voltage off and with the controller in reset.
  logic               first_cycle_q = 1'b1;
  logic [STATE_W-1:0] state_q;
  logic [ TIME_W-1:0] ramp_q;
  logic [ TIME_W-1:0] reset_q;
  logic               readout_q;
  logic               exit_ok_q;
  logic [  RUN_W-1:0] hv_off_run_q;
  logic [  RUN_W-1:0] rst_low_run_q;
  // Low in reset and in cycle 0, the first cycle with rst_n high.
  logic               out_of_reset_q;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_RUN;
      ramp_q        <= '0;
      reset_q       <= '0;
      readout_q     <= 1'b1;
      exit_ok_q     <= 1'b0;
      hv_off_run_q  <= '0;
      rst_low_run_q <= '0;
    end else begin
      state_q   <= seq_state;
      ramp_q    <= ramp_ticks;
      reset_q   <= reset_ticks;
      readout_q <= readout_en;
      exit_ok_q <= cmd_exit && (cmd_key == DEFAULT_EXIT_KEY);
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
    end
  end

  // ---------------------------------------------------------------------------
  // Assumptions: reset in the first cycle; the ramp-down and reset times
  // constant while their steps run (the specification states the times of
  // the properties for constant inputs).
  // ---------------------------------------------------------------------------
  u_reset_first :
  assume property (@(posedge clk) !first_cycle_q || !rst_n);

  u_ramp_constant :
  assume property (@(posedge clk) !rst_n || (ramp_ticks == ramp_q)
      || (seq_state != ST_ENTRY_RAMP) || (state_q != ST_ENTRY_RAMP));

  u_reset_constant :
  assume property (@(posedge clk) !rst_n || (reset_ticks == reset_q)
      || (seq_state != ST_ENTRY_RESET) || (state_q != ST_ENTRY_RESET));

  // ---------------------------------------------------------------------------
  // High voltage never enabled outside RUN and WARN.
  // ---------------------------------------------------------------------------
  a_hv_run_warn :
  assert property (@(posedge clk) !hv_en || (seq_state == ST_RUN) || (seq_state == ST_WARN));

  // ---------------------------------------------------------------------------
  // The readout enable falls only after the high voltage has been off for
  // the ramp-down time: ramp_ticks * PRESCALE + 1 cycles in a row.
  // ---------------------------------------------------------------------------
  a_readout_after_ramp :
  assert property (@(posedge clk) !rst_n || readout_en || !readout_q
      || (hv_off_run_q >= RUN_W'(ramp_q * PRESCALE + 1)));

  // ---------------------------------------------------------------------------
  // The controller reset: low exactly in ENTRY_RESET, LATCHED (so always in
  // LATCHED) and cycle 0 after reset, where the output register still holds
  // its reset value; low for exactly the reset time when ENTRY_RESET ends.
  // ---------------------------------------------------------------------------
  a_ctrl_rst_states :
  assert property (@(posedge clk) !rst_n
      || (ctrl_rst_n == !((seq_state == ST_ENTRY_RESET) || (seq_state == ST_LATCHED)
                          || !out_of_reset_q)));

  a_ctrl_rst_time :
  assert property (@(posedge clk) !rst_n || (state_q != ST_ENTRY_RESET)
      || (seq_state == ST_ENTRY_RESET) || (rst_low_run_q == RUN_W'(reset_q * PRESCALE + 1)));

  // ---------------------------------------------------------------------------
  // SAFE is left only in the cycle after a correct exit command, into RUN.
  // ---------------------------------------------------------------------------
  a_safe_exit :
  assert property (@(posedge clk) !rst_n || (state_q != ST_SAFE) || (seq_state == ST_SAFE)
      || (exit_ok_q && (seq_state == ST_RUN)));

  // ---------------------------------------------------------------------------
  // Induction helper with TMR: the replicas of every register agree, as no
  // upset is planted here (the upset proof is wd_tmr.sby).
  // ---------------------------------------------------------------------------
  if (TMR_CTRL != 0) begin : gen_tmr_agree
    // The TMR registers in the order of the specification's table, the
    // prescaler's (absent with PRESCALE 1) first, zero-extended to one width.
    localparam int unsigned NUM_REGS = 12;
    localparam int unsigned REG_MAX_W = 24;

    logic [NUM_REGS-1:0][2:0][REG_MAX_W-1:0] rep;
    logic                                    replicas_agree;

    if (PRESCALE > 1) begin : gen_presc
      always_comb begin
        for (int k = 0; k < 3; k++) begin
          rep[0][k] = REG_MAX_W'(dut.u_prescaler.gen_count.u_presc_tmr.replica_q[k]);
        end
      end
    end else begin : gen_no_presc
      always_comb begin
        rep[0] = '0;
      end
    end

    always_comb begin
      for (int k = 0; k < 3; k++) begin
        rep[1][k]  = REG_MAX_W'(dut.u_window.u_ticks_tmr.replica_q[k]);
        rep[2][k]  = REG_MAX_W'(dut.u_window.u_key_tmr.replica_q[k]);
        rep[3][k]  = REG_MAX_W'(dut.u_seq.u_state_tmr.replica_q[k]);
        rep[4][k]  = REG_MAX_W'(dut.u_seq.u_step_tmr.replica_q[k]);
        rep[5][k]  = REG_MAX_W'(dut.u_seq.u_repeat_tmr.replica_q[k]);
        rep[6][k]  = REG_MAX_W'(dut.u_seq.u_hv_tmr.replica_q[k]);
        rep[7][k]  = REG_MAX_W'(dut.u_seq.u_fatal_tmr.replica_q[k]);
        rep[8][k]  = REG_MAX_W'(dut.u_cause.u_first_tmr.replica_q[k]);
        rep[9][k]  = REG_MAX_W'(dut.u_cause.u_last_tmr.replica_q[k]);
        rep[10][k] = REG_MAX_W'(dut.u_cause.u_seen_tmr.replica_q[k]);
        rep[11][k] = REG_MAX_W'(dut.u_cause.u_count_tmr.replica_q[k]);
      end
      replicas_agree = 1'b1;
      for (int r = 0; r < int'(NUM_REGS); r++) begin
        if ((rep[r][0] != rep[r][1]) || (rep[r][1] != rep[r][2])) begin
          replicas_agree = 1'b0;
        end
      end
    end

    h_replicas_agree :
    assert property (@(posedge clk) replicas_agree);
  end

endmodule
