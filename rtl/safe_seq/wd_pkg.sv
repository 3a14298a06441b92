// safe_seq shared definitions: key, cause and state widths, the sequencer
// states, the cause codes and cause-seen bit positions, the widths derived
// from the parameters, and the watchdog cause struct passed between units.
package wd_pkg;

  // Fixed widths: every key, every cause code, the sequencer state.
  localparam int unsigned KEY_W = 16;
  localparam int unsigned CAUSE_W = 5;
  localparam int unsigned STATE_W = 3;

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [CAUSE_W-1:0] cause_t;

  // Parameter limits.
  localparam int unsigned MAX_PRESCALE = 1 << 24;
  localparam int unsigned MAX_TIME_W = 16;
  localparam int unsigned MAX_FAULT = 16;
  localparam int unsigned MAX_REPEAT_LIMIT = 15;
  localparam int unsigned MAX_COUNT_W = 16;

  // Default keys: pairwise distinct, none all zeros or all ones.
  localparam key_t DEFAULT_KEY_A = 16'h5AA5;
  localparam key_t DEFAULT_KEY_B = 16'hA55A;
  localparam key_t DEFAULT_EXIT_KEY = 16'h3C96;
  localparam key_t DEFAULT_HV_KEY = 16'h96C3;
  localparam key_t DEFAULT_GROUND_KEY = 16'hC33C;

  // Sequencer states. SAFE_ENTRY is the two ENTRY steps; the codes 6 and 7
  // are illegal and lead to ST_ENTRY_RAMP.
  typedef enum logic [STATE_W-1:0] {
    ST_RUN         = 3'd0,
    ST_WARN        = 3'd1,
    ST_ENTRY_RAMP  = 3'd2,
    ST_ENTRY_RESET = 3'd3,
    ST_SAFE        = 3'd4,
    ST_LATCHED     = 3'd5
  } state_e;

  // Cause codes of first_cause and last_cause; fault input i is
  // CAUSE_FAULT_BASE + i.
  localparam cause_t CAUSE_NONE = 5'd0;
  localparam cause_t CAUSE_WD_EARLY = 5'd1;
  localparam cause_t CAUSE_WD_TIMEOUT = 5'd2;
  localparam cause_t CAUSE_WD_KEY = 5'd3;
  localparam cause_t CAUSE_SW_REQ = 5'd4;
  localparam cause_t CAUSE_SEQ_ILLEGAL = 5'd5;
  localparam cause_t CAUSE_FAULT_BASE = 5'd16;

  // Bit positions in cause_seen; fault input i is SEEN_FAULT_BASE + i.
  localparam int unsigned SEEN_WD_EARLY = 0;
  localparam int unsigned SEEN_WD_TIMEOUT = 1;
  localparam int unsigned SEEN_WD_KEY = 2;
  localparam int unsigned SEEN_SW_REQ = 3;
  localparam int unsigned SEEN_SEQ_ILLEGAL = 4;
  localparam int unsigned SEEN_FAULT_BASE = 5;

  // The expected kick key: 0 selects KEY_A, 1 KEY_B.
  localparam logic KEY_SEL_A = 1'b0;

  /* verilator coverage_off */  // constant functions: run only at elaboration, never in simulation
  function automatic int unsigned presc_width(input int unsigned prescale);
    return (prescale > 1) ? $clog2(prescale) : 1;
  endfunction

  function automatic int unsigned repeat_width(input int unsigned repeat_limit);
    return $clog2(repeat_limit + 1);
  endfunction

  function automatic int unsigned num_causes(input int unsigned num_fault);
    return num_fault + SEEN_FAULT_BASE;
  endfunction
  /* verilator coverage_on */

  // Watchdog causes of one cycle; they exclude one another.
  typedef struct packed {
    logic timeout;
    logic wrong_key;
    logic early;
  } wd_cause_t;

  // The sequencer's outputs, registered together.
  typedef struct packed {
    logic hv_en;
    logic readout_en;
    logic ctrl_rst_n;
    logic warn;
  } seq_out_t;

  // Outputs of ST_RUN with the high voltage off: the start of the decode.
  localparam seq_out_t SEQ_OUT_RUN = '{
      hv_en: 1'b0,
      readout_en: 1'b1,
      ctrl_rst_n: 1'b1,
      warn: 1'b0
  };

  // The reset value: RUN's outputs, but the controller held in reset. A
  // reset of 1 would release the controller at the assertion of rst_n,
  // between clock edges; from 0 it is released by the first edge that loads
  // SEQ_OUT_RUN, the one ending cycle 0.
  localparam seq_out_t SEQ_OUT_RESET = '{
      hv_en: 1'b0,
      readout_en: 1'b1,
      ctrl_rst_n: 1'b0,
      warn: 1'b0
  };

endpackage
