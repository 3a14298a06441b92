// safe_seq top level: windowed watchdog and safe-mode sequencer for the
// readout controller, every control register in TMR with voter refresh.
// Wiring and parameter checks only.
module safe_seq
  import wd_pkg::*;
#(
    parameter  int unsigned PRESCALE     = 50000,
    parameter  int unsigned TIME_W       = 16,
    parameter  int unsigned NUM_FAULT    = 8,
    parameter  int unsigned REPEAT_LIMIT = 3,
    parameter  int unsigned COUNT_W      = 8,
    parameter  int unsigned TMR_CTRL     = 1,
    parameter  key_t        KEY_A        = DEFAULT_KEY_A,
    parameter  key_t        KEY_B        = DEFAULT_KEY_B,
    parameter  key_t        EXIT_KEY     = DEFAULT_EXIT_KEY,
    parameter  key_t        HV_KEY       = DEFAULT_HV_KEY,
    parameter  key_t        GROUND_KEY   = DEFAULT_GROUND_KEY,
    localparam int unsigned REPEAT_W     = repeat_width(REPEAT_LIMIT),
    localparam int unsigned NUM_CAUSE    = num_causes(NUM_FAULT)
) (
    input  logic                   clk,
    /* verilator lint_off SYNCASYNCNET */  // bound checkers sample rst_n to disable assertions
    input  logic                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   kick,
    input  key_t                   kick_key,
    input  logic   [   TIME_W-1:0] win_open_ticks,
    input  logic   [   TIME_W-1:0] timeout_ticks,
    input  logic   [NUM_FAULT-1:0] fault_in,
    input  logic   [NUM_FAULT-1:0] fault_en,
    input  logic   [NUM_FAULT-1:0] fault_fatal,
    input  logic                   safe_req,
    input  logic   [   TIME_W-1:0] warn_ticks,
    input  logic   [   TIME_W-1:0] ramp_ticks,
    input  logic   [   TIME_W-1:0] reset_ticks,
    input  key_t                   cmd_key,
    input  logic                   cmd_exit,
    input  logic                   cmd_hv_on,
    input  logic                   cmd_ground,
    input  logic                   cause_clr,
    output logic                   hv_en,
    output logic                   readout_en,
    output logic                   ctrl_rst_n,
    output logic                   warn,
    output logic   [  STATE_W-1:0] seq_state,
    output logic   [ REPEAT_W-1:0] repeat_count,
    output cause_t                 first_cause,
    output cause_t                 last_cause,
    output logic   [NUM_CAUSE-1:0] cause_seen,
    output logic   [  COUNT_W-1:0] fault_count
);

  localparam key_t [4:0] KEYS = {KEY_A, KEY_B, EXIT_KEY, HV_KEY, GROUND_KEY};

  if (PRESCALE < 1 || PRESCALE > MAX_PRESCALE) begin : gen_prescale_check
    $fatal(1, "safe_seq: PRESCALE must be 1 to %0d", MAX_PRESCALE);
  end
  if (TIME_W < 1 || TIME_W > MAX_TIME_W) begin : gen_time_w_check
    $fatal(1, "safe_seq: TIME_W must be 1 to %0d", MAX_TIME_W);
  end
  if (NUM_FAULT < 1 || NUM_FAULT > MAX_FAULT) begin : gen_num_fault_check
    $fatal(1, "safe_seq: NUM_FAULT must be 1 to %0d", MAX_FAULT);
  end
  if (REPEAT_LIMIT < 1 || REPEAT_LIMIT > MAX_REPEAT_LIMIT) begin : gen_repeat_check
    $fatal(1, "safe_seq: REPEAT_LIMIT must be 1 to %0d", MAX_REPEAT_LIMIT);
  end
  if (COUNT_W < 1 || COUNT_W > MAX_COUNT_W) begin : gen_count_w_check
    $fatal(1, "safe_seq: COUNT_W must be 1 to %0d", MAX_COUNT_W);
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "safe_seq: TMR_CTRL must be 0 or 1");
  end
  // A bus stuck at either level must never be a good key, and no key may
  // serve two purposes.
  for (genvar i = 0; i < 5; i++) begin : gen_key_check
    if (KEYS[i] == '0 || KEYS[i] == '1) begin : gen_stuck_check
      $fatal(1, "safe_seq: no key may be all zeros or all ones");
    end
    for (genvar j = i + 1; j < 5; j++) begin : gen_pair_check
      if (KEYS[i] == KEYS[j]) begin : gen_distinct_check
        $fatal(1, "safe_seq: the five keys must be pairwise distinct");
      end
    end
  end

  logic                      presc_all_tick_q;
  logic                      seq_all_restart_c;
  logic                      seq_all_run_q;
  logic                      seq_all_warn_q;
  logic                      seq_flt_illegal_q;
  wd_cause_t                 win_flt_cause_c;
  logic                      win_seq_good_c;
  logic                      flt_all_event_c;
  logic                      flt_seq_fatal_c;
  cause_t                    flt_cause_code_c;
  logic      [NUM_CAUSE-1:0] flt_cause_set_c;

  wd_prescaler #(
      .PRESCALE(PRESCALE),
      .TMR_CTRL(TMR_CTRL)
  ) u_prescaler (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_all_restart_c(seq_all_restart_c),
      .presc_all_tick_q (presc_all_tick_q)
  );

  wd_window #(
      .TIME_W  (TIME_W),
      .KEY_A   (KEY_A),
      .KEY_B   (KEY_B),
      .TMR_CTRL(TMR_CTRL)
  ) u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .kick             (kick),
      .kick_key         (kick_key),
      .win_open_ticks   (win_open_ticks),
      .timeout_ticks    (timeout_ticks),
      .presc_all_tick_q (presc_all_tick_q),
      .seq_all_restart_c(seq_all_restart_c),
      .seq_all_run_q    (seq_all_run_q),
      .seq_all_warn_q   (seq_all_warn_q),
      .win_flt_cause_c  (win_flt_cause_c),
      .win_seq_good_c   (win_seq_good_c)
  );

  wd_fault_in #(
      .NUM_FAULT(NUM_FAULT)
  ) u_fault_in (
      .fault_in         (fault_in),
      .fault_en         (fault_en),
      .fault_fatal      (fault_fatal),
      .safe_req         (safe_req),
      .win_flt_cause_c  (win_flt_cause_c),
      .seq_all_run_q    (seq_all_run_q),
      .seq_all_warn_q   (seq_all_warn_q),
      .seq_flt_illegal_q(seq_flt_illegal_q),
      .flt_all_event_c  (flt_all_event_c),
      .flt_seq_fatal_c  (flt_seq_fatal_c),
      .flt_cause_code_c (flt_cause_code_c),
      .flt_cause_set_c  (flt_cause_set_c)
  );

  wd_seq #(
      .TIME_W      (TIME_W),
      .REPEAT_LIMIT(REPEAT_LIMIT),
      .EXIT_KEY    (EXIT_KEY),
      .HV_KEY      (HV_KEY),
      .GROUND_KEY  (GROUND_KEY),
      .TMR_CTRL    (TMR_CTRL)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .warn_ticks       (warn_ticks),
      .ramp_ticks       (ramp_ticks),
      .reset_ticks      (reset_ticks),
      .cmd_key          (cmd_key),
      .cmd_exit         (cmd_exit),
      .cmd_hv_on        (cmd_hv_on),
      .cmd_ground       (cmd_ground),
      .presc_all_tick_q (presc_all_tick_q),
      .win_seq_good_c   (win_seq_good_c),
      .flt_all_event_c  (flt_all_event_c),
      .flt_seq_fatal_c  (flt_seq_fatal_c),
      .seq_all_restart_c(seq_all_restart_c),
      .seq_all_run_q    (seq_all_run_q),
      .seq_all_warn_q   (seq_all_warn_q),
      .seq_flt_illegal_q(seq_flt_illegal_q),
      .hv_en            (hv_en),
      .readout_en       (readout_en),
      .ctrl_rst_n       (ctrl_rst_n),
      .warn             (warn),
      .seq_state        (seq_state),
      .repeat_count     (repeat_count)
  );

  wd_cause #(
      .NUM_FAULT(NUM_FAULT),
      .COUNT_W  (COUNT_W),
      .TMR_CTRL (TMR_CTRL)
  ) u_cause (
      .clk             (clk),
      .rst_n           (rst_n),
      .cause_clr       (cause_clr),
      .flt_all_event_c (flt_all_event_c),
      .flt_cause_code_c(flt_cause_code_c),
      .flt_cause_set_c (flt_cause_set_c),
      .first_cause     (first_cause),
      .last_cause      (last_cause),
      .cause_seen      (cause_seen),
      .fault_count     (fault_count)
  );

endmodule
