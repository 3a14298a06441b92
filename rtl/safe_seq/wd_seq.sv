// Safe-mode sequencer of safe_seq: RUN, WARN, the SAFE_ENTRY steps, SAFE and
// LATCHED; step timer, repeat count, high-voltage flag, non-recoverable flag
// and the outputs, all in ns_tmr_reg; the keyed commands and the segment
// restarts.
module wd_seq
  import wd_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter  int unsigned TIME_W       = 16,
    parameter  int unsigned REPEAT_LIMIT = 3,
    parameter  key_t        EXIT_KEY     = DEFAULT_EXIT_KEY,
    parameter  key_t        HV_KEY       = DEFAULT_HV_KEY,
    parameter  key_t        GROUND_KEY   = DEFAULT_GROUND_KEY,
    parameter  int unsigned TMR_CTRL     = 1,
    localparam int unsigned REPEAT_W     = repeat_width(REPEAT_LIMIT)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [  TIME_W-1:0] warn_ticks,
    input  logic [  TIME_W-1:0] ramp_ticks,
    input  logic [  TIME_W-1:0] reset_ticks,
    input  key_t                cmd_key,
    input  logic                cmd_exit,
    input  logic                cmd_hv_on,
    input  logic                cmd_ground,
    input  logic                presc_all_tick_q,
    input  logic                win_seq_good_c,
    input  logic                flt_all_event_c,
    input  logic                flt_seq_fatal_c,
    output logic                seq_all_restart_c,
    output logic                seq_all_run_q,
    output logic                seq_all_warn_q,
    output logic                seq_flt_illegal_q,
    output logic                hv_en,
    output logic                readout_en,
    output logic                ctrl_rst_n,
    output logic                warn,
    output logic [ STATE_W-1:0] seq_state,
    output logic [REPEAT_W-1:0] repeat_count
);

  localparam int unsigned NUM_REP = num_replicas(TMR_CTRL);
  localparam logic [REPEAT_W-1:0] LIMIT = REPEAT_W'(REPEAT_LIMIT);

  if (TIME_W < 1 || TIME_W > MAX_TIME_W) begin : gen_time_w_check
    $fatal(1, "wd_seq: TIME_W must be 1 to %0d", MAX_TIME_W);
  end
  if (REPEAT_LIMIT < 1 || REPEAT_LIMIT > MAX_REPEAT_LIMIT) begin : gen_repeat_check
    $fatal(1, "wd_seq: REPEAT_LIMIT must be 1 to %0d", MAX_REPEAT_LIMIT);
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "wd_seq: TMR_CTRL must be 0 or 1");
  end
  if (EXIT_KEY == HV_KEY || EXIT_KEY == GROUND_KEY || HV_KEY == GROUND_KEY) begin : gen_key_check
    $fatal(1, "wd_seq: EXIT_KEY, HV_KEY and GROUND_KEY must differ");
  end

  state_e                              state_q;
  state_e                              state_next;
  logic                                state_en;
  logic   [  TIME_W-1:0]               step_q;
  logic   [  TIME_W-1:0]               step_next;
  logic                                step_en;
  logic   [  TIME_W-1:0]               step_time;
  logic                                timed;
  logic                                expired;
  logic   [REPEAT_W-1:0]               repeat_q;
  logic   [REPEAT_W-1:0]               repeat_next;
  logic   [REPEAT_W-1:0]               repeat_base;
  logic   [REPEAT_W-1:0]               repeat_step;
  logic                                hv_on_q;
  logic                                hv_on_next;
  logic                                fatal_q;
  logic                                fatal_next;
  logic                                run;
  logic                                warning;
  logic                                watched_next;
  logic                                exit_ok;
  logic                                hv_ok;
  logic                                ground_ok;

  logic   [ NUM_REP-1:0]               state_en_rep;
  state_e [ NUM_REP-1:0]               state_d_rep;
  logic   [ NUM_REP-1:0]               step_en_rep;
  logic   [ NUM_REP-1:0][  TIME_W-1:0] step_d_rep;
  logic   [ NUM_REP-1:0]               repeat_en_rep;
  logic   [ NUM_REP-1:0][REPEAT_W-1:0] repeat_d_rep;
  logic   [ NUM_REP-1:0]               hv_en_rep;
  logic   [ NUM_REP-1:0]               hv_d_rep;
  logic   [ NUM_REP-1:0]               fatal_en_rep;
  logic   [ NUM_REP-1:0]               fatal_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // one next value serves all replicas, so only voter 0 is read
  logic   [ NUM_REP-1:0][ STATE_W-1:0] state_q_rep;
  logic   [ NUM_REP-1:0][  TIME_W-1:0] step_q_rep;
  logic   [ NUM_REP-1:0][REPEAT_W-1:0] repeat_q_rep;
  logic   [ NUM_REP-1:0]               hv_q_rep;
  logic   [ NUM_REP-1:0]               fatal_q_rep;
  logic                                state_mismatch;
  logic                                step_mismatch;
  logic                                repeat_mismatch;
  logic                                hv_mismatch;
  logic                                fatal_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    state_q   = state_e'(state_q_rep[0]);
    step_q    = step_q_rep[0];
    repeat_q  = repeat_q_rep[0];
    hv_on_q   = hv_q_rep[0];
    fatal_q   = fatal_q_rep[0];
    run       = (state_q == ST_RUN);
    warning   = (state_q == ST_WARN);
    exit_ok   = cmd_exit && (cmd_key == EXIT_KEY);
    hv_ok     = cmd_hv_on && (cmd_key == HV_KEY);
    ground_ok = cmd_ground && (cmd_key == GROUND_KEY);
  end

  // The time of the timed states; the others do not count.
  always_comb begin
    timed = 1'b1;
    case (state_q)
      ST_WARN:        step_time = warn_ticks;
      ST_ENTRY_RAMP:  step_time = ramp_ticks;
      ST_ENTRY_RESET: step_time = reset_ticks;
      default: begin
        step_time = '0;
        timed     = 1'b0;
      end
    endcase
    expired = timed && (step_q >= step_time);
  end

  // A good kick clears the repeat count before a fault event of the same
  // cycle counts; the count stops at the limit.
  always_comb begin
    repeat_base = win_seq_good_c ? '0 : repeat_q;
    repeat_step = (repeat_base >= LIMIT) ? LIMIT : repeat_base + REPEAT_W'(1);
  end

  always_comb begin
    state_next  = state_q;
    repeat_next = repeat_q;
    case (state_q)
      ST_RUN: begin
        repeat_next = repeat_base;
        if (flt_all_event_c) begin
          repeat_next = repeat_step;
          state_next  = (repeat_step >= LIMIT) ? ST_ENTRY_RAMP : ST_WARN;
        end
      end
      ST_WARN: begin
        repeat_next = repeat_base;
        // A recovering kick wins over the warning time's expiry.
        if (win_seq_good_c && !fatal_q && !flt_all_event_c) begin
          state_next = ST_RUN;
        end else if (expired) begin
          state_next = ST_ENTRY_RAMP;
        end
      end
      ST_ENTRY_RAMP: begin
        if (expired) begin
          state_next = ST_ENTRY_RESET;
        end
      end
      ST_ENTRY_RESET: begin
        if (expired) begin
          state_next = (repeat_q >= LIMIT) ? ST_LATCHED : ST_SAFE;
        end
      end
      ST_SAFE: begin
        if (exit_ok) begin
          state_next = ST_RUN;
        end
      end
      ST_LATCHED: begin
        if (ground_ok) begin
          state_next  = ST_SAFE;
          repeat_next = '0;
        end
      end
      default: begin
        state_next = ST_ENTRY_RAMP;
      end
    endcase
  end

  // High voltage only by its command in RUN without a fault, kept from RUN to
  // WARN and back, off in every other state. The non-recoverable flag lives
  // only through one WARN visit.
  always_comb begin
    watched_next = (state_next == ST_RUN) || (state_next == ST_WARN);
    hv_on_next = watched_next && (hv_on_q || (run && !flt_all_event_c && hv_ok));
    fatal_next = (state_next == ST_WARN) &&
        ((warning && fatal_q) || (flt_all_event_c && flt_seq_fatal_c));
  end

  // A segment ends with every state change and with a good kick in RUN.
  always_comb begin
    seq_all_restart_c = (state_next != state_q) || (run && win_seq_good_c);
    step_en = seq_all_restart_c || !timed || presc_all_tick_q;
    if (seq_all_restart_c || !timed) begin
      step_next = '0;
    end else begin
      step_next = step_q + TIME_W'(1);
    end
  end

  always_comb begin
    state_en      = (state_next != state_q);
    state_en_rep  = {NUM_REP{state_en}};
    state_d_rep   = {NUM_REP{state_next}};
    step_en_rep   = {NUM_REP{step_en}};
    step_d_rep    = {NUM_REP{step_next}};
    repeat_en_rep = {NUM_REP{repeat_next != repeat_q}};
    repeat_d_rep  = {NUM_REP{repeat_next}};
    hv_en_rep     = {NUM_REP{hv_on_next != hv_on_q}};
    hv_d_rep      = {NUM_REP{hv_on_next}};
    fatal_en_rep  = {NUM_REP{fatal_next != fatal_q}};
    fatal_d_rep   = {NUM_REP{fatal_next}};
  end

  ns_tmr_reg #(
      .WIDTH      (STATE_W),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE(ST_RUN)
  ) u_state_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (state_en_rep),
      .d_rep   (state_d_rep),
      .q_rep   (state_q_rep),
      .mismatch(state_mismatch)
  );

  ns_tmr_reg #(
      .WIDTH      (TIME_W),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_step_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (step_en_rep),
      .d_rep   (step_d_rep),
      .q_rep   (step_q_rep),
      .mismatch(step_mismatch)
  );

  ns_tmr_reg #(
      .WIDTH      (REPEAT_W),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_repeat_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (repeat_en_rep),
      .d_rep   (repeat_d_rep),
      .q_rep   (repeat_q_rep),
      .mismatch(repeat_mismatch)
  );

  ns_tmr_reg #(
      .WIDTH      (1),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE(1'b0)
  ) u_hv_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (hv_en_rep),
      .d_rep   (hv_d_rep),
      .q_rep   (hv_q_rep),
      .mismatch(hv_mismatch)
  );

  ns_tmr_reg #(
      .WIDTH      (1),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE(1'b0)
  ) u_fatal_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (fatal_en_rep),
      .d_rep   (fatal_d_rep),
      .q_rep   (fatal_q_rep),
      .mismatch(fatal_mismatch)
  );

  // Outputs from flops: the decode of the next state and high-voltage flag
  // is loaded at the edge at which they take effect, so every output edge
  // keeps its cycle and each output is a voted flop with no logic after the
  // voter. No next state is illegal; the default arm is ST_ENTRY_RAMP's.
  seq_out_t               out_q;
  seq_out_t               out_next;
  logic     [NUM_REP-1:0] out_en_rep;
  seq_out_t [NUM_REP-1:0] out_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // one next value serves all replicas, so only voter 0 is read
  seq_out_t [NUM_REP-1:0] out_q_rep;
  logic                   out_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    out_next = SEQ_OUT_RUN;
    case (state_next)
      ST_RUN: begin
        out_next.hv_en = hv_on_next;
      end
      ST_WARN: begin
        out_next.hv_en = hv_on_next;
        out_next.warn  = 1'b1;
      end
      ST_ENTRY_RESET: begin
        out_next.readout_en = 1'b0;
        out_next.ctrl_rst_n = 1'b0;
      end
      ST_SAFE: begin
        out_next.readout_en = 1'b0;
      end
      ST_LATCHED: begin
        out_next.readout_en = 1'b0;
        out_next.ctrl_rst_n = 1'b0;
      end
      default: begin
        // ST_ENTRY_RAMP: high voltage off, readout on, controller released.
      end
    endcase
    out_en_rep = {NUM_REP{out_next != out_q}};
    out_d_rep  = {NUM_REP{out_next}};
  end

  ns_tmr_reg #(
      .WIDTH      ($bits(seq_out_t)),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE(SEQ_OUT_RESET)
  ) u_out_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (out_en_rep),
      .d_rep   (out_d_rep),
      .q_rep   (out_q_rep),
      .mismatch(out_mismatch)
  );

  always_comb begin
    out_q             = out_q_rep[0];
    seq_all_run_q     = run;
    seq_all_warn_q    = warning;
    seq_flt_illegal_q = (state_q > ST_LATCHED);
    seq_state         = state_q;
    repeat_count      = repeat_q;
    hv_en             = out_q.hv_en;
    readout_en        = out_q.readout_en;
    ctrl_rst_n        = out_q.ctrl_rst_n;
    warn              = out_q.warn;
  end

endmodule
