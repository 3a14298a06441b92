// Bound checker for sq_stage: a valid register holds a partial remainder in
// -(2Q+1) .. 2Q with its last root bit the inverted sign, and holds without
// advance. Simulation only: its reset-seen flag is the one initialised variable.
module sq_stage_chk
  import sq_pkg::*;
#(
    parameter  int unsigned RADICAND_W = 32,
    parameter  int unsigned FRAC_BITS  = 0,
    parameter  int unsigned TAG_W      = 8,
    localparam int unsigned ROOT_W     = root_width(RADICAND_W, FRAC_BITS),
    localparam int unsigned PART_REM_W = ROOT_W + 2
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              fix_all_advance_o,
    input logic                                              valid_q,
    input sq_types#(RADICAND_W, FRAC_BITS, TAG_W)::partial_t partial_q
);

  // One bit wider than the remainder, so 2Q and -(2Q+1) are both in range.
  localparam int unsigned BOUND_W = PART_REM_W + 1;

  /* verilator lint_off PROCASSINIT */  // flag must be known before any reset
  bit                        reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic signed [BOUND_W-1:0] rem_value;
  logic signed [BOUND_W-1:0] upper_bound;
  logic signed [BOUND_W-1:0] lower_bound;
  logic                      rem_in_bounds;
  logic                      root_bit_is_sign;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    rem_value        = BOUND_W'($signed(partial_q.rem));
    upper_bound      = BOUND_W'({partial_q.root, 1'b0});
    lower_bound      = -(upper_bound + BOUND_W'(1));
    rem_in_bounds    = (rem_value <= upper_bound) && (rem_value >= lower_bound);
    root_bit_is_sign = partial_q.root[0] == !partial_q.rem[PART_REM_W-1];
  end

  rem_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    valid_q |-> rem_in_bounds)
  else $error("sq_stage_chk: partial remainder outside -(2Q+1) .. 2Q");

  root_bit_from_sign :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    valid_q |-> root_bit_is_sign)
  else $error("sq_stage_chk: last root bit is not the inverted sign of the partial remainder");

  hold_without_advance :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    !fix_all_advance_o |=> $stable(
      valid_q
  ) && $stable(
      partial_q
  ))
  else $error("sq_stage_chk: the stage register changed in a cycle without advance");

  // Cover points, over every stage of every build: the partial remainder at
  // each end of its range (one below the next square, and an exact square
  // whose last root bit is 0) and of either sign, and a stage register
  // holding a radicand in a stall.
  c_rem_at_upper_bound :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    valid_q && (rem_value == upper_bound));

  c_rem_at_lower_bound :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    valid_q && (rem_value == lower_bound));

  c_rem_negative :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    valid_q && (rem_value < 0));

  c_rem_non_negative :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    valid_q && (rem_value >= 0));

  c_stage_held :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    !fix_all_advance_o && valid_q);

endmodule

bind sq_stage sq_stage_chk #(
    .RADICAND_W(RADICAND_W),
    .FRAC_BITS (FRAC_BITS),
    .TAG_W     (TAG_W)
) u_sq_stage_chk (.*);
