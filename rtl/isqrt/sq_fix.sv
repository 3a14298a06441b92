// Final remainder correction and the two-entry output buffer. A negative last
// remainder is X - (Q+1)**2, so adding 2Q+1 gives X - Q**2. The second entry
// takes the result that arrives while the first is held, so the pipeline's
// advance and in_ready come from a flop and never from out_ready.
module sq_fix
  import sq_pkg::*;
#(
    parameter  int unsigned RADICAND_W     = 32,
    parameter  int unsigned FRAC_BITS      = 0,
    parameter  int unsigned BITS_PER_CYCLE = 2,
    parameter  int unsigned TAG_W          = 8,
    localparam int unsigned ROOT_W         = root_width(RADICAND_W, FRAC_BITS),
    localparam int unsigned REM_W          = ROOT_W + 1
) (
    input  logic                                                              clk,
    /* verilator lint_off SYNCASYNCNET */  // the bound checker samples rst_n in disable iff
    input  logic                                                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                              pipe_fix_valid_l,
    input  sq_types#(RADICAND_W, FRAC_BITS, TAG_W)::raw_result_t              pipe_fix_raw_l,
    input  logic                                                              out_ready,
    output logic                                                              fix_pipe_advance_o,
    output logic                                                              out_valid,
    output logic                                                 [ROOT_W-1:0] out_root,
    output logic                                                 [ REM_W-1:0] out_rem,
    output logic                                                 [ TAG_W-1:0] out_tag
);

  typedef sq_types#(RADICAND_W, FRAC_BITS, TAG_W)::result_t result_t;

  localparam int unsigned PART_REM_W = ROOT_W + 2;

  if (!radicand_w_legal(RADICAND_W)) begin : gen_radicand_w_check
    $fatal(1, "sq_fix: RADICAND_W must be even, 2 to 64");
  end
  if (!frac_bits_legal(FRAC_BITS)) begin : gen_frac_bits_check
    $fatal(1, "sq_fix: FRAC_BITS must be 0 to 16");
  end
  if (!bits_per_cycle_legal(BITS_PER_CYCLE, ROOT_W)) begin : gen_bits_per_cycle_check
    $fatal(1, "sq_fix: BITS_PER_CYCLE must be 1, 2 or 4 and divide ROOT_W");
  end
  if (!tag_w_legal(TAG_W)) begin : gen_tag_w_check
    $fatal(1, "sq_fix: TAG_W must be 1 to 64");
  end

  // The correction 2Q+1 is {Q, 1}.
  localparam logic CORRECTION_LSB = 1'b1;

  // First entry (the outputs), second entry (the skid) and the ready flop.
  logic                valid_q;
  result_t             result_q;
  logic                skid_valid_q;
  result_t             skid_q;
  logic                ready_q;
  result_t             result_next;
  result_t             first_next;
  logic                rem_negative;
  logic    [REM_W-1:0] rem_corrected;
  logic                push;
  logic                first_free;
  logic                result_waiting;
  logic                first_en;
  logic                skid_en;
  logic                skid_valid_next;

  always_comb begin
    rem_negative = pipe_fix_raw_l.rem[PART_REM_W-1];
    // The corrected remainder lies in 0 .. 2*root, so REM_W bits, modulo
    // 2**REM_W, hold it exactly; above them is only the sign.
    if (rem_negative) begin
      rem_corrected = REM_W'(pipe_fix_raw_l.rem) + {pipe_fix_raw_l.root, CORRECTION_LSB};
    end else begin
      rem_corrected = REM_W'(pipe_fix_raw_l.rem);
    end
    result_next.rem  = rem_corrected;
    result_next.root = pipe_fix_raw_l.root;
    result_next.tag  = pipe_fix_raw_l.tag;
  end

  // The pipeline advances only while ready_q is high, which means the second
  // entry is empty; a result then leaves the last stage into the buffer. The
  // first entry is free when empty or taken in this cycle, and refills from
  // the second entry, which holds the older result, before the pipeline.
  always_comb begin
    push            = ready_q && pipe_fix_valid_l;
    first_free      = !valid_q || out_ready;
    result_waiting  = skid_valid_q || push;
    first_en        = first_free && result_waiting;
    skid_en         = push && !first_free;
    skid_valid_next = result_waiting && !first_free;
    if (skid_valid_q) begin
      first_next = skid_q;
    end else begin
      first_next = result_next;
    end
  end

  // ready_q is the registered "second entry empty", low in reset, so nothing
  // enters the pipeline while its stages are held in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      if (first_free) begin
        valid_q <= result_waiting;
      end
      skid_valid_q <= skid_valid_next;
      ready_q      <= !skid_valid_next;
    end
  end

  // Loaded only with a valid result: the outputs keep the last one between results.
  always_ff @(posedge clk) begin
    if (first_en) begin
      result_q <= first_next;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_en) begin
      skid_q <= result_next;
    end
  end

  always_comb begin
    fix_pipe_advance_o = ready_q;
    out_valid          = valid_q;
    out_root           = result_q.root;
    out_rem            = result_q.rem;
    out_tag            = result_q.tag;
  end

endmodule
