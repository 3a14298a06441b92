// Bound checker for cb_cfg_regs: one register written at a time, a write
// merges under mask and byte lanes, values hold without a write, read-only
// bits keep their reset value, reset values in reset.
module cb_regs_chk
  import cb_pkg::*;
#(
    parameter int unsigned                NUM_REGS       = 16,
    parameter int unsigned                TMR_CTRL       = 1,
    parameter word_t       [NUM_REGS-1:0] RESET_VALUES   = DEFAULT_RESET_VALUES  [NUM_REGS-1:0],
    parameter word_t       [NUM_REGS-1:0] WRITABLE_MASKS = DEFAULT_WRITABLE_MASKS[NUM_REGS-1:0]
) (
    input logic                  clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic   [NUM_REGS-1:0] apb_regs_wr_a,
    /* verilator lint_off UNUSEDSIGNAL */  // the all-lanes flag concerns only the lock
    input wdata_t                apb_all_wdata_a,
    /* verilator lint_on UNUSEDSIGNAL */
    input word_t  [NUM_REGS-1:0] regs_all_value_q,
    input logic   [NUM_REGS-1:0] regs_mon_upset_q
);

  word_t [NUM_REGS-1:0] merged;
  word_t [NUM_REGS-1:0] merged_q;
  word_t [NUM_REGS-1:0] value_q;
  logic  [NUM_REGS-1:0] write_q;

  always_comb begin
    for (int n = 0; n < int'(NUM_REGS); n++) begin
      merged[n] = regs_all_value_q[n];
      for (int b = 0; b < int'(DATA_W); b++) begin
        if (WRITABLE_MASKS[n][b] && apb_all_wdata_a.bit_en[b]) begin
          merged[n][b] = apb_all_wdata_a.data[b];
        end
      end
    end
  end

  // Last cycle's values; not reset, since reset spans a clock edge.
  always_ff @(posedge clk) begin
    merged_q <= merged;
    value_q  <= regs_all_value_q;
    write_q  <= apb_regs_wr_a;
  end

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $onehot0(apb_regs_wr_a))
  else $error("cb_regs_chk: more than one configuration register written in a cycle");

  for (genvar n = 0; n < int'(NUM_REGS); n++) begin : gen_reg
    a_write_merge :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        write_q[n] |-> regs_all_value_q[n] == merged_q[n])
    else $error("cb_regs_chk: CFG[%0d] after a write is not the merged value", n);

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        !write_q[n] |-> regs_all_value_q[n] == value_q[n])
    else $error("cb_regs_chk: CFG[%0d] changed without a write", n);

    a_read_only_bits :
    assert property (@(posedge clk) disable iff ($time == 0)
        (regs_all_value_q[n] & ~WRITABLE_MASKS[n]) == (RESET_VALUES[n] & ~WRITABLE_MASKS[n]))
    else $error("cb_regs_chk: a read-only bit of CFG[%0d] left its reset value", n);

    a_reset_value :
    assert property (@(posedge clk) disable iff ($time == 0)
        !rst_n |-> regs_all_value_q[n] == RESET_VALUES[n])
    else $error("cb_regs_chk: CFG[%0d] not at its reset value during reset", n);
  end

  if (TMR_CTRL == 0) begin : gen_single
    a_no_upset :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0) regs_mon_upset_q == '0)
    else $error("cb_regs_chk: replica disagreement reported without replicas");
  end

  // Cover points: writes in part of the lanes, writes that try to change
  // read-only bits, writes to a register with no writable bit; a replica
  // upset healed by voter refresh at the next edge, one in the cycle of a
  // write to its register, and one while rst_n is low; two replicas of one
  // register upset in the same cycle, which changes the voted value without
  // a write (a_hold fails at the next rising edge, so it is covered at the
  // falling edge).
  logic [NUM_REGS-1:0] reg_constant;
  logic [NUM_REGS-1:0] read_only_write;

  always_comb begin
    for (int n = 0; n < int'(NUM_REGS); n++) begin
      reg_constant[n] = WRITABLE_MASKS[n] == '0;
      read_only_write[n] = apb_regs_wr_a[n]
          && ((apb_all_wdata_a.data & apb_all_wdata_a.bit_en & ~WRITABLE_MASKS[n])
              != (RESET_VALUES[n] & apb_all_wdata_a.bit_en & ~WRITABLE_MASKS[n]));
    end
  end

  c_write_some_lanes :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (apb_regs_wr_a != '0) && (apb_all_wdata_a.bit_en != '1));

  c_write_read_only_bits :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) read_only_write != '0);

  c_write_constant_reg :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (apb_regs_wr_a & reg_constant) != '0);

  c_upset_healed :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (regs_mon_upset_q != '0) ##1 (regs_mon_upset_q == '0));

  c_upset_in_write :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (regs_mon_upset_q & apb_regs_wr_a) != '0);

  c_upset_in_reset :
  cover property (@(posedge clk) disable iff ($time == 0) !rst_n && (regs_mon_upset_q != '0));

  for (genvar n = 0; n < int'(NUM_REGS); n++) begin : gen_reg_cover
    c_two_replicas_same_cycle :
    cover property (@(negedge clk) disable iff (!rst_n || $time == 0)
        !write_q[n] && regs_mon_upset_q[n] && (regs_all_value_q[n] != value_q[n]));
  end

endmodule

bind cb_cfg_regs cb_regs_chk #(
    .NUM_REGS      (NUM_REGS),
    .TMR_CTRL      (TMR_CTRL),
    .RESET_VALUES  (RESET_VALUES),
    .WRITABLE_MASKS(WRITABLE_MASKS)
) u_cb_regs_chk (.*);
