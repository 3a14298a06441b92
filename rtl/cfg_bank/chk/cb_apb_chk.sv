// Bound checker for the cfg_bank top: the APB4 master rules, the slave's
// response timing and error rule from its own decode and lock state, the
// read data, and configuration outputs that change only after a write.
module cb_apb_chk
  import cb_pkg::*;
#(
    parameter int unsigned                NUM_REGS       = 16,
    parameter int unsigned                NUM_STATUS     = 4,
    parameter int unsigned                ADDR_W         = 12,
    parameter int unsigned                COUNT_W        = 16,
    parameter word_t                      KEY            = DEFAULT_KEY,
    parameter word_t       [NUM_REGS-1:0] WRITABLE_MASKS = DEFAULT_WRITABLE_MASKS[NUM_REGS-1:0]
) (
    input logic                   clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic    [  ADDR_W-1:0] paddr,
    input word_t                  pwdata,
    input strobe_t                pstrb,
    input logic    [  PROT_W-1:0] pprot,
    input word_t                  prdata,
    input logic                   pready,
    input logic                   pslverr,
    input word_t   [NUM_REGS-1:0] cfg_value,
    // The lock and the upset monitor's state, inside the top.
    input logic                   lock_apb_locked_q,
    input mon_rd_t                mon_apb_rd_q
);

  localparam int unsigned STATUS_BASE = NUM_REGS * WORD_BYTES;
  localparam int unsigned STATUS_END = (NUM_REGS + NUM_STATUS) * WORD_BYTES;
  localparam longint unsigned COUNT_MAX = (longint'(1) << COUNT_W) - 1;

  int unsigned                    addr;
  logic                           aligned;
  logic                           hit_cfg;
  logic                           hit_status;
  logic                           hit_lock;
  logic                           mapped;
  logic                           access;
  logic                           expect_err;
  logic                           lock_write;
  logic            [NUM_REGS-1:0] cfg_write;
  logic                           setup_seen_q;
  logic                           read_setup_q;
  logic                           locked_ref_q;
  logic            [  ADDR_W-1:0] paddr_q;
  logic                           pwrite_q;
  word_t                          pwdata_q;
  strobe_t                        pstrb_q;
  logic            [  PROT_W-1:0] pprot_q;
  word_t           [NUM_REGS-1:0] cfg_value_q;
  logic            [NUM_REGS-1:0] cfg_write_q;
  word_t                          lanes;
  word_t                          lanes_q;
  logic                           pslverr_q;
  logic                           locked_q;
  mon_rd_t                        mon_q;
  longint unsigned                count;
  longint unsigned                count_q;

  // The checker's own decode, written from the register map.
  always_comb begin
    addr = 32'(paddr);
    aligned = (addr % WORD_BYTES) == 0;
    hit_cfg = aligned && (addr < STATUS_BASE);
    hit_status = aligned && (addr >= STATUS_BASE) && (addr < STATUS_END);
    hit_lock = (addr == LOCK_OFFSET);
    mapped     = hit_cfg || hit_status || hit_lock || (addr == IRQ_EN_OFFSET)
              || (addr == UPSET_CFG_OFFSET) || (addr == UPSET_CTL_OFFSET)
              || (addr == UPSET_COUNT_OFFSET);
    access = psel && penable;
    expect_err = !setup_seen_q || !mapped || (pwrite && hit_status)
              || (pwrite && hit_cfg && locked_ref_q);
    lock_write = access && pwrite && !expect_err && hit_lock && (pstrb != '0);
    for (int n = 0; n < int'(NUM_REGS); n++) begin
      cfg_write[n] = access && pwrite && !pslverr && (pstrb != '0) && (addr == n * WORD_BYTES);
    end
    for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
      lanes[lane*LANE_W+:LANE_W] = {LANE_W{pstrb[lane]}};
    end
    count   = longint'(mon_apb_rd_q.upset_count);
    count_q = longint'(mon_q.upset_count);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_seen_q <= 1'b0;
      read_setup_q <= 1'b0;
      locked_ref_q <= 1'b1;
    end else begin
      setup_seen_q <= psel && !penable;
      read_setup_q <= psel && !penable && !pwrite;
      if (lock_write) begin
        locked_ref_q <= !((pstrb == '1) && (pwdata == KEY));
      end
    end
  end

  // Last cycle's values. Not reset: reset spans a clock edge, so the first
  // cycle out of reset compares with the values held in reset.
  always_ff @(posedge clk) begin
    paddr_q     <= paddr;
    pwrite_q    <= pwrite;
    pwdata_q    <= pwdata;
    pstrb_q     <= pstrb;
    pprot_q     <= pprot;
    cfg_value_q <= cfg_value;
    cfg_write_q <= cfg_write;
    lanes_q     <= lanes;
    pslverr_q   <= pslverr;
    locked_q    <= lock_apb_locked_q;
    mon_q       <= mon_apb_rd_q;
  end

  // Every property is off during reset and at time 0, where the simulator
  // may see a clock edge before any reset has reached the random state.

  // Master rules.
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) access |-> setup_seen_q)
  else $error("cb_apb_chk: access phase without a setup phase in the cycle before");

  a_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      access && setup_seen_q |-> paddr == paddr_q && pwrite == pwrite_q && pwdata == pwdata_q
      && pstrb == pstrb_q && pprot == pprot_q)
  else $error("cb_apb_chk: paddr, pwrite, pwdata, pstrb or pprot changed from setup to access");

  a_penable_falls :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) access |=> !penable)
  else $error("cb_apb_chk: penable still high after a zero-wait access phase");

  a_read_no_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      psel && !pwrite |-> pstrb == '0)
  else $error("cb_apb_chk: pstrb not zero on a read");

  // Slave rules.
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) pready == access)
  else $error("cb_apb_chk: pready not exactly in the access phase");

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) pslverr |-> pready)
  else $error("cb_apb_chk: pslverr outside the access phase");

  a_error_rule :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pready |-> pslverr == expect_err)
  else $error("cb_apb_chk: pslverr differs from the error rule");

  a_prdata_outside_read :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !read_setup_q |-> prdata == '0)
  else $error("cb_apb_chk: prdata not zero outside the cycle after a read setup phase");

  a_prdata_on_error :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pready && pslverr |-> prdata == '0)
  else $error("cb_apb_chk: prdata not zero with pslverr");

  for (genvar n = 0; n < int'(NUM_REGS); n++) begin : gen_cfg
    a_cfg_read_back :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        pready && !pwrite && !pslverr && addr == n * WORD_BYTES |->
        prdata == cfg_value_q[n])
    else $error("cb_apb_chk: read of CFG[%0d] differs from its value in the setup phase", n);

    a_cfg_change_after_write :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        cfg_value[n] != cfg_value_q[n] |-> cfg_write_q[n])
    else $error("cb_apb_chk: cfg_value[%0d] changed without a successful write to it", n);
  end

  // The properties that the formal proofs also show (see the specification,
  // "Formal proofs"): a write changes only writable bits in strobed lanes;
  // an error response changes no register (the configuration, the lock and
  // the interrupt enable hold, no sticky bit falls, the counter only
  // counts); the lock follows the key rule of the checker's own lock state.
  for (genvar n = 0; n < int'(NUM_REGS); n++) begin : gen_cfg_mask
    a_cfg_change_in_mask_and_lanes :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        ((cfg_value[n] ^ cfg_value_q[n]) & ~(cfg_write_q[n] ? (WRITABLE_MASKS[n] & lanes_q) : '0))
        == '0)
    else $error("cb_apb_chk: a bit of cfg_value[%0d] changed outside the mask or the lanes", n);
  end

  a_error_changes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pslverr_q |-> (cfg_value == cfg_value_q) && (lock_apb_locked_q == locked_q)
      && (mon_apb_rd_q.irq_en == mon_q.irq_en)
      && ((mon_q.upset_cfg & ~mon_apb_rd_q.upset_cfg) == '0)
      && ((mon_q.upset_ctl & ~mon_apb_rd_q.upset_ctl) == '0)
      && ((count == count_q) || ((count_q < COUNT_MAX) && (count == count_q + 1))))
  else $error("cb_apb_chk: an access answered with pslverr changed a register");

  a_lock_key_rule :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      lock_apb_locked_q == locked_ref_q)
  else $error("cb_apb_chk: the lock state differs from the key rule applied to the bus");

  // Cover points. Successful transfers by register, every error response,
  // each register read before any write to it since reset, back-to-back
  // transfers and reset in a transfer.
  localparam int unsigned NUM_BANK_REGS = 5;

  logic                     read_ok;
  logic                     write_ok;
  logic                     hit_irq_en;
  logic                     hit_upset_cfg;
  logic                     hit_upset_ctl;
  logic                     hit_upset_count;
  logic [NUM_BANK_REGS-1:0] hit_bank;
  logic [     NUM_REGS-1:0] hit_cfg_reg;
  logic [     NUM_REGS-1:0] cfg_written_q;
  logic [     NUM_REGS-1:0] cfg_fresh_read_q;
  logic [NUM_BANK_REGS-1:0] bank_written_q;
  logic [NUM_BANK_REGS-1:0] bank_fresh_read_q;

  always_comb begin
    read_ok = access && !pwrite && !pslverr;
    write_ok = access && pwrite && !pslverr && (pstrb != '0);
    hit_irq_en = addr == IRQ_EN_OFFSET;
    hit_upset_cfg = addr == UPSET_CFG_OFFSET;
    hit_upset_ctl = addr == UPSET_CTL_OFFSET;
    hit_upset_count = addr == UPSET_COUNT_OFFSET;
    hit_bank = {hit_upset_count, hit_upset_ctl, hit_upset_cfg, hit_irq_en, hit_lock};
    for (int n = 0; n < int'(NUM_REGS); n++) begin
      hit_cfg_reg[n] = addr == n * WORD_BYTES;
    end
  end

  // A register read with no write to it since reset reads its reset value,
  // which the bench compares; the points only record that it happened.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_written_q     <= '0;
      cfg_fresh_read_q  <= '0;
      bank_written_q    <= '0;
      bank_fresh_read_q <= '0;
    end else begin
      if (write_ok) begin
        cfg_written_q  <= cfg_written_q | hit_cfg_reg;
        bank_written_q <= bank_written_q | hit_bank;
      end
      if (read_ok) begin
        cfg_fresh_read_q  <= cfg_fresh_read_q | (hit_cfg_reg & ~cfg_written_q);
        bank_fresh_read_q <= bank_fresh_read_q | (hit_bank & ~bank_written_q);
      end
    end
  end

  c_read_cfg :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) read_ok && hit_cfg);

  c_read_status :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) read_ok && hit_status);

  c_read_lock :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) read_ok && hit_lock);

  c_read_irq_en :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) read_ok && hit_irq_en);

  c_read_upset_cfg :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) read_ok && hit_upset_cfg);

  c_read_upset_ctl :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) read_ok && hit_upset_ctl);

  c_read_upset_count :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) read_ok && hit_upset_count);

  c_write_cfg :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) write_ok && hit_cfg);

  c_write_lock :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) write_ok && hit_lock);

  c_write_irq_en :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) write_ok && hit_irq_en);

  c_write_upset_cfg :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) write_ok && hit_upset_cfg);

  c_write_upset_ctl :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) write_ok && hit_upset_ctl);

  c_write_upset_count :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) write_ok && hit_upset_count);

  c_write_no_lanes :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      access && pwrite && !pslverr && (pstrb == '0));

  // Error responses, one point per row of the error table. An access phase
  // without a setup phase trips a_access_after_setup at the next rising edge,
  // so it is covered at the falling edge.
  c_error_misaligned_read :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      access && setup_seen_q && !pwrite && !aligned && pslverr);

  c_error_misaligned_write :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      access && setup_seen_q && pwrite && !aligned && pslverr);

  c_error_unmapped_read :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      access && setup_seen_q && !pwrite && aligned && !mapped && pslverr);

  c_error_unmapped_write :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      access && setup_seen_q && pwrite && aligned && !mapped && pslverr);

  c_error_status_write :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      access && setup_seen_q && pwrite && hit_status && pslverr);

  c_error_locked_write :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      access && setup_seen_q && pwrite && hit_cfg && locked_ref_q && pslverr);

  c_error_no_setup :
  cover property (@(negedge clk) disable iff (!rst_n || $time == 0)
      access && !setup_seen_q && pslverr);

  c_reset_value_read_every_cfg :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) cfg_fresh_read_q == '1);

  c_reset_value_read_every_bank_reg :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) bank_fresh_read_q == '1);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) access ##1 psel && !penable);

  c_write_then_read_same :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      write_ok && hit_cfg ##1 psel && !penable && !pwrite && (paddr == paddr_q));

  // A reset falls in a phase when rst_n is sampled high at the edge that
  // starts the phase's cycle and low at the edge that ends it.
  c_reset_in_setup :
  cover property (@(posedge clk) disable iff ($time == 0) rst_n ##1 !rst_n && psel && !penable);

  c_reset_in_read_access :
  cover property (@(posedge clk) disable iff ($time == 0)
      rst_n && psel && !penable && !pwrite ##1 !rst_n && psel && penable && !pwrite);

  c_reset_in_write_access :
  cover property (@(posedge clk) disable iff ($time == 0)
      rst_n && psel && !penable && pwrite ##1 !rst_n && psel && penable && pwrite);

  // Upsets in the unprotected flops of the slave: the checker's own setup
  // flag and read data disagree with the design's. Each trips an assertion
  // at the next rising edge, so they are covered at the falling edge.
  c_setup_flag_upset :
  cover property (@(negedge clk) disable iff (!rst_n || $time == 0)
      pready && (pslverr != expect_err));

  c_read_data_upset_outside_read :
  cover property (@(negedge clk) disable iff (!rst_n || $time == 0)
      !read_setup_q && (prdata != '0));

  for (genvar n = 0; n < int'(NUM_REGS); n++) begin : gen_cfg_cover
    c_read_data_upset_in_read :
    cover property (@(negedge clk) disable iff (!rst_n || $time == 0)
        pready && !pwrite && !pslverr && hit_cfg_reg[n] && (prdata != cfg_value_q[n]));
  end

endmodule

bind cfg_bank cb_apb_chk #(
    .NUM_REGS      (NUM_REGS),
    .NUM_STATUS    (NUM_STATUS),
    .ADDR_W        (ADDR_W),
    .COUNT_W       (COUNT_W),
    .KEY           (KEY),
    .WRITABLE_MASKS(WRITABLE_MASKS)
) u_cb_apb_chk (.*);
