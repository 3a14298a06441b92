// cfg_bank shared definitions: APB data width and byte lanes, the register
// map, register kinds and access types, the default reset-value and
// writable-mask tables, and the packed structs that pass between units.
package cb_pkg;

  // APB4 data bus: 32 bits in four byte lanes.
  localparam int unsigned DATA_W = 32;
  localparam int unsigned LANE_W = 8;
  localparam int unsigned NUM_LANES = DATA_W / LANE_W;
  localparam int unsigned PROT_W = 3;

  typedef logic [DATA_W-1:0] word_t;
  typedef logic [NUM_LANES-1:0] strobe_t;

  // Parameter limits.
  localparam int unsigned MAX_REGS = 32;
  localparam int unsigned MAX_STATUS = 32;
  localparam int unsigned MIN_ADDR_W = 9;
  localparam int unsigned MAX_ADDR_W = 32;
  localparam int unsigned MAX_COUNT_W = 32;

  // Register map, byte offsets. Configuration registers from offset 0 and
  // the status registers right after them share the data window below
  // CTRL_BASE; the bank's own registers sit at fixed offsets from CTRL_BASE.
  localparam int unsigned WORD_BYTES = DATA_W / 8;
  localparam int unsigned BYTE_SEL_W = $clog2(WORD_BYTES);
  localparam int unsigned CTRL_BASE = 'h100;
  localparam int unsigned WINDOW_WORDS = CTRL_BASE / WORD_BYTES;
  localparam int unsigned WINDOW_SEL_W = $clog2(CTRL_BASE);
  localparam int unsigned INDEX_W = $clog2(WINDOW_WORDS);
  localparam int unsigned LOCK_OFFSET = 'h100;
  localparam int unsigned IRQ_EN_OFFSET = 'h104;
  localparam int unsigned UPSET_CFG_OFFSET = 'h108;
  localparam int unsigned UPSET_CTL_OFFSET = 'h10C;
  localparam int unsigned UPSET_COUNT_OFFSET = 'h110;

  // UPSET_CTL bit positions: one sticky bit per TMR register of the bank
  // that is not a configuration register.
  localparam int unsigned CTL_LOCK_BIT = 0;
  localparam int unsigned CTL_IRQ_EN_BIT = 1;
  localparam int unsigned NUM_CTL_BITS = 2;

  // IRQ_EN and LOCK hold their state in bit 0.
  localparam int unsigned STATE_BIT = 0;

  // Unlock value unless the instance passes its own.
  localparam word_t DEFAULT_KEY = 32'h5AFE_C0DE;

  // What an address selects.
  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_CFG,
    KIND_STATUS,
    KIND_LOCK,
    KIND_IRQ_EN,
    KIND_UPSET_CFG,
    KIND_UPSET_CTL,
    KIND_UPSET_COUNT
  } reg_kind_e;

  // How a register takes a write.
  typedef enum logic [2:0] {
    ACCESS_NONE,  // unmapped: every access refused
    ACCESS_RW,    // writable bits in strobed lanes are replaced
    ACCESS_RO,    // every write refused
    ACCESS_KEY,   // KEY on all lanes clears, anything else sets
    ACCESS_W1C,   // ones in strobed lanes clear
    ACCESS_WC     // any write clears
  } access_e;

  function automatic access_e kind_access(input reg_kind_e kind);
    case (kind)
      // The items run, as the cover points of every access type show, but
      // the coverage of Verilator 5.052 counts a case item after its return.
      /* verilator coverage_off */  // a case item that returns is never counted
      KIND_CFG:         return ACCESS_RW;
      KIND_STATUS:      return ACCESS_RO;
      KIND_LOCK:        return ACCESS_KEY;
      KIND_IRQ_EN:      return ACCESS_RW;
      KIND_UPSET_CFG:   return ACCESS_W1C;
      KIND_UPSET_CTL:   return ACCESS_W1C;
      KIND_UPSET_COUNT: return ACCESS_WC;
      default:          return ACCESS_NONE;
      /* verilator coverage_on */
    endcase
  endfunction

  // Decoded address: the kind, and for CFG and STATUS the register number.
  typedef struct packed {
    reg_kind_e          kind;
    logic [INDEX_W-1:0] index;
  } decode_t;

  // Default tables, MAX_REGS words each, cut to NUM_REGS by the top.
  typedef word_t [MAX_REGS-1:0] word_table_t;

  localparam word_t EVERY_BYTE_ONE = 32'h0101_0101;

  /* verilator coverage_off */  // constant functions: run only at elaboration, never in simulation
  // Register n resets with every byte equal to n.
  function automatic word_table_t default_reset_values();
    word_table_t table_value;
    for (int n = 0; n < int'(MAX_REGS); n++) begin
      table_value[n] = word_t'(n) * EVERY_BYTE_ONE;
    end
    return table_value;
  endfunction

  // The top n bits of register n are read-only.
  function automatic word_table_t default_writable_masks();
    word_table_t table_value;
    for (int n = 0; n < int'(MAX_REGS); n++) begin
      table_value[n] = '1 >> n;
    end
    return table_value;
  endfunction
  /* verilator coverage_on */

  localparam word_table_t DEFAULT_RESET_VALUES = default_reset_values();
  localparam word_table_t DEFAULT_WRITABLE_MASKS = default_writable_masks();

  // PSTRB expanded to one enable per data bit.
  function automatic word_t lane_bits(input strobe_t strobe);
    word_t bits;
    for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
      bits[lane*LANE_W+:LANE_W] = {LANE_W{strobe[lane]}};
    end
    return bits;
  endfunction

  // Write data of a granted write, valid in its access phase.
  typedef struct packed {
    word_t data;    // PWDATA
    word_t bit_en;  // PSTRB, one bit per data bit
    logic  full;    // all four lanes strobed
  } wdata_t;

  // Granted writes to the upset monitor's registers, one-hot or zero.
  typedef struct packed {
    logic upset_count;
    logic upset_ctl;
    logic upset_cfg;
    logic irq_en;
  } mon_wr_t;

  // Upset monitor state for read-back, zero-extended to fixed widths.
  typedef struct packed {
    word_t                   upset_count;
    logic [NUM_CTL_BITS-1:0] upset_ctl;
    logic [MAX_REGS-1:0]     upset_cfg;
    logic                    irq_en;
  } mon_rd_t;

endpackage
