// Bound checker for cb_upset_mon: sticky bits set by disagreements and
// cleared only by written ones, the saturating counter's steps, the
// interrupt one cycle after enable and sticky bits, and the enable's writes.
module cb_mon_chk
  import cb_pkg::*;
#(
    parameter int unsigned NUM_REGS = 16,
    parameter int unsigned COUNT_W  = 16,
    parameter int unsigned TMR_CTRL = 1
) (
    input logic                   clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic    [NUM_REGS-1:0] regs_mon_upset_q,
    input logic                   lock_mon_upset_q,
    input logic                   irq_en_upset_q,
    input mon_wr_t                apb_mon_wr_a,
    /* verilator lint_off UNUSEDSIGNAL */  // the all-lanes flag concerns only the lock
    input wdata_t                 apb_all_wdata_a,
    /* verilator lint_on UNUSEDSIGNAL */
    input mon_rd_t                mon_apb_rd_q,
    input logic                   upset_irq
);

  localparam int unsigned NUM_STICKY = NUM_REGS + NUM_CTL_BITS;
  localparam longint unsigned COUNT_MAX = (longint'(1) << COUNT_W) - 1;

  /* verilator lint_off UNUSEDSIGNAL */  // bits above the sticky bits of a register clear nothing
  word_t                            written_ones;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [NUM_STICKY-1:0] set;
  logic            [NUM_STICKY-1:0] clear;
  logic            [NUM_STICKY-1:0] sticky;
  longint unsigned                  count;
  longint unsigned                  count_next;
  logic                             irq_en_write;
  logic            [NUM_STICKY-1:0] set_q;
  logic            [NUM_STICKY-1:0] clear_q;
  logic            [NUM_STICKY-1:0] sticky_q;
  longint unsigned                  count_next_q;
  logic                             irq_expect_q;
  logic                             irq_en_q;
  logic                             irq_en_write_q;
  logic                             irq_en_data_q;
  logic                             running_q;

  // Sticky vector in the checker's order: CFG registers, then UPSET_CTL.
  always_comb begin
    written_ones = apb_all_wdata_a.data & apb_all_wdata_a.bit_en;
    set = {irq_en_upset_q, lock_mon_upset_q, regs_mon_upset_q};
    clear = '0;
    if (apb_mon_wr_a.upset_cfg) begin
      clear[NUM_REGS-1:0] = written_ones[NUM_REGS-1:0];
    end
    if (apb_mon_wr_a.upset_ctl) begin
      clear[NUM_STICKY-1:NUM_REGS] = written_ones[NUM_CTL_BITS-1:0];
    end
    sticky = {mon_apb_rd_q.upset_ctl, mon_apb_rd_q.upset_cfg[NUM_REGS-1:0]};
    count = longint'(mon_apb_rd_q.upset_count);
    count_next = apb_mon_wr_a.upset_count ? 0 : count;
    if (set != '0 && count_next < COUNT_MAX) begin
      count_next = count_next + 1;
    end
    irq_en_write = apb_mon_wr_a.irq_en && apb_all_wdata_a.bit_en[STATE_BIT];
  end

  // Last cycle's values; not reset, since reset spans a clock edge.
  always_ff @(posedge clk) begin
    set_q          <= set;
    clear_q        <= clear;
    sticky_q       <= sticky;
    count_next_q   <= count_next;
    irq_expect_q   <= mon_apb_rd_q.irq_en && (sticky != '0);
    irq_en_q       <= mon_apb_rd_q.irq_en;
    irq_en_write_q <= irq_en_write;
    irq_en_data_q  <= apb_all_wdata_a.data[STATE_BIT];
    running_q      <= rst_n;
  end

  a_reset_clear :
  assert property (@(posedge clk) disable iff ($time == 0)
      !rst_n |-> mon_apb_rd_q == '0 && !upset_irq)
  else $error("cb_mon_chk: monitor state or interrupt not zero during reset");

  a_unused_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (longint'(mon_apb_rd_q.upset_cfg) >> NUM_REGS) == 0 && count <= COUNT_MAX)
  else $error("cb_mon_chk: sticky bit above NUM_REGS or counter bit above COUNT_W set");

  // The last cycle's values count only if that cycle was out of reset: in
  // reset the monitor's flops ignore every disagreement.
  a_sticky_set :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      running_q |-> (set_q & ~sticky) == '0)
  else $error("cb_mon_chk: a disagreement did not set its sticky bit");

  a_sticky_rise :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (sticky & ~sticky_q & ~set_q) == '0)
  else $error("cb_mon_chk: a sticky bit rose without a disagreement");

  a_sticky_fall :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (~sticky & sticky_q & ~clear_q) == '0)
  else $error("cb_mon_chk: a sticky bit fell without a write of 1 to it");

  a_sticky_clear :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (sticky & clear_q & ~set_q) == '0)
  else $error("cb_mon_chk: a sticky bit written with 1 stayed set without a disagreement");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      running_q |-> count == count_next_q)
  else $error("cb_mon_chk: upset counter did not clear, step by one, saturate or hold");

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) upset_irq == irq_expect_q)
  else $error("cb_mon_chk: upset_irq is not enable AND any sticky bit of the cycle before");

  a_irq_en_write :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      irq_en_write_q |-> mon_apb_rd_q.irq_en == irq_en_data_q)
  else $error("cb_mon_chk: IRQ_EN did not take the written bit");

  a_irq_en_hold :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !irq_en_write_q |-> mon_apb_rd_q.irq_en == irq_en_q)
  else $error("cb_mon_chk: IRQ_EN changed without a write to lane 0");

  if (TMR_CTRL == 0) begin : gen_single
    a_no_upset :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0) set == '0)
    else $error("cb_mon_chk: replica disagreement reported without replicas");
  end

  // Cover points. Sticky bits: set by a disagreement of a CFG register, of
  // the lock and of the interrupt enable; cleared; set and cleared at the
  // same edge. Counter: several registers at one edge, saturation, clears.
  // Interrupt: raised, masked, dropped by a clear and by the enable. The
  // interrupt enable's replica upset healed, and one while rst_n is low.
  logic sticky_any;

  always_comb begin
    sticky_any = sticky != '0;
  end

  c_sticky_cfg_set :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (set[NUM_REGS-1:0] & ~sticky[NUM_REGS-1:0]) != '0);

  c_sticky_lock_set :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      set[NUM_REGS+CTL_LOCK_BIT] && !sticky[NUM_REGS+CTL_LOCK_BIT]);

  c_sticky_irq_en_set :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      set[NUM_REGS+CTL_IRQ_EN_BIT] && !sticky[NUM_REGS+CTL_IRQ_EN_BIT]);

  c_sticky_cleared :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) (clear & sticky & ~set) != '0);

  c_sticky_set_wins :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) (clear & set) != '0);

  c_count_several_at_once :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) !$onehot0(set));

  c_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (set != '0) && (count == COUNT_MAX) && !apb_mon_wr_a.upset_count);

  c_count_cleared :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      apb_mon_wr_a.upset_count && (count != 0) && (set == '0));

  c_count_cleared_with_upset :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      apb_mon_wr_a.upset_count && (set != '0));

  c_irq_raised :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) !upset_irq ##1 upset_irq);

  c_irq_masked :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      sticky_any && !mon_apb_rd_q.irq_en && !upset_irq);

  c_irq_dropped_by_clear :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      upset_irq && mon_apb_rd_q.irq_en && !sticky_any);

  c_irq_dropped_by_enable :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      upset_irq && !mon_apb_rd_q.irq_en && sticky_any);

  c_irq_en_upset_healed :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      irq_en_upset_q ##1 !irq_en_upset_q);

  c_irq_en_upset_in_reset :
  cover property (@(posedge clk) disable iff ($time == 0) !rst_n && irq_en_upset_q);

  // Upsets in the monitor's unprotected flops: a sticky bit that rises or
  // falls alone, a counter off its step, the interrupt flop off its rule.
  // Each trips an assertion at the next rising edge, so they are covered at
  // the falling edge.
  c_sticky_upset_set :
  cover property (@(negedge clk) disable iff (!rst_n || $time == 0)
      (sticky & ~sticky_q & ~set_q) != '0);

  c_sticky_upset_cleared :
  cover property (@(negedge clk) disable iff (!rst_n || $time == 0)
      (~sticky & sticky_q & ~clear_q) != '0);

  c_count_upset :
  cover property (@(negedge clk) disable iff (!rst_n || $time == 0) count != count_next_q);

  c_irq_upset :
  cover property (@(negedge clk) disable iff (!rst_n || $time == 0) upset_irq != irq_expect_q);

endmodule

bind cb_upset_mon cb_mon_chk #(
    .NUM_REGS(NUM_REGS),
    .COUNT_W (COUNT_W),
    .TMR_CTRL(TMR_CTRL)
) u_cb_mon_chk (.*);
