// Bank control: the clear of both banks after reset, the bank roles and their
// swap at period_end, the swap held while the other bank is still drained or
// read out (with its late flag), the period number; all in one TMR register
// with voter refresh. Also registers the block's replica-disagreement flag.
module sh_bank_ctrl
  import sh_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter  int unsigned NUM_BINS    = 1024,
    parameter  int unsigned BIN_COUNT_W = 24,
    parameter  int unsigned TMR_CTRL    = 1,
    localparam int unsigned BIN_W       = bin_width(NUM_BINS)
) (
    input  logic                                                        clk,
    /* verilator lint_off SYNCASYNCNET */  // bound checkers sample rst_n to disable assertions
    input  logic                                                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                        period_end,
    input  logic                                                        ro_ctrl_done_x,
    input  logic                                                        ro_ctrl_mismatch_q,
    output logic                                                        ctrl_map_ready_q,
    output logic                                                        ctrl_all_bank_q,
    output logic                                                        ctrl_cnt_swap_a,
    output logic                                                        ctrl_cnt_live_q,
    output logic                                                        ctrl_cnt_hold_q,
    output logic                                                        ctrl_ro_active_q,
    output logic                                                        ctrl_ro_bank_q,
    output logic                                         [PERIOD_W-1:0] ctrl_ro_period_q,
    output logic                                                        ctrl_ro_late_q,
    output sh_types#(NUM_BINS, BIN_COUNT_W)::clear_cmd_t                ctrl_mem_clear_q,
    output logic                                                        swap_pending,
    output logic                                                        tmr_err
);

  // Bank control, held in TMR.
  typedef struct packed {
    sh_state_e           state;
    logic                acc_bank;
    logic                pending;
    logic                late;
    logic [BIN_W-1:0]    ptr;
    logic [PERIOD_W-1:0] period;
  } ctrl_state_t;

  localparam int unsigned NUM_REP = num_replicas(TMR_CTRL);
  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(NUM_BINS - 1);
  // Compared one bit wider so that NUM_BINS = 2**BIN_W needs no special case.
  localparam logic [BIN_W:0] NUM_BINS_WIDE = (BIN_W + 1)'(NUM_BINS);
  localparam logic [BIN_W-1:0] DRAIN_LAST = BIN_W'(DRAIN_CYCLES - 1);
  localparam ctrl_state_t CTRL_RESET = '{
      state: STATE_INIT,
      acc_bank: 1'b0,
      pending: 1'b0,
      late: 1'b0,
      ptr: '0,
      period: '0
  };

  if (NUM_BINS < MIN_NUM_BINS || NUM_BINS > MAX_NUM_BINS) begin : gen_num_bins_check
    $fatal(1, "sh_bank_ctrl: NUM_BINS must be %0d to %0d", MIN_NUM_BINS, MAX_NUM_BINS);
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "sh_bank_ctrl: TMR_CTRL must be 0 or 1");
  end
  if (DRAIN_CYCLES < 1 || DRAIN_CYCLES > NUM_BINS) begin : gen_drain_check
    $fatal(1, "sh_bank_ctrl: DRAIN_CYCLES must fit the pointer");
  end

  ctrl_state_t               ctrl_q;
  ctrl_state_t               ctrl_next;
  logic                      accepting;
  logic                      swap;
  logic                      ptr_in_range;
  logic                      tmr_err_q;

  logic        [NUM_REP-1:0] ctrl_en_rep;
  ctrl_state_t [NUM_REP-1:0] ctrl_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // one next state serves all replicas, so only voter 0 is read
  ctrl_state_t [NUM_REP-1:0] ctrl_q_rep;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      ctrl_mismatch;

  always_comb begin
    ctrl_q = ctrl_q_rep[0];
  end

  always_comb begin
    accepting    = (ctrl_q.state == STATE_ACCUM) || (ctrl_q.state == STATE_DRAIN) ||
                   (ctrl_q.state == STATE_READOUT);
    swap = (ctrl_q.state == STATE_ACCUM) && (period_end || ctrl_q.pending);
    ptr_in_range = ({1'b0, ctrl_q.ptr} < NUM_BINS_WIDE);
  end

  // A period_end outside ACCUM is held in pending and taken in the first
  // ACCUM cycle; strobes while one is held are absorbed.
  always_comb begin
    ctrl_next = ctrl_q;
    unique case (ctrl_q.state)
      STATE_INIT: begin
        ctrl_next.state   = STATE_CLEAR;
        ctrl_next.ptr     = '0;
        ctrl_next.pending = ctrl_q.pending || period_end;
      end
      STATE_CLEAR: begin
        ctrl_next.pending = ctrl_q.pending || period_end;
        if (!ptr_in_range) begin
          // Bins would be left uncleared: restart as after reset.
          ctrl_next = CTRL_RESET;
        end else if (ctrl_q.ptr == LAST_BIN) begin
          ctrl_next.state = STATE_ACCUM;
          ctrl_next.ptr   = '0;
        end else begin
          ctrl_next.ptr = ctrl_q.ptr + BIN_W'(1);
        end
      end
      STATE_ACCUM: begin
        if (swap) begin
          ctrl_next.state    = STATE_DRAIN;
          ctrl_next.acc_bank = !ctrl_q.acc_bank;
          ctrl_next.period   = ctrl_q.period + PERIOD_W'(1);
          ctrl_next.late     = ctrl_q.pending;
          ctrl_next.pending  = 1'b0;
          ctrl_next.ptr      = DRAIN_LAST;
        end
      end
      STATE_DRAIN: begin
        ctrl_next.pending = ctrl_q.pending || period_end;
        if (ctrl_q.ptr > DRAIN_LAST) begin
          ctrl_next.ptr = DRAIN_LAST;
        end else if (ctrl_q.ptr == '0) begin
          ctrl_next.state = STATE_READOUT;
        end else begin
          ctrl_next.ptr = ctrl_q.ptr - BIN_W'(1);
        end
      end
      STATE_READOUT: begin
        ctrl_next.pending = ctrl_q.pending || period_end;
        if (ro_ctrl_done_x) begin
          ctrl_next.state = STATE_ACCUM;
        end
      end
      default: begin
        // Illegal code (only upsets the voters cannot outvote): the safe
        // state is INIT with everything at its reset value, so both banks
        // are cleared again.
        ctrl_next = CTRL_RESET;
      end
    endcase
  end

  always_comb begin
    ctrl_en_rep = '1;
    ctrl_d_rep  = {NUM_REP{ctrl_next}};
  end

  ns_tmr_reg #(
      .WIDTH      ($bits(ctrl_state_t)),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE(CTRL_RESET)
  ) u_ctrl_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (ctrl_en_rep),
      .d_rep   (ctrl_d_rep),
      .q_rep   (ctrl_q_rep),
      .mismatch(ctrl_mismatch)
  );

  always_comb begin
    ctrl_map_ready_q      = accepting;
    ctrl_all_bank_q       = ctrl_q.acc_bank;
    ctrl_cnt_swap_a       = swap;
    ctrl_cnt_live_q       = accepting;
    ctrl_cnt_hold_q       = !accepting;
    ctrl_ro_active_q      = (ctrl_q.state == STATE_READOUT);
    ctrl_ro_bank_q        = !ctrl_q.acc_bank;
    ctrl_ro_period_q      = ctrl_q.period - PERIOD_W'(1);
    ctrl_ro_late_q        = ctrl_q.late;
    ctrl_mem_clear_q.en   = (ctrl_q.state == STATE_CLEAR) && ptr_in_range;
    ctrl_mem_clear_q.addr = ctrl_q.ptr;
    swap_pending          = ctrl_q.pending;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_err_q <= 1'b0;
    end else begin
      tmr_err_q <= ctrl_mismatch || ro_ctrl_mismatch_q;
    end
  end

  always_comb begin
    tmr_err = tmr_err_q;
  end

endmodule
