// Fault inputs of safe_seq: enables, classes, the software request and the
// watchdog causes, watched only in RUN and WARN, into one cause vector, the
// highest-priority cause code and the event and non-recoverable flags.
// Combinational: no flop here, so no upset here can raise a fault.
module wd_fault_in
  import wd_pkg::*;
#(
    parameter  int unsigned NUM_FAULT = 8,
    localparam int unsigned NUM_CAUSE = num_causes(NUM_FAULT)
) (
    input  logic      [NUM_FAULT-1:0] fault_in,
    input  logic      [NUM_FAULT-1:0] fault_en,
    input  logic      [NUM_FAULT-1:0] fault_fatal,
    input  logic                      safe_req,
    input  wd_cause_t                 win_flt_cause_c,
    input  logic                      seq_all_run_q,
    input  logic                      seq_all_warn_q,
    input  logic                      seq_flt_illegal_q,
    output logic                      flt_all_event_c,
    output logic                      flt_seq_fatal_c,
    output cause_t                    flt_cause_code_c,
    output logic      [NUM_CAUSE-1:0] flt_cause_set_c
);

  if (NUM_FAULT < 1 || NUM_FAULT > MAX_FAULT) begin : gen_num_fault_check
    $fatal(1, "wd_fault_in: NUM_FAULT must be 1 to %0d", MAX_FAULT);
  end

  logic                   watched;
  logic   [NUM_FAULT-1:0] faults;
  logic                   sw_req;
  cause_t                 code;

  always_comb begin
    watched = seq_all_run_q || seq_all_warn_q;
    faults  = watched ? (fault_in & fault_en) : '0;
    sw_req  = watched && safe_req;
  end

  always_comb begin
    flt_cause_set_c = '0;
    flt_cause_set_c[SEEN_WD_EARLY] = win_flt_cause_c.early;
    flt_cause_set_c[SEEN_WD_TIMEOUT] = win_flt_cause_c.timeout;
    flt_cause_set_c[SEEN_WD_KEY] = win_flt_cause_c.wrong_key;
    flt_cause_set_c[SEEN_SW_REQ] = sw_req;
    flt_cause_set_c[SEEN_SEQ_ILLEGAL] = seq_flt_illegal_q;
    flt_cause_set_c[SEEN_FAULT_BASE+:NUM_FAULT] = faults;
    flt_all_event_c = (flt_cause_set_c != '0);
    flt_seq_fatal_c = sw_req || ((faults & fault_fatal) != '0);
  end

  // Priority, highest first: fault input 0 to NUM_FAULT-1, watchdog timeout,
  // wrong key, early kick, software request, illegal state. The loop runs
  // from the lowest priority up, so the last match is the highest.
  always_comb begin
    code = CAUSE_NONE;
    if (seq_flt_illegal_q) begin
      code = CAUSE_SEQ_ILLEGAL;
    end
    if (sw_req) begin
      code = CAUSE_SW_REQ;
    end
    if (win_flt_cause_c.early) begin
      code = CAUSE_WD_EARLY;
    end
    if (win_flt_cause_c.wrong_key) begin
      code = CAUSE_WD_KEY;
    end
    if (win_flt_cause_c.timeout) begin
      code = CAUSE_WD_TIMEOUT;
    end
    for (int i = int'(NUM_FAULT) - 1; i >= 0; i--) begin
      if (faults[i]) begin
        code = CAUSE_FAULT_BASE + cause_t'(i);
      end
    end
    flt_cause_code_c = code;
  end

endmodule
