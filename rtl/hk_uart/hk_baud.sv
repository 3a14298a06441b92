// Bit clock: latches the divisor at the frame start and counts each bit's
// cycles; a 4-bit fraction accumulator adds one cycle to a bit whenever it
// carries, so bit edges stay within one cycle of the ideal over the frame.
module hk_baud
  import hk_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter int unsigned TMR_CTRL = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [DIV_W-1:0] baud_div,
    input  logic             start_all_go_c,
    input  logic             fr_all_active_q,
    output logic             baud_tx_bit_end_q,
    output logic             baud_fr_mismatch_q
);

  localparam int unsigned NUM_REP = num_replicas(TMR_CTRL);

  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "hk_baud: TMR_CTRL must be 0 or 1");
  end

  baud_state_t                  baud_q;
  baud_state_t                  baud_next;
  baud_div_t                    div_start;
  logic                         bit_end;
  logic                         frac_carry;
  logic        [DIV_FRAC_W-1:0] frac_sum;
  logic        [   NUM_REP-1:0] baud_en_rep;
  baud_state_t [   NUM_REP-1:0] baud_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // one next state serves all replicas, so only voter 0 is read
  baud_state_t [   NUM_REP-1:0] baud_q_rep;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    baud_q = baud_q_rep[0];
  end

  // Below two cycles per bit the bit counter could not hold the length.
  always_comb begin
    div_start = (baud_div < MIN_BAUD_DIV) ? baud_div_t'(MIN_BAUD_DIV) : baud_div_t'(baud_div);
  end

  always_comb begin
    bit_end                = fr_all_active_q && (baud_q.bit_left == '0);
    {frac_carry, frac_sum} = baud_q.frac_acc + baud_q.div.frac_part;
    baud_next              = baud_q;
    if (start_all_go_c) begin
      // The accumulator starts at 0, so the first bit never carries.
      baud_next.div      = div_start;
      baud_next.bit_left = div_start.int_part - DIV_INT_W'(1);
      baud_next.frac_acc = div_start.frac_part;
    end else if (bit_end) begin
      baud_next.bit_left = baud_q.div.int_part - DIV_INT_W'(1) + DIV_INT_W'(frac_carry);
      baud_next.frac_acc = frac_sum;
    end else begin
      baud_next.bit_left = baud_q.bit_left - DIV_INT_W'(1);
    end
  end

  // Between frames the state rests until the next start reloads it.
  always_comb begin
    baud_en_rep = {NUM_REP{start_all_go_c || fr_all_active_q}};
    baud_d_rep  = {NUM_REP{baud_next}};
  end

  ns_tmr_reg #(
      .WIDTH      ($bits(baud_state_t)),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_baud_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (baud_en_rep),
      .d_rep   (baud_d_rep),
      .q_rep   (baud_q_rep),
      .mismatch(baud_fr_mismatch_q)
  );

  always_comb begin
    baud_tx_bit_end_q = bit_end;
  end

endmodule
