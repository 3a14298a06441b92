// Formal harness of cfg_bank's TMR: two instances with the same inputs, one
// of which has one replica bit of one TMR register inverted in any cycle
// (inserted by the proof script on the input upset_sel). No output but the
// upset reports differs, and every disagreement sets its sticky bit at the
// next edge. Reset in the first cycle; formal only.
module cb_formal_tmr
  import cb_pkg::*;
#(
    parameter int unsigned                NUM_REGS       = 3,
    parameter int unsigned                NUM_STATUS     = 1,
    parameter int unsigned                ADDR_W         = 9,
    parameter int unsigned                COUNT_W        = 2,
    parameter word_t                      KEY            = DEFAULT_KEY,
    parameter word_t       [NUM_REGS-1:0] RESET_VALUES   = DEFAULT_RESET_VALUES  [NUM_REGS-1:0],
    parameter word_t       [NUM_REGS-1:0] WRITABLE_MASKS = DEFAULT_WRITABLE_MASKS[NUM_REGS-1:0],
    // Wide enough to number every replica bit of the upset instance.
    parameter int unsigned                UPSET_W        = 9
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     psel,
    input logic                     penable,
    input logic                     pwrite,
    input logic    [    ADDR_W-1:0] paddr,
    input word_t                    pwdata,
    input strobe_t                  pstrb,
    input logic    [    PROT_W-1:0] pprot,
    input word_t   [NUM_STATUS-1:0] status_in,
    // Selects the replica bit inverted in this cycle; 0 (or a number past
    // the last bit) inverts none. Read by the inserted inverters only.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    [   UPSET_W-1:0] upset_sel
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned TMR_CTRL = 1;
  localparam int unsigned NUM_REP = 3;
  // The TMR registers: every configuration register with a writable bit,
  // then the lock and the interrupt enable; each zero-extended to a word.
  localparam int unsigned NUM_TMR = NUM_REGS + NUM_CTL_BITS;

  typedef struct packed {
    word_t                prdata;
    logic                 pready;
    logic                 pslverr;
    word_t [NUM_REGS-1:0] cfg_value;
    logic                 upset_irq;
  } outputs_t;

  outputs_t clean;
  outputs_t upset;

  cfg_bank #(
      .NUM_REGS      (NUM_REGS),
      .NUM_STATUS    (NUM_STATUS),
      .ADDR_W        (ADDR_W),
      .COUNT_W       (COUNT_W),
      .TMR_CTRL      (TMR_CTRL),
      .KEY           (KEY),
      .RESET_VALUES  (RESET_VALUES),
      .WRITABLE_MASKS(WRITABLE_MASKS)
  ) u_clean (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (clean.prdata),
      .pready   (clean.pready),
      .pslverr  (clean.pslverr),
      .status_in(status_in),
      .cfg_value(clean.cfg_value),
      .upset_irq(clean.upset_irq)
  );

  cfg_bank #(
      .NUM_REGS      (NUM_REGS),
      .NUM_STATUS    (NUM_STATUS),
      .ADDR_W        (ADDR_W),
      .COUNT_W       (COUNT_W),
      .TMR_CTRL      (TMR_CTRL),
      .KEY           (KEY),
      .RESET_VALUES  (RESET_VALUES),
      .WRITABLE_MASKS(WRITABLE_MASKS)
  ) u_upset (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (upset.prdata),
      .pready   (upset.pready),
      .pslverr  (upset.pslverr),
      .status_in(status_in),
      .cfg_value(upset.cfg_value),
      .upset_irq(upset.upset_irq)
  );

  // The replicas of every TMR register of both instances, as the voters see
  // them (after an inserted inversion); a register with no writable bit has
  // none and reads as agreeing zeros.
  typedef word_t [NUM_TMR-1:0][NUM_REP-1:0] replicas_t;

  replicas_t clean_rep;
  replicas_t upset_rep;

  for (genvar n = 0; n < int'(NUM_REGS); n++) begin : gen_cfg_rep
    if (WRITABLE_MASKS[n] != '0) begin : gen_stored
      always_comb begin
        for (int k = 0; k < int'(NUM_REP); k++) begin
          clean_rep[n][k] = u_clean.u_cfg_regs.gen_reg[n].gen_stored.u_reg.replica_q[k];
          upset_rep[n][k] = u_upset.u_cfg_regs.gen_reg[n].gen_stored.u_reg.replica_q[k];
        end
      end
    end else begin : gen_const
      always_comb begin
        clean_rep[n] = '0;
        upset_rep[n] = '0;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < int'(NUM_REP); k++) begin
      clean_rep[NUM_REGS+CTL_LOCK_BIT][k] = word_t'(u_clean.u_lock.u_lock_tmr.replica_q[k]);
      upset_rep[NUM_REGS+CTL_LOCK_BIT][k] = word_t'(u_upset.u_lock.u_lock_tmr.replica_q[k]);
      clean_rep[NUM_REGS+CTL_IRQ_EN_BIT][k] =
          word_t'(u_clean.u_upset_mon.u_irq_en_tmr.replica_q[k]);
      upset_rep[NUM_REGS+CTL_IRQ_EN_BIT][k] =
          word_t'(u_upset.u_upset_mon.u_irq_en_tmr.replica_q[k]);
    end
  end

  // Reset in the first cycle, so that both instances start alike.
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  u_reset_first :
  assume property (@(posedge clk) !first_cycle_q || !rst_n);

  // Disagreements among the upset instance's replicas, in the order of the
  // sticky bits (UPSET_CFG, then UPSET_CTL), and the sticky bits themselves.
  logic [NUM_TMR-1:0] disagree;
  logic [NUM_TMR-1:0] sticky;
  logic [NUM_TMR-1:0] disagree_q = '0;
  logic               running_q = 1'b0;

  always_comb begin
    for (int r = 0; r < int'(NUM_TMR); r++) begin
      disagree[r] = (upset_rep[r][0] != upset_rep[r][1]) || (upset_rep[r][1] != upset_rep[r][2]);
    end
    sticky = {u_upset.mon_apb_rd_q.upset_ctl, u_upset.mon_apb_rd_q.upset_cfg[NUM_REGS-1:0]};
  end

  always_ff @(posedge clk) begin
    disagree_q <= disagree;
    running_q  <= rst_n;
  end

  // A read whose setup phase was in the last cycle returns an upset report
  // (UPSET_CFG, UPSET_CTL, UPSET_COUNT): the one read data that may differ.
  logic report_read_q = 1'b0;

  always_ff @(posedge clk) begin
    report_read_q <= psel && !penable && !pwrite
        && ((32'(paddr) == UPSET_CFG_OFFSET) || (32'(paddr) == UPSET_CTL_OFFSET)
            || (32'(paddr) == UPSET_COUNT_OFFSET));
  end

  // ---------------------------------------------------------------------------
  // 4. One replica upset changes no output: cfg_value, pready and pslverr in
  // every cycle, prdata in every cycle but a report read's access phase.
  // 5. A disagreement in a cycle out of reset sets its sticky bit at the
  // clock edge that ends that cycle.
  // ---------------------------------------------------------------------------
  a_tmr_outputs_equal :
  assert property (@(posedge clk)
      (upset.cfg_value == clean.cfg_value) && (upset.pready == clean.pready)
      && (upset.pslverr == clean.pslverr) && (report_read_q || (upset.prdata == clean.prdata)));

  a_sticky_set_next_cycle :
  assert property (@(posedge clk) !(running_q && rst_n) || ((disagree_q & ~sticky) == '0));

  // ---------------------------------------------------------------------------
  // Induction helpers: the clean replicas agree; the upset instance's
  // replicas differ from the clean ones in at most one replica of each
  // register; the slave's flops and the status words are equal, and so is
  // the read data but after a report read.
  // ---------------------------------------------------------------------------
  logic        clean_agree;
  logic        one_replica_off;
  int unsigned replicas_off;

  always_comb begin
    clean_agree = 1'b1;
    one_replica_off = 1'b1;
    for (int r = 0; r < int'(NUM_TMR); r++) begin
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

  h_slave_equal :
  assert property (@(posedge clk)
      (u_upset.u_apb_if.setup_seen_q == u_clean.u_apb_if.setup_seen_q)
      && (u_upset.status_apb_value_q == u_clean.status_apb_value_q));

endmodule
