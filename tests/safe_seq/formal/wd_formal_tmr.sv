// Formal harness of safe_seq's TMR: two instances with the same inputs, one
// with one replica bit of one TMR register inverted in any cycle (inserted
// by the proof script on upset_sel); every output equal in every cycle.
// Reduced sizes: the parameter defaults below, PRESCALE 3 or 1.
module wd_formal_tmr
  import wd_pkg::*;
#(
    parameter  int unsigned PRESCALE     = 3,
    parameter  int unsigned TIME_W       = 3,
    parameter  int unsigned NUM_FAULT    = 2,
    parameter  int unsigned REPEAT_LIMIT = 2,
    parameter  int unsigned COUNT_W      = 3,
    // Wide enough to number every replica bit of the upset instance.
    parameter  int unsigned UPSET_W      = 7,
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
    input logic                 cause_clr,
    // Selects the replica bit inverted in this cycle; 0 (or a number past
    // the last bit) inverts none. Read by the inserted inverters only.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  UPSET_W-1:0] upset_sel
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned TMR_CTRL = 1;
  localparam int unsigned NUM_REP = 3;
  // The TMR registers, in the order of the specification's table but for the
  // output register, which comes last, and a width that holds any of them.
  localparam int unsigned NUM_REGS = 13;
  localparam int unsigned REG_MAX_W = 24;

  typedef struct packed {
    logic                 hv_en;
    logic                 readout_en;
    logic                 ctrl_rst_n;
    logic                 warn;
    logic [STATE_W-1:0]   seq_state;
    logic [REPEAT_W-1:0]  repeat_count;
    cause_t               first_cause;
    cause_t               last_cause;
    logic [NUM_CAUSE-1:0] cause_seen;
    logic [COUNT_W-1:0]   fault_count;
  } outputs_t;

  outputs_t clean;
  outputs_t upset;

  safe_seq #(
      .PRESCALE    (PRESCALE),
      .TIME_W      (TIME_W),
      .NUM_FAULT   (NUM_FAULT),
      .REPEAT_LIMIT(REPEAT_LIMIT),
      .COUNT_W     (COUNT_W),
      .TMR_CTRL    (TMR_CTRL)
  ) u_clean (
      .clk           (clk),
      .rst_n         (rst_n),
      .kick          (kick),
      .kick_key      (kick_key),
      .win_open_ticks(win_open_ticks),
      .timeout_ticks (timeout_ticks),
      .fault_in      (fault_in),
      .fault_en      (fault_en),
      .fault_fatal   (fault_fatal),
      .safe_req      (safe_req),
      .warn_ticks    (warn_ticks),
      .ramp_ticks    (ramp_ticks),
      .reset_ticks   (reset_ticks),
      .cmd_key       (cmd_key),
      .cmd_exit      (cmd_exit),
      .cmd_hv_on     (cmd_hv_on),
      .cmd_ground    (cmd_ground),
      .cause_clr     (cause_clr),
      .hv_en         (clean.hv_en),
      .readout_en    (clean.readout_en),
      .ctrl_rst_n    (clean.ctrl_rst_n),
      .warn          (clean.warn),
      .seq_state     (clean.seq_state),
      .repeat_count  (clean.repeat_count),
      .first_cause   (clean.first_cause),
      .last_cause    (clean.last_cause),
      .cause_seen    (clean.cause_seen),
      .fault_count   (clean.fault_count)
  );

  safe_seq #(
      .PRESCALE    (PRESCALE),
      .TIME_W      (TIME_W),
      .NUM_FAULT   (NUM_FAULT),
      .REPEAT_LIMIT(REPEAT_LIMIT),
      .COUNT_W     (COUNT_W),
      .TMR_CTRL    (TMR_CTRL)
  ) u_upset (
      .clk           (clk),
      .rst_n         (rst_n),
      .kick          (kick),
      .kick_key      (kick_key),
      .win_open_ticks(win_open_ticks),
      .timeout_ticks (timeout_ticks),
      .fault_in      (fault_in),
      .fault_en      (fault_en),
      .fault_fatal   (fault_fatal),
      .safe_req      (safe_req),
      .warn_ticks    (warn_ticks),
      .ramp_ticks    (ramp_ticks),
      .reset_ticks   (reset_ticks),
      .cmd_key       (cmd_key),
      .cmd_exit      (cmd_exit),
      .cmd_hv_on     (cmd_hv_on),
      .cmd_ground    (cmd_ground),
      .cause_clr     (cause_clr),
      .hv_en         (upset.hv_en),
      .readout_en    (upset.readout_en),
      .ctrl_rst_n    (upset.ctrl_rst_n),
      .warn          (upset.warn),
      .seq_state     (upset.seq_state),
      .repeat_count  (upset.repeat_count),
      .first_cause   (upset.first_cause),
      .last_cause    (upset.last_cause),
      .cause_seen    (upset.cause_seen),
      .fault_count   (upset.fault_count)
  );

  // The replicas of every TMR register of both instances, as the voters see
  // them (after an inserted inversion), zero-extended to one width.
  typedef logic [NUM_REGS-1:0][NUM_REP-1:0][REG_MAX_W-1:0] replicas_t;

  replicas_t clean_rep;
  replicas_t upset_rep;

  // With PRESCALE 1 the prescaler has no register: its entry is zero.
  if (PRESCALE > 1) begin : gen_presc
    always_comb begin
      for (int k = 0; k < int'(NUM_REP); k++) begin
        clean_rep[0][k] = REG_MAX_W'(u_clean.u_prescaler.gen_count.u_presc_tmr.replica_q[k]);
        upset_rep[0][k] = REG_MAX_W'(u_upset.u_prescaler.gen_count.u_presc_tmr.replica_q[k]);
      end
    end
  end else begin : gen_no_presc
    always_comb begin
      clean_rep[0] = '0;
      upset_rep[0] = '0;
    end
  end

  always_comb begin
    for (int k = 0; k < int'(NUM_REP); k++) begin
      clean_rep[1][k]  = REG_MAX_W'(u_clean.u_window.u_ticks_tmr.replica_q[k]);
      clean_rep[2][k]  = REG_MAX_W'(u_clean.u_window.u_key_tmr.replica_q[k]);
      clean_rep[3][k]  = REG_MAX_W'(u_clean.u_seq.u_state_tmr.replica_q[k]);
      clean_rep[4][k]  = REG_MAX_W'(u_clean.u_seq.u_step_tmr.replica_q[k]);
      clean_rep[5][k]  = REG_MAX_W'(u_clean.u_seq.u_repeat_tmr.replica_q[k]);
      clean_rep[6][k]  = REG_MAX_W'(u_clean.u_seq.u_hv_tmr.replica_q[k]);
      clean_rep[7][k]  = REG_MAX_W'(u_clean.u_seq.u_fatal_tmr.replica_q[k]);
      clean_rep[8][k]  = REG_MAX_W'(u_clean.u_cause.u_first_tmr.replica_q[k]);
      clean_rep[9][k]  = REG_MAX_W'(u_clean.u_cause.u_last_tmr.replica_q[k]);
      clean_rep[10][k] = REG_MAX_W'(u_clean.u_cause.u_seen_tmr.replica_q[k]);
      clean_rep[11][k] = REG_MAX_W'(u_clean.u_cause.u_count_tmr.replica_q[k]);
      clean_rep[12][k] = REG_MAX_W'(u_clean.u_seq.u_out_tmr.replica_q[k]);
      upset_rep[1][k]  = REG_MAX_W'(u_upset.u_window.u_ticks_tmr.replica_q[k]);
      upset_rep[2][k]  = REG_MAX_W'(u_upset.u_window.u_key_tmr.replica_q[k]);
      upset_rep[3][k]  = REG_MAX_W'(u_upset.u_seq.u_state_tmr.replica_q[k]);
      upset_rep[4][k]  = REG_MAX_W'(u_upset.u_seq.u_step_tmr.replica_q[k]);
      upset_rep[5][k]  = REG_MAX_W'(u_upset.u_seq.u_repeat_tmr.replica_q[k]);
      upset_rep[6][k]  = REG_MAX_W'(u_upset.u_seq.u_hv_tmr.replica_q[k]);
      upset_rep[7][k]  = REG_MAX_W'(u_upset.u_seq.u_fatal_tmr.replica_q[k]);
      upset_rep[8][k]  = REG_MAX_W'(u_upset.u_cause.u_first_tmr.replica_q[k]);
      upset_rep[9][k]  = REG_MAX_W'(u_upset.u_cause.u_last_tmr.replica_q[k]);
      upset_rep[10][k] = REG_MAX_W'(u_upset.u_cause.u_seen_tmr.replica_q[k]);
      upset_rep[11][k] = REG_MAX_W'(u_upset.u_cause.u_count_tmr.replica_q[k]);
      upset_rep[12][k] = REG_MAX_W'(u_upset.u_seq.u_out_tmr.replica_q[k]);
    end
  end

  // Reset in the first cycle, so that both instances start alike.
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  u_reset_first :
  assume property (@(posedge clk) !first_cycle_q || !rst_n);

  // ---------------------------------------------------------------------------
  // One replica upset changes no output: every output equal in every cycle.
  // ---------------------------------------------------------------------------
  a_tmr_outputs_equal :
  assert property (@(posedge clk) upset == clean);

  // ---------------------------------------------------------------------------
  // Induction helpers: the clean replicas agree, and the upset instance
  // differs from the clean one in at most one replica of each register.
  // ---------------------------------------------------------------------------
  logic        clean_agree;
  logic        one_replica_off;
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
  end

  h_clean_agree :
  assert property (@(posedge clk) clean_agree);

  h_one_replica_off :
  assert property (@(posedge clk) one_replica_off);

endmodule
