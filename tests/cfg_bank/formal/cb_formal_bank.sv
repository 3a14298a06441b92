// Formal harness of cfg_bank with free APB and status inputs: writes change
// only writable bits in strobed lanes of the addressed register, an error
// response changes no register, and the lock moves only by LOCK writes as
// the key rule says. Reset in the first cycle; formal only.
module cb_formal_bank
  import cb_pkg::*;
#(
    parameter int unsigned                NUM_REGS       = 3,
    parameter int unsigned                NUM_STATUS     = 1,
    parameter int unsigned                ADDR_W         = 9,
    parameter int unsigned                COUNT_W        = 2,
    parameter int unsigned                TMR_CTRL       = 1,
    parameter word_t                      KEY            = DEFAULT_KEY,
    parameter word_t       [NUM_REGS-1:0] RESET_VALUES   = DEFAULT_RESET_VALUES  [NUM_REGS-1:0],
    parameter word_t       [NUM_REGS-1:0] WRITABLE_MASKS = DEFAULT_WRITABLE_MASKS[NUM_REGS-1:0]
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
    input word_t   [NUM_STATUS-1:0] status_in
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  /* verilator lint_off UNUSEDSIGNAL */  // read data and interrupt are not judged here
  word_t                prdata;
  logic                 upset_irq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 pready;
  logic                 pslverr;
  word_t [NUM_REGS-1:0] cfg_value;

  cfg_bank #(
      .NUM_REGS      (NUM_REGS),
      .NUM_STATUS    (NUM_STATUS),
      .ADDR_W        (ADDR_W),
      .COUNT_W       (COUNT_W),
      .TMR_CTRL      (TMR_CTRL),
      .KEY           (KEY),
      .RESET_VALUES  (RESET_VALUES),
      .WRITABLE_MASKS(WRITABLE_MASKS)
  ) dut (
      .*
  );

  // State read by hierarchical name: the lock, the interrupt enable, the
  // sticky bits and the counter.
  logic                    locked;
  logic                    irq_en;
  logic [    NUM_REGS-1:0] sticky_cfg;
  logic [NUM_CTL_BITS-1:0] sticky_ctl;
  logic [     COUNT_W-1:0] count;

  always_comb begin
    locked     = dut.lock_apb_locked_q;
    irq_en     = dut.mon_apb_rd_q.irq_en;
    sticky_cfg = dut.mon_apb_rd_q.upset_cfg[NUM_REGS-1:0];
    sticky_ctl = dut.mon_apb_rd_q.upset_ctl;
    count      = COUNT_W'(dut.mon_apb_rd_q.upset_count);
  end

  // The harness's own view of the bus: a setup phase seen in the last
  // cycle, the access phase, and the writes it carries by address.
  logic                 setup_q = 1'b0;
  logic                 access;
  logic                 write_access;
  logic  [NUM_REGS-1:0] cfg_addressed;
  logic                 lock_write;
  logic                 key_on_all_lanes;
  word_t                lanes;

  always_comb begin
    access           = psel && penable;
    write_access     = access && setup_q && pwrite && (pstrb != '0);
    lock_write       = write_access && (32'(paddr) == LOCK_OFFSET);
    key_on_all_lanes = (pstrb == '1) && (pwdata == KEY);
    for (int n = 0; n < int'(NUM_REGS); n++) begin
      cfg_addressed[n] = 32'(paddr) == n * WORD_BYTES;
    end
    for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
      lanes[lane*LANE_W+:LANE_W] = {LANE_W{pstrb[lane]}};
    end
  end

  // Last cycle's values. running_q: this cycle and the last were out of
  // reset, so the last cycle's edge was a normal one.
  logic                     first_cycle_q = 1'b1;
  logic                     rst_n_q = 1'b0;
  logic                     pslverr_q;
  logic                     lock_write_q;
  logic                     key_q;
  logic  [    NUM_REGS-1:0] cfg_write_q;
  word_t                    lanes_q;
  word_t [    NUM_REGS-1:0] cfg_value_q;
  logic                     locked_q;
  logic                     irq_en_q;
  logic  [    NUM_REGS-1:0] sticky_cfg_q;
  logic  [NUM_CTL_BITS-1:0] sticky_ctl_q;
  logic  [     COUNT_W-1:0] count_q;
  logic                     running;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
    rst_n_q       <= rst_n;
    setup_q       <= rst_n && psel && !penable;
    pslverr_q     <= pslverr;
    lock_write_q  <= lock_write;
    key_q         <= key_on_all_lanes;
    cfg_write_q   <= write_access ? cfg_addressed : '0;
    lanes_q       <= lanes;
    cfg_value_q   <= cfg_value;
    locked_q      <= locked;
    irq_en_q      <= irq_en;
    sticky_cfg_q  <= sticky_cfg;
    sticky_ctl_q  <= sticky_ctl;
    count_q       <= count;
  end

  always_comb begin
    running = rst_n && rst_n_q;
  end

  u_reset_first :
  assume property (@(posedge clk) !first_cycle_q || !rst_n);

  // 1. A write changes only the writable bits in the strobed lanes of the
  // register it addresses; nothing else changes any bit of cfg_value.
  for (genvar n = 0; n < int'(NUM_REGS); n++) begin : gen_reg
    a_write_in_mask_and_lanes :
    assert property (@(posedge clk)
        !running || (((cfg_value[n] ^ cfg_value_q[n])
                      & ~(cfg_write_q[n] ? (WRITABLE_MASKS[n] & lanes_q) : '0)) == '0));
  end

  // 2. An access answered with PSLVERR changes no register: the
  // configuration, the lock and the interrupt enable hold, no sticky bit
  // falls, and the counter only counts (or holds at its maximum).
  a_error_changes_nothing :
  assert property (@(posedge clk)
      !(running && pslverr_q) || ((cfg_value == cfg_value_q) && (locked == locked_q)
      && (irq_en == irq_en_q) && ((sticky_cfg_q & ~sticky_cfg) == '0)
      && ((sticky_ctl_q & ~sticky_ctl) == '0)
      && ((count == count_q) || ((count_q != COUNT_MAX) && (count == count_q + 1'b1)))));

  // 3. Locked in reset; out of it the lock changes only at a LOCK write
  // that is not refused, which unlocks for KEY on all four lanes and locks
  // for anything else.
  a_locked_in_reset :
  assert property (@(posedge clk) rst_n || locked);

  a_lock_by_key_rule :
  assert property (@(posedge clk) !running || (locked == (lock_write_q ? !key_q : locked_q)));

  // Induction helpers: the harness's setup flag is the slave's.
  h_setup_flag :
  assert property (@(posedge clk) !rst_n || (setup_q == dut.u_apb_if.setup_seen_q));

endmodule
