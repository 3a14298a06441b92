// Bound checker for sq_fix: advance rule, the correction of a negative raw
// remainder by 2Q+1 with root and tag unchanged, remainder in 0 .. 2*root.
// Simulation only: its reset-seen flag is the one initialised variable here.
module sq_fix_chk
  import sq_pkg::*;
#(
    parameter  int unsigned RADICAND_W = 32,
    parameter  int unsigned FRAC_BITS  = 0,
    parameter  int unsigned TAG_W      = 8,
    localparam int unsigned ROOT_W     = root_width(RADICAND_W, FRAC_BITS),
    localparam int unsigned REM_W      = ROOT_W + 1,
    localparam int unsigned PART_REM_W = ROOT_W + 2
) (
    input logic                                                              clk,
    input logic                                                              rst_n,
    input logic                                                              pipe_fix_valid_l,
    input sq_types#(RADICAND_W, FRAC_BITS, TAG_W)::raw_result_t              pipe_fix_raw_l,
    input logic                                                              out_ready,
    input logic                                                              fix_pipe_advance_o,
    input logic                                                              out_valid,
    input logic                                                 [ROOT_W-1:0] out_root,
    input logic                                                 [ REM_W-1:0] out_rem,
    input logic                                                 [ TAG_W-1:0] out_tag
);

  // Wide enough for raw + 2Q + 1 without wrapping.
  localparam int unsigned SUM_W = PART_REM_W + 1;

  /* verilator lint_off PROCASSINIT */  // flag must be known before any reset
  bit                      reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic signed [SUM_W-1:0] raw_value;
  logic signed [SUM_W-1:0] corrected_value;
  logic        [REM_W-1:0] root_twice;
  logic                    load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    raw_value = SUM_W'($signed(pipe_fix_raw_l.rem));
    if (raw_value < 0) begin
      corrected_value = raw_value + SUM_W'({pipe_fix_raw_l.root, 1'b1});
    end else begin
      corrected_value = raw_value;
    end
    root_twice = {out_root, 1'b0};
    load = pipe_fix_valid_l && fix_pipe_advance_o;
  end

  advance_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    fix_pipe_advance_o == (!out_valid || out_ready))
  else $error("sq_fix_chk: advance is not !out_valid || out_ready");

  corrected_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    pipe_fix_valid_l |-> (corrected_value >= 0) && (corrected_value <= SUM_W'({pipe_fix_raw_l.root, 1'b0})))
  else $error("sq_fix_chk: the corrected remainder is outside 0 .. 2*root");

  result_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    load |=> out_valid && (out_rem == REM_W'($past(
      corrected_value
  ))) && (out_root == $past(
      pipe_fix_raw_l.root
  )) && (out_tag == $past(
      pipe_fix_raw_l.tag
  )))
  else $error("sq_fix_chk: the output register did not take the corrected result");

  bubble_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    fix_pipe_advance_o && !pipe_fix_valid_l |=> !out_valid && $stable(
      out_root
  ) && $stable(
      out_rem
  ) && $stable(
      out_tag
  ))
  else $error("sq_fix_chk: a bubble raised out_valid or changed the result outputs");

  remainder_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    out_valid |-> (out_rem <= root_twice))
  else $error("sq_fix_chk: out_rem is above 2*out_root");

  // Cover points: a result loaded with and without the final correction, a
  // bubble that clears out_valid after a result, and a result held in a stall.
  c_correction :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    load && (raw_value < 0));

  c_no_correction :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    load && (raw_value >= 0));

  c_bubble_after_result :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    out_valid && out_ready && !pipe_fix_valid_l);

  c_result_held :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    out_valid && !out_ready && pipe_fix_valid_l);

endmodule

bind sq_fix sq_fix_chk #(
    .RADICAND_W(RADICAND_W),
    .FRAC_BITS (FRAC_BITS),
    .TAG_W     (TAG_W)
) u_sq_fix_chk (.*);
