// Windowed watchdog of safe_seq: ticks since the RUN segment's start and the
// expected key (KEY_A, then alternating with KEY_B), both in ns_tmr_reg;
// classifies each kick as good, early or wrongly keyed, and times out.
module wd_window
  import wd_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter int unsigned TIME_W   = 16,
    parameter key_t        KEY_A    = DEFAULT_KEY_A,
    parameter key_t        KEY_B    = DEFAULT_KEY_B,
    parameter int unsigned TMR_CTRL = 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   kick,
    input  key_t                   kick_key,
    input  logic      [TIME_W-1:0] win_open_ticks,
    input  logic      [TIME_W-1:0] timeout_ticks,
    input  logic                   presc_all_tick_q,
    input  logic                   seq_all_restart_c,
    input  logic                   seq_all_run_q,
    input  logic                   seq_all_warn_q,
    output wd_cause_t              win_flt_cause_c,
    output logic                   win_seq_good_c
);

  localparam int unsigned NUM_REP = num_replicas(TMR_CTRL);

  if (TIME_W < 1 || TIME_W > MAX_TIME_W) begin : gen_time_w_check
    $fatal(1, "wd_window: TIME_W must be 1 to %0d", MAX_TIME_W);
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "wd_window: TMR_CTRL must be 0 or 1");
  end
  if (KEY_A == KEY_B) begin : gen_key_check
    $fatal(1, "wd_window: KEY_A and KEY_B must differ");
  end

  logic [ TIME_W-1:0]             ticks_q;
  logic [ TIME_W-1:0]             ticks_next;
  logic                           ticks_en;
  logic                           key_sel_q;
  logic                           key_sel_next;
  logic                           key_sel_en;
  key_t                           expected_key;
  logic                           key_ok;
  logic                           timeout;
  logic                           window_open;
  logic                           good;

  logic [NUM_REP-1:0]             ticks_en_rep;
  logic [NUM_REP-1:0][TIME_W-1:0] ticks_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // one next value serves all replicas, so only voter 0 is read
  logic [NUM_REP-1:0][TIME_W-1:0] ticks_q_rep;
  logic                           ticks_mismatch;
  logic [NUM_REP-1:0]             key_q_rep;
  logic                           key_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_REP-1:0]             key_en_rep;
  logic [NUM_REP-1:0]             key_d_rep;

  // Kick classification. The timeout cycle ignores a kick; a wrong key is a
  // fault wherever the kick falls; only the expected key can be early. In
  // WARN no window and no timeout exist: the expected key is a good kick.
  always_comb begin
    ticks_q = ticks_q_rep[0];
    key_sel_q = key_q_rep[0];
    expected_key = (key_sel_q == KEY_SEL_A) ? KEY_A : KEY_B;
    key_ok = (kick_key == expected_key);
    timeout = seq_all_run_q && (ticks_q >= timeout_ticks);
    window_open = (ticks_q >= win_open_ticks);
    good = kick && key_ok && ((seq_all_run_q && !timeout && window_open) || seq_all_warn_q);
    win_flt_cause_c.timeout = timeout;
    win_flt_cause_c.wrong_key = kick && !key_ok && !timeout && (seq_all_run_q || seq_all_warn_q);
    win_flt_cause_c.early = kick && key_ok && !timeout && !window_open && seq_all_run_q;
    win_seq_good_c = good;
  end

  // Ticks count only in RUN and restart with every segment; reaching the
  // timeout ends the RUN segment, so the count never wraps.
  always_comb begin
    ticks_en = seq_all_restart_c || !seq_all_run_q || presc_all_tick_q;
    if (seq_all_restart_c || !seq_all_run_q) begin
      ticks_next = '0;
    end else begin
      ticks_next = ticks_q + TIME_W'(1);
    end
    ticks_en_rep = {NUM_REP{ticks_en}};
    ticks_d_rep  = {NUM_REP{ticks_next}};
  end

  ns_tmr_reg #(
      .WIDTH      (TIME_W),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_ticks_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (ticks_en_rep),
      .d_rep   (ticks_d_rep),
      .q_rep   (ticks_q_rep),
      .mismatch(ticks_mismatch)
  );

  // The key alternates at every good kick and is KEY_A again in every state
  // but RUN and WARN, so the first kick after a safe exit expects KEY_A.
  always_comb begin
    key_sel_en = good || !(seq_all_run_q || seq_all_warn_q);
    if (seq_all_run_q || seq_all_warn_q) begin
      key_sel_next = ~key_sel_q;
    end else begin
      key_sel_next = KEY_SEL_A;
    end
    key_en_rep = {NUM_REP{key_sel_en}};
    key_d_rep  = {NUM_REP{key_sel_next}};
  end

  ns_tmr_reg #(
      .WIDTH      (1),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE(KEY_SEL_A)
  ) u_key_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (key_en_rep),
      .d_rep   (key_d_rep),
      .q_rep   (key_q_rep),
      .mismatch(key_mismatch)
  );

endmodule
