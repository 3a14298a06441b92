// The chain of square-root stages from the input ports to the last stage
// register, and in_ready. Every stage register loads on advance and holds
// otherwise; advance is sq_fix's ready flop, high while its buffer has room.
module sq_pipe
  import sq_pkg::*;
#(
    parameter  int unsigned RADICAND_W     = 32,
    parameter  int unsigned FRAC_BITS      = 0,
    parameter  int unsigned BITS_PER_CYCLE = 2,
    parameter  int unsigned TAG_W          = 8,
    localparam int unsigned ROOT_W         = root_width(RADICAND_W, FRAC_BITS)
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */  // the bound checker samples rst_n in disable iff
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic in_valid,
    input logic [RADICAND_W-1:0] in_radicand,
    input logic [TAG_W-1:0] in_tag,
    output logic in_ready,
    input logic fix_pipe_advance_o,
    output logic pipe_fix_valid_l,
    output sq_types#(RADICAND_W, FRAC_BITS, TAG_W)::raw_result_t pipe_fix_raw_l
);

  typedef sq_types#(RADICAND_W, FRAC_BITS, TAG_W)::partial_t partial_t;

  localparam int unsigned NUM_STAGES = num_stages(ROOT_W, BITS_PER_CYCLE);

  if (!radicand_w_legal(RADICAND_W)) begin : gen_radicand_w_check
    $fatal(1, "sq_pipe: RADICAND_W must be even, 2 to 64");
  end
  if (!frac_bits_legal(FRAC_BITS)) begin : gen_frac_bits_check
    $fatal(1, "sq_pipe: FRAC_BITS must be 0 to 16");
  end
  if (!bits_per_cycle_legal(BITS_PER_CYCLE, ROOT_W)) begin : gen_bits_per_cycle_check
    $fatal(1, "sq_pipe: BITS_PER_CYCLE must be 1, 2 or 4 and divide ROOT_W");
  end
  if (!tag_w_legal(TAG_W)) begin : gen_tag_w_check
    $fatal(1, "sq_pipe: TAG_W must be 1 to 64");
  end

  // Link k is the register of stage k; link 0 is the radicand accepted in
  // this cycle, with the recurrence's starting values R = 0, Q = 0.
  logic     [NUM_STAGES:0] stage_next_valid_k;
  partial_t [NUM_STAGES:0] stage_next_partial_k;

  // Stage 1 loads only on advance, which is low in reset and in the cycle
  // before cycle 0, so in_valid needs no gate of its own.
  always_comb begin
    in_ready                         = fix_pipe_advance_o;
    stage_next_valid_k[0]            = in_valid;
    stage_next_partial_k[0].rem      = '0;
    stage_next_partial_k[0].root     = '0;
    stage_next_partial_k[0].radicand = in_radicand;
    stage_next_partial_k[0].tag      = in_tag;
  end

  for (genvar k = 1; k <= NUM_STAGES; k++) begin : gen_stage
    sq_stage #(
        .RADICAND_W    (RADICAND_W),
        .FRAC_BITS     (FRAC_BITS),
        .BITS_PER_CYCLE(BITS_PER_CYCLE),
        .TAG_W         (TAG_W),
        .STAGE         (k)
    ) u_stage (
        .clk                 (clk),
        .rst_n               (rst_n),
        .fix_all_advance_o   (fix_pipe_advance_o),
        .prev_stage_valid_k  (stage_next_valid_k[k-1]),
        .prev_stage_partial_k(stage_next_partial_k[k-1]),
        .stage_next_valid_k  (stage_next_valid_k[k]),
        .stage_next_partial_k(stage_next_partial_k[k])
    );
  end

  always_comb begin
    pipe_fix_valid_l    = stage_next_valid_k[NUM_STAGES];
    pipe_fix_raw_l.rem  = stage_next_partial_k[NUM_STAGES].rem;
    pipe_fix_raw_l.root = stage_next_partial_k[NUM_STAGES].root;
    pipe_fix_raw_l.tag  = stage_next_partial_k[NUM_STAGES].tag;
  end

endmodule
