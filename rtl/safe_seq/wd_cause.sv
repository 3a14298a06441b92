// Cause registers of safe_seq: first and last cause code, the sticky causes
// seen and a saturating fault counter, all in ns_tmr_reg; cleared by
// cause_clr, with a fault event of the same cycle recorded after the clear.
module wd_cause
  import wd_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter  int unsigned NUM_FAULT = 8,
    parameter  int unsigned COUNT_W   = 8,
    parameter  int unsigned TMR_CTRL  = 1,
    localparam int unsigned NUM_CAUSE = num_causes(NUM_FAULT)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   cause_clr,
    input  logic                   flt_all_event_c,
    input  cause_t                 flt_cause_code_c,
    input  logic   [NUM_CAUSE-1:0] flt_cause_set_c,
    output cause_t                 first_cause,
    output cause_t                 last_cause,
    output logic   [NUM_CAUSE-1:0] cause_seen,
    output logic   [  COUNT_W-1:0] fault_count
);

  localparam int unsigned NUM_REP = num_replicas(TMR_CTRL);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  if (NUM_FAULT < 1 || NUM_FAULT > MAX_FAULT) begin : gen_num_fault_check
    $fatal(1, "wd_cause: NUM_FAULT must be 1 to %0d", MAX_FAULT);
  end
  if (COUNT_W < 1 || COUNT_W > MAX_COUNT_W) begin : gen_count_w_check
    $fatal(1, "wd_cause: COUNT_W must be 1 to %0d", MAX_COUNT_W);
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "wd_cause: TMR_CTRL must be 0 or 1");
  end

  cause_t                                first_q;
  cause_t                                first_base;
  cause_t                                first_next;
  cause_t                                last_q;
  cause_t                                last_next;
  logic   [NUM_CAUSE-1:0]                seen_q;
  logic   [NUM_CAUSE-1:0]                seen_next;
  logic   [  COUNT_W-1:0]                count_q;
  logic   [  COUNT_W-1:0]                count_base;
  logic   [  COUNT_W-1:0]                count_next;
  logic                                  record_en;

  logic   [  NUM_REP-1:0]                first_en_rep;
  cause_t [  NUM_REP-1:0]                first_d_rep;
  logic   [  NUM_REP-1:0]                last_en_rep;
  cause_t [  NUM_REP-1:0]                last_d_rep;
  logic   [  NUM_REP-1:0]                seen_en_rep;
  logic   [  NUM_REP-1:0][NUM_CAUSE-1:0] seen_d_rep;
  logic   [  NUM_REP-1:0]                count_en_rep;
  logic   [  NUM_REP-1:0][  COUNT_W-1:0] count_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // one next value serves all replicas, so only voter 0 is read
  cause_t [  NUM_REP-1:0]                first_q_rep;
  cause_t [  NUM_REP-1:0]                last_q_rep;
  logic   [  NUM_REP-1:0][NUM_CAUSE-1:0] seen_q_rep;
  logic   [  NUM_REP-1:0][  COUNT_W-1:0] count_q_rep;
  logic                                  first_mismatch;
  logic                                  last_mismatch;
  logic                                  seen_mismatch;
  logic                                  count_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  // The clear comes first, the event of the same cycle after it.
  always_comb begin
    first_q    = first_q_rep[0];
    last_q     = last_q_rep[0];
    seen_q     = seen_q_rep[0];
    count_q    = count_q_rep[0];
    record_en  = cause_clr || flt_all_event_c;
    first_base = cause_clr ? CAUSE_NONE : first_q;
    first_next = first_base;
    if (flt_all_event_c && (first_base == CAUSE_NONE)) begin
      first_next = flt_cause_code_c;
    end
    last_next  = flt_all_event_c ? flt_cause_code_c : CAUSE_NONE;
    seen_next  = (cause_clr ? '0 : seen_q) | (flt_all_event_c ? flt_cause_set_c : '0);
    count_base = cause_clr ? '0 : count_q;
    count_next = count_base;
    if (flt_all_event_c && (count_base != COUNT_MAX)) begin
      count_next = count_base + COUNT_W'(1);
    end
  end

  always_comb begin
    first_en_rep = {NUM_REP{record_en}};
    first_d_rep  = {NUM_REP{first_next}};
    last_en_rep  = {NUM_REP{record_en}};
    last_d_rep   = {NUM_REP{last_next}};
    seen_en_rep  = {NUM_REP{record_en}};
    seen_d_rep   = {NUM_REP{seen_next}};
    count_en_rep = {NUM_REP{record_en}};
    count_d_rep  = {NUM_REP{count_next}};
  end

  ns_tmr_reg #(
      .WIDTH      (CAUSE_W),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE(CAUSE_NONE)
  ) u_first_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (first_en_rep),
      .d_rep   (first_d_rep),
      .q_rep   (first_q_rep),
      .mismatch(first_mismatch)
  );

  ns_tmr_reg #(
      .WIDTH      (CAUSE_W),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE(CAUSE_NONE)
  ) u_last_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (last_en_rep),
      .d_rep   (last_d_rep),
      .q_rep   (last_q_rep),
      .mismatch(last_mismatch)
  );

  ns_tmr_reg #(
      .WIDTH      (NUM_CAUSE),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_seen_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (seen_en_rep),
      .d_rep   (seen_d_rep),
      .q_rep   (seen_q_rep),
      .mismatch(seen_mismatch)
  );

  ns_tmr_reg #(
      .WIDTH      (COUNT_W),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_count_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (count_en_rep),
      .d_rep   (count_d_rep),
      .q_rep   (count_q_rep),
      .mismatch(count_mismatch)
  );

  always_comb begin
    first_cause = first_q;
    last_cause  = last_q;
    cause_seen  = seen_q;
    fault_count = count_q;
  end

endmodule
