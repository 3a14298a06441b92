// Bound checker for cb_lock: locked in reset, a lock write leaves it clear
// only for KEY on all lanes, and nothing else moves it.
module cb_lock_chk
  import cb_pkg::*;
#(
    parameter int unsigned TMR_CTRL = 1,
    parameter word_t       KEY      = DEFAULT_KEY
) (
    input logic   clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic   apb_lock_wr_a,
    /* verilator lint_off UNUSEDSIGNAL */  // only KEY on all lanes unlocks, so the lane mask is not needed
    input wdata_t apb_all_wdata_a,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   lock_apb_locked_q,
    input logic   lock_mon_upset_q
);

  logic unlock_write;
  logic write_q;
  logic unlock_q;
  logic locked_q;

  always_comb begin
    unlock_write = apb_all_wdata_a.full && (apb_all_wdata_a.data == KEY);
  end

  // Last cycle's values; not reset, since reset spans a clock edge.
  always_ff @(posedge clk) begin
    write_q  <= apb_lock_wr_a;
    unlock_q <= unlock_write;
    locked_q <= lock_apb_locked_q;
  end

  a_reset_locked :
  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |-> lock_apb_locked_q)
  else $error("cb_lock_chk: not locked during reset");

  a_lock_write :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      write_q |-> lock_apb_locked_q == !unlock_q)
  else $error("cb_lock_chk: lock state after a LOCK write is not set unless KEY came on all lanes");

  a_lock_hold :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !write_q |-> lock_apb_locked_q == locked_q)
  else $error("cb_lock_chk: lock state changed without a LOCK write");

  if (TMR_CTRL == 0) begin : gen_single
    a_no_upset :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !lock_mon_upset_q)
    else $error("cb_lock_chk: replica disagreement reported without replicas");
  end

  // Cover points: unlocked by KEY on all lanes, locked by another value or
  // by KEY on fewer lanes, unlocked while already unlocked; a replica upset
  // healed at the next edge, and one while rst_n is low.
  c_unlock :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      apb_lock_wr_a && unlock_write && lock_apb_locked_q);

  c_unlock_again :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      apb_lock_wr_a && unlock_write && !lock_apb_locked_q);

  c_lock_by_value :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      apb_lock_wr_a && apb_all_wdata_a.full && (apb_all_wdata_a.data != KEY));

  c_lock_by_lanes :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      apb_lock_wr_a && !apb_all_wdata_a.full && (apb_all_wdata_a.data == KEY));

  c_relock :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      apb_lock_wr_a && !unlock_write && !lock_apb_locked_q);

  c_upset_healed :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      lock_mon_upset_q ##1 !lock_mon_upset_q);

  c_upset_in_reset :
  cover property (@(posedge clk) disable iff ($time == 0) !rst_n && lock_mon_upset_q);

endmodule

bind cb_lock cb_lock_chk #(
    .TMR_CTRL(TMR_CTRL),
    .KEY     (KEY)
) u_cb_lock_chk (.*);
