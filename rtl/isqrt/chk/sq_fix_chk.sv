// Bound checker for sq_fix: the correction of a negative raw remainder by
// 2Q+1 with root and tag unchanged, remainder in 0 .. 2*root, and the output
// buffer against the checker's own queue of two; advance is "skid empty".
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
    input logic                                                              skid_valid_q,
    input logic                                                              out_valid,
    input logic                                                 [ROOT_W-1:0] out_root,
    input logic                                                 [ REM_W-1:0] out_rem,
    input logic                                                 [ TAG_W-1:0] out_tag
);

  // Wide enough for raw + 2Q + 1 without wrapping.
  localparam int unsigned SUM_W = PART_REM_W + 1;
  localparam int unsigned BUFFER_DEPTH = 2;

  typedef sq_types#(RADICAND_W, FRAC_BITS, TAG_W)::result_t result_t;

  /* verilator lint_off PROCASSINIT */  // flag must be known before any reset
  bit                             reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic signed [       SUM_W-1:0] raw_value;
  logic signed [       SUM_W-1:0] corrected_value;
  logic        [       REM_W-1:0] root_twice;
  result_t                        corrected;
  result_t                        shown;
  logic                           push;
  logic                           pop;
  logic                           first_load;
  // The checker's own buffer: the results that left the last stage and
  // were not yet taken, oldest at entry 0.
  int unsigned                    queue_count_q;
  // Low in the cycle that releases reset, where advance is still low.
  logic                           out_of_reset_q;
  result_t     [BUFFER_DEPTH-1:0] queue_q;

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
    corrected.rem  = REM_W'(corrected_value);
    corrected.root = pipe_fix_raw_l.root;
    corrected.tag  = pipe_fix_raw_l.tag;
    shown.rem      = out_rem;
    shown.root     = out_root;
    shown.tag      = out_tag;
    root_twice     = {out_root, 1'b0};
    push           = pipe_fix_valid_l && fix_pipe_advance_o;
    pop            = out_valid && out_ready;
    // The first entry loads when it is free and a result waits in the skid
    // entry or arrives.
    first_load     = (!out_valid || out_ready) && (skid_valid_q || push);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      queue_count_q  <= 0;
    end else begin
      out_of_reset_q <= 1'b1;
      queue_count_q  <= queue_count_q - int'(pop && (queue_count_q != 0)) + int'(push);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      queue_q[0] <= queue_q[1];
    end
    if (push) begin
      queue_q[queue_count_q-int'(pop&&(queue_count_q!=0))] <= corrected;
    end
  end

  advance_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    fix_pipe_advance_o == (out_of_reset_q && !skid_valid_q))
  else
    $error(
        "sq_fix_chk: advance is not high exactly when the skid entry is empty (from cycle 0 on)"
    );

  corrected_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    pipe_fix_valid_l |-> (corrected_value >= 0) && (corrected_value <= SUM_W'({pipe_fix_raw_l.root, 1'b0})))
  else $error("sq_fix_chk: the corrected remainder is outside 0 .. 2*root");

  skid_behind_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    skid_valid_q |-> out_valid)
  else $error("sq_fix_chk: the skid entry holds a result while the first entry is empty");

  // A queue of at most two, in the order the results left the last stage:
  // out_valid and the skid entry's valid from its fill, the outputs its head.
  buffer_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    (out_valid == (queue_count_q != 0)) && (skid_valid_q == (queue_count_q == BUFFER_DEPTH)))
  else $error("sq_fix_chk: a result was lost or created in the output buffer");

  buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    push |-> (queue_count_q - int'(pop) < BUFFER_DEPTH))
  else $error("sq_fix_chk: a result left the last stage into a full buffer");

  buffer_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    out_valid && (queue_count_q != 0) |-> (shown == queue_q[0]))
  else $error("sq_fix_chk: the outputs are not the oldest corrected result in the buffer");

  outputs_change_on_load :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0) !$stable(
      shown
  ) |-> $past(
      first_load
  ))
  else $error("sq_fix_chk: the result outputs changed without a load of the first entry");

  remainder_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    out_valid |-> (out_rem <= root_twice))
  else $error("sq_fix_chk: out_rem is above 2*out_root");

  // Cover points: a result loaded with and without the final correction, a
  // bubble after a result, a result held with another arriving; the skid
  // entry filled, released into the first entry and held full (in_ready
  // low); a result straight into a first entry taken in the same cycle; a
  // bubble that leaves the last stage while the first entry is held.
  c_correction :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    push && (raw_value < 0));

  c_no_correction :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    push && (raw_value >= 0));

  c_bubble_after_result :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    out_valid && out_ready && !pipe_fix_valid_l);

  c_result_held :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    out_valid && !out_ready && pipe_fix_valid_l);

  c_skid_filled :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    push && out_valid && !out_ready);

  c_skid_released :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    skid_valid_q && out_ready);

  c_buffer_full_held :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    skid_valid_q && !out_ready);

  c_through_taken_first :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    push && out_valid && out_ready && !skid_valid_q);

  c_bubble_vanished :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    fix_pipe_advance_o && !pipe_fix_valid_l && out_valid && !out_ready);

endmodule

bind sq_fix sq_fix_chk #(
    .RADICAND_W(RADICAND_W),
    .FRAC_BITS (FRAC_BITS),
    .TAG_W     (TAG_W)
) u_sq_fix_chk (.*);
