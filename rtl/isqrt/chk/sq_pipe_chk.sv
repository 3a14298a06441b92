// Bound checker for sq_pipe: radicands into stage 1 minus those handed to
// sq_fix equal the set stage valid bits; each stage's valid bit is the
// accepted input of as many advancing cycles before; nothing moves on a hold.
// Simulation only: its reset-seen flag is the one initialised variable here.
module sq_pipe_chk
  import sq_pkg::*;
#(
    parameter  int unsigned RADICAND_W     = 32,
    parameter  int unsigned FRAC_BITS      = 0,
    parameter  int unsigned BITS_PER_CYCLE = 2,
    parameter  int unsigned TAG_W          = 8,
    localparam int unsigned ROOT_W         = root_width(RADICAND_W, FRAC_BITS),
    localparam int unsigned NUM_STAGES     = num_stages(ROOT_W, BITS_PER_CYCLE)
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic                                                             fix_pipe_advance_o,
    input logic                                                             pipe_fix_valid_l,
    input logic                                              [NUM_STAGES:0] stage_next_valid_k,
    /* verilator lint_off UNUSEDSIGNAL */  // link 0 is the input, free to change in a hold
    input sq_types#(RADICAND_W, FRAC_BITS, TAG_W)::partial_t [NUM_STAGES:0] stage_next_partial_k
    /* verilator lint_on UNUSEDSIGNAL */
);

  /* verilator lint_off PROCASSINIT */  // flag must be known before any reset
  bit                           reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  // The checker's own shift register of the accepted valid bits.
  logic        [NUM_STAGES-1:0] expected_valid_q;
  logic        [NUM_STAGES-1:0] stage_valid;
  int unsigned                  count_in_q;
  int unsigned                  count_out_q;
  int unsigned                  num_valid;
  logic                         enter_stage_one;
  logic                         leave_last_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    stage_valid      = stage_next_valid_k[NUM_STAGES:1];
    enter_stage_one  = fix_pipe_advance_o && stage_next_valid_k[0];
    leave_last_stage = fix_pipe_advance_o && pipe_fix_valid_l;
    num_valid        = 0;
    for (int k = 0; k < int'(NUM_STAGES); k++) begin
      num_valid = num_valid + int'(stage_valid[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid_q <= '0;
      count_in_q       <= 0;
      count_out_q      <= 0;
    end else begin
      if (fix_pipe_advance_o) begin
        expected_valid_q <= NUM_STAGES'({expected_valid_q, stage_next_valid_k[0]});
      end
      count_in_q  <= count_in_q + int'(enter_stage_one);
      count_out_q <= count_out_q + int'(leave_last_stage);
    end
  end

  counts_match :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    (count_in_q - count_out_q) == num_valid)
  else $error("sq_pipe_chk: radicands in minus radicands out differ from the set stage valid bits");

  stages_in_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    stage_valid == expected_valid_q)
  else
    $error("sq_pipe_chk: a stage valid bit is not the input valid of its age in advancing cycles");

  last_stage_is_link :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    pipe_fix_valid_l == stage_next_valid_k[NUM_STAGES])
  else $error("sq_pipe_chk: pipe_fix_valid_l is not the last stage's valid bit");

  hold_without_advance :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    !fix_pipe_advance_o |=> $stable(
      stage_valid
  ) && $stable(
      stage_next_partial_k[NUM_STAGES:1]
  ))
  else $error("sq_pipe_chk: a stage register changed in a cycle without advance");

  // Cover points. A stall holds the whole chain: every stage full, bubbles
  // frozen between radicands, and, over the run since reset, each stage seen
  // holding a radicand and each seen holding a bubble in some stall (one
  // point for every stage, whatever NUM_STAGES is).
  logic [NUM_STAGES-1:0] stalled_valid_seen_q;
  logic [NUM_STAGES-1:0] stalled_bubble_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_valid_seen_q  <= '0;
      stalled_bubble_seen_q <= '0;
    end else if (!fix_pipe_advance_o) begin
      stalled_valid_seen_q  <= stalled_valid_seen_q | stage_valid;
      stalled_bubble_seen_q <= stalled_bubble_seen_q | ~stage_valid;
    end
  end

  c_stall_full :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    !fix_pipe_advance_o && (stage_valid == '1));

  c_stall_with_bubbles :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    !fix_pipe_advance_o && (stage_valid != '1) && (stage_valid != '0));

  c_stall_empty_stages :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    !fix_pipe_advance_o && (stage_valid == '0));

  c_stall_every_stage_valid :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    stalled_valid_seen_q == '1);

  c_stall_every_stage_bubble :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    stalled_bubble_seen_q == '1);

endmodule

bind sq_pipe sq_pipe_chk #(
    .RADICAND_W    (RADICAND_W),
    .FRAC_BITS     (FRAC_BITS),
    .BITS_PER_CYCLE(BITS_PER_CYCLE),
    .TAG_W         (TAG_W)
) u_sq_pipe_chk (.*);
