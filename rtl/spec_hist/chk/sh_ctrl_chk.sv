// Bound checker for spec_hist's bank control and TMR: the clear after reset
// bin by bin, one swap per period_end or pending swap and only in ACCUM, the
// drain, the readout until its last word, the held swap and its late flag,
// the period number, tmr_err one cycle after a replica disagreement, and one
// replica upset masked by every voter.
module sh_ctrl_chk
  import sh_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter  int unsigned NUM_BINS    = 1024,
    parameter  int unsigned BIN_COUNT_W = 24,
    parameter  int unsigned TMR_CTRL    = 1,
    localparam int unsigned NUM_REP     = num_replicas(TMR_CTRL),
    localparam int unsigned BIN_W       = bin_width(NUM_BINS),
    localparam int unsigned IDX_W       = index_width(NUM_BINS),
    localparam int unsigned CTRL_W      = 3 + 3 + BIN_W + PERIOD_W,
    // ro_state_t: the issue index, then valid and index of R, X and Y, then
    // the FIFO pointers.
    localparam int unsigned RO_W        = 4 * IDX_W + 3 + 2 * RO_FIFO_PTR_W
) (
    input logic                                                                    clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                                                                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                                                    period_end,
    input logic                                                                    swap_pending,
    input logic                                                                    acc_bank,
    input logic                                                                    tmr_err,
    input logic                                                                    ctrl_cnt_swap_a,
    input logic                                                                    ctrl_cnt_live_q,
    input logic                                                                    ctrl_cnt_hold_q,
    input logic                                                                    ctrl_ro_active_q,
    input logic                                                                    ctrl_ro_bank_q,
    input logic                                         [PERIOD_W-1:0]             ctrl_ro_period_q,
    input logic                                                                    ctrl_ro_late_q,
    input sh_types#(NUM_BINS, BIN_COUNT_W)::clear_cmd_t                            ctrl_mem_clear_q,
    input logic                                                                    ro_ctrl_done_x,
    // The replicas and voter outputs of the two TMR registers.
    input logic                                         [ NUM_REP-1:0][CTRL_W-1:0] ctrl_replica_q,
    input logic                                         [ NUM_REP-1:0][CTRL_W-1:0] ctrl_voted_q,
    input logic                                         [ NUM_REP-1:0][  RO_W-1:0] ro_replica_q,
    input logic                                         [ NUM_REP-1:0][  RO_W-1:0] ro_voted_q
);

  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned CLEAR_W = $clog2(NUM_BINS + 1);
  // The middle replica (the only one without TMR).
  localparam int unsigned MID = NUM_REP / 2;

  logic                restart;
  logic                in_accum;
  logic                due;
  logic                ctrl_mismatch;
  logic                ro_mismatch;
  logic                hold_q;
  logic                first_q;
  logic                mismatch_q;
  logic [ DRAIN_W-1:0] drain_left_q;
  logic [PERIOD_W-1:0] period_q;
  logic                late_q;
  logic [ CLEAR_W-1:0] clear_next_q;
  logic                ctrl_single_upset;
  logic                ro_single_upset;
  logic [  CTRL_W-1:0] ctrl_majority;
  logic [    RO_W-1:0] ro_majority;

  always_comb begin
    // INIT (the one hold cycle without a clear write) other than cycle 0:
    // entered from an illegal state or pointer, every field at reset again.
    restart  = ctrl_cnt_hold_q && !ctrl_mem_clear_q.en && !first_q;
    in_accum = ctrl_cnt_live_q && !ctrl_ro_active_q && (drain_left_q == '0);
    due      = in_accum && (period_end || swap_pending);
    if (NUM_REP == 3) begin
      ctrl_mismatch = (ctrl_replica_q[0] != ctrl_replica_q[MID]) ||
          (ctrl_replica_q[MID] != ctrl_replica_q[NUM_REP-1]);
      ro_mismatch = (ro_replica_q[0] != ro_replica_q[MID]) ||
          (ro_replica_q[MID] != ro_replica_q[NUM_REP-1]);
      ctrl_majority = (ctrl_replica_q[0] & ctrl_replica_q[MID]) |
          (ctrl_replica_q[MID] & ctrl_replica_q[NUM_REP-1]) |
          (ctrl_replica_q[0] & ctrl_replica_q[NUM_REP-1]);
      ro_majority = (ro_replica_q[0] & ro_replica_q[MID]) |
          (ro_replica_q[MID] & ro_replica_q[NUM_REP-1]) |
          (ro_replica_q[0] & ro_replica_q[NUM_REP-1]);
      // Exactly one replica differs from two that agree.
      ctrl_single_upset = ctrl_mismatch && ((ctrl_replica_q[0] == ctrl_replica_q[MID]) ||
          (ctrl_replica_q[MID] == ctrl_replica_q[NUM_REP-1]) ||
          (ctrl_replica_q[0] == ctrl_replica_q[NUM_REP-1]));
      ro_single_upset = ro_mismatch && ((ro_replica_q[0] == ro_replica_q[MID]) ||
          (ro_replica_q[MID] == ro_replica_q[NUM_REP-1]) ||
          (ro_replica_q[0] == ro_replica_q[NUM_REP-1]));
    end else begin
      ctrl_mismatch     = 1'b0;
      ro_mismatch       = 1'b0;
      ctrl_majority     = ctrl_replica_q[0];
      ro_majority       = ro_replica_q[0];
      ctrl_single_upset = 1'b0;
      ro_single_upset   = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q       <= 1'b1;
      first_q      <= 1'b1;
      mismatch_q   <= 1'b0;
      drain_left_q <= '0;
      period_q     <= '0;
      late_q       <= 1'b0;
      clear_next_q <= '0;
    end else begin
      hold_q     <= ctrl_cnt_hold_q;
      first_q    <= 1'b0;
      mismatch_q <= ctrl_mismatch || ro_mismatch;
      if (restart) begin
        drain_left_q <= '0;
        period_q     <= '0;
        late_q       <= 1'b0;
        clear_next_q <= '0;
      end else begin
        if (ctrl_cnt_swap_a) begin
          drain_left_q <= DRAIN_W'(DRAIN_CYCLES);
          period_q     <= period_q + 1'b1;
          late_q       <= swap_pending;
        end else if (drain_left_q != '0) begin
          drain_left_q <= drain_left_q - 1'b1;
        end
        if (ctrl_mem_clear_q.en) begin
          clear_next_q <= clear_next_q + 1'b1;
        end else if (ctrl_cnt_hold_q) begin
          clear_next_q <= '0;
        end
      end
    end
  end

  // Every property ignores time 0: with random initial values the simulator
  // can see a clock edge there before any reset has reached the flops.
  a_clear_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_mem_clear_q.en |-> ctrl_cnt_hold_q && CLEAR_W'(ctrl_mem_clear_q.addr) == clear_next_q)
  else $error("sh_ctrl_chk: the clear does not write bin after bin in INIT and CLEAR");

  a_clear_complete :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_cnt_live_q && hold_q |-> clear_next_q == CLEAR_W'(NUM_BINS))
  else $error("sh_ctrl_chk: ACCUM before every bin of both banks was cleared");

  a_swap_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ctrl_cnt_swap_a |-> due)
  else $error("sh_ctrl_chk: a swap outside ACCUM or without period_end or a pending swap");

  a_swap_when_due :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) due |-> ctrl_cnt_swap_a)
  else $error("sh_ctrl_chk: no swap in ACCUM with period_end or a pending swap");

  a_bank_flips_on_swap :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_cnt_swap_a |=> acc_bank != $past(
      acc_bank
  ) && ctrl_ro_bank_q == $past(
      acc_bank
  ))
  else $error("sh_ctrl_chk: acc_bank did not flip at a swap");

  a_bank_stable :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !ctrl_cnt_swap_a |=> acc_bank == $past(
      acc_bank
  ) || restart)
  else $error("sh_ctrl_chk: acc_bank changed without a swap");

  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      drain_left_q != '0 |-> ctrl_cnt_live_q && !ctrl_ro_active_q && !ctrl_cnt_swap_a)
  else $error("sh_ctrl_chk: DRAIN shorter than DRAIN_CYCLES");

  a_readout_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      drain_left_q == DRAIN_W'(1) |=> ctrl_ro_active_q || restart)
  else $error("sh_ctrl_chk: READOUT does not follow DRAIN_CYCLES cycles after the swap");

  a_readout_until_done :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_ro_active_q |=> ctrl_ro_active_q != $past(
      ro_ctrl_done_x
  ) || restart)
  else $error("sh_ctrl_chk: READOUT not left exactly when its last word is taken");

  a_done_only_in_readout :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ro_ctrl_done_x |-> ctrl_ro_active_q)
  else $error("sh_ctrl_chk: the readout's last word outside READOUT");

  a_pending_set :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      period_end && !ctrl_cnt_swap_a |=> swap_pending || restart)
  else $error("sh_ctrl_chk: period_end outside a swap not held");

  a_pending_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_cnt_swap_a |=> !swap_pending)
  else $error("sh_ctrl_chk: swap_pending still set after its swap");

  a_pending_hold :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !period_end && !ctrl_cnt_swap_a |=> swap_pending == $past(
      swap_pending
  ) || restart)
  else $error("sh_ctrl_chk: swap_pending changed without period_end or a swap");

  a_period_number :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_ro_active_q |-> ctrl_ro_period_q == period_q - 1'b1)
  else $error("sh_ctrl_chk: the period read out is not the number of swaps since reset less one");

  a_late_flag :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_ro_active_q |-> ctrl_ro_late_q == late_q)
  else $error("sh_ctrl_chk: the late flag is not the pending swap of the last swap");

  a_states_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !(ctrl_cnt_hold_q && ctrl_cnt_live_q) && (!ctrl_ro_active_q || ctrl_cnt_live_q))
  else $error("sh_ctrl_chk: hold and live states at once");

  a_tmr_err :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) tmr_err == mismatch_q)
  else $error("sh_ctrl_chk: tmr_err is not high exactly in the cycle after a disagreement");

  // One replica upset changes no output: every voter gives the two agreeing
  // replicas' value, which is what every output is computed from.
  a_one_replica_upset_masked :
  assert property (@(posedge clk) disable iff ($time == 0)
      (!ctrl_single_upset || (ctrl_voted_q[0] == ctrl_majority &&
      ctrl_voted_q[NUM_REP-1] == ctrl_majority && ctrl_voted_q[MID] == ctrl_majority)) &&
      (!ro_single_upset || (ro_voted_q[0] == ro_majority &&
      ro_voted_q[NUM_REP-1] == ro_majority && ro_voted_q[MID] == ro_majority)))
  else $error("sh_ctrl_chk: a single replica upset reached a voter's output");

  // Cover points: the held swap in every state that holds it, a strobe
  // absorbed while pending, a strobe in the readout's last cycle, the late
  // swap, and replica upsets of both registers in each state. Illegal states
  // and a wrapping period number (forced with TMR_CTRL = 0) run without
  // checkers.
  c_held_in_clear :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) period_end && ctrl_cnt_hold_q);

  c_held_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      period_end && drain_left_q != '0);

  c_held_in_readout :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) period_end && ctrl_ro_active_q);

  c_held_in_last_readout_cycle :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) period_end && ro_ctrl_done_x);

  c_strobe_absorbed :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      period_end && swap_pending && !ctrl_cnt_swap_a);

  c_late_swap :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_cnt_swap_a && swap_pending);

  c_late_readout :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_ro_active_q && ctrl_ro_late_q);

  c_ctrl_upset_in_clear :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_mismatch && ctrl_cnt_hold_q);

  c_ctrl_upset_in_accum :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) ctrl_mismatch && in_accum);

  c_ctrl_upset_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_mismatch && drain_left_q != '0);

  c_ctrl_upset_in_readout :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ctrl_mismatch && ctrl_ro_active_q);

  c_ro_upset_in_readout :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      ro_mismatch && ctrl_ro_active_q);

endmodule

bind spec_hist sh_ctrl_chk #(
    .NUM_BINS   (NUM_BINS),
    .BIN_COUNT_W(BIN_COUNT_W),
    .TMR_CTRL   (TMR_CTRL)
) u_sh_ctrl_chk (
    .*,
    .ctrl_replica_q(u_bank_ctrl.u_ctrl_tmr.replica_q),
    .ctrl_voted_q  (u_bank_ctrl.u_ctrl_tmr.q_rep),
    .ro_replica_q  (u_readout.u_ro_tmr.replica_q),
    .ro_voted_q    (u_readout.u_ro_tmr.q_rep)
);
