// isqrt shared definitions: parameter rules, derived widths and latency, the
// non-restoring operand suffixes and the packed structs between the units.
package sq_pkg;

  // Parameter limits; every module that takes the parameters checks them
  // with the rule functions below.
  localparam int unsigned MIN_RADICAND_W = 2;
  localparam int unsigned MAX_RADICAND_W = 64;
  localparam int unsigned MAX_FRAC_BITS = 16;
  localparam int unsigned MIN_TAG_W = 1;
  localparam int unsigned MAX_TAG_W = 64;

  // Each iteration takes one pair of radicand bits.
  localparam int unsigned PAIR_W = 2;

  // Low bits of the operand {Q, suffix}: 4Q+1 is subtracted from a
  // non-negative partial remainder, 4Q+3 added to a negative one.
  localparam logic [PAIR_W-1:0] SUB_SUFFIX = 2'b01;
  localparam logic [PAIR_W-1:0] ADD_SUFFIX = 2'b11;
  // Shifted in below the radicand: beyond x come the FRAC_BITS zero pairs.
  localparam logic [PAIR_W-1:0] ZERO_PAIR = 2'b00;

  /* verilator coverage_off */  // constant functions: run only at elaboration, never in simulation
  function automatic bit radicand_w_legal(input int unsigned radicand_w);
    return (radicand_w >= MIN_RADICAND_W) && (radicand_w <= MAX_RADICAND_W)
        && (radicand_w % PAIR_W == 0);
  endfunction

  function automatic bit frac_bits_legal(input int unsigned frac_bits);
    return frac_bits <= MAX_FRAC_BITS;
  endfunction

  function automatic bit tag_w_legal(input int unsigned tag_w);
    return (tag_w >= MIN_TAG_W) && (tag_w <= MAX_TAG_W);
  endfunction

  // Root bits: the radicand's pairs plus one per fraction bit.
  function automatic int unsigned root_width(input int unsigned radicand_w,
                                             input int unsigned frac_bits);
    return radicand_w / PAIR_W + frac_bits;
  endfunction

  function automatic bit bits_per_cycle_legal(input int unsigned bits_per_cycle,
                                              input int unsigned root_w);
    return (bits_per_cycle == 1 || bits_per_cycle == 2 || bits_per_cycle == 4)
        && (root_w % bits_per_cycle == 0);
  endfunction

  // Zero for an illegal BITS_PER_CYCLE, which the checks then reject.
  function automatic int unsigned num_stages(input int unsigned root_w,
                                             input int unsigned bits_per_cycle);
    return (bits_per_cycle == 0) ? 0 : root_w / bits_per_cycle;
  endfunction

  // Accept to result: one cycle per stage register, one for the output register.
  function automatic int unsigned latency(input int unsigned root_w,
                                          input int unsigned bits_per_cycle);
    return num_stages(root_w, bits_per_cycle) + 1;
  endfunction

  // After iteration j (1-based) the partial remainder lies in
  // -(2Q+1) .. 2Q with Q < 2**j: j+2 bits of two's complement.
  function automatic int unsigned iteration_width(input int unsigned iteration);
    return iteration + PAIR_W;
  endfunction
  /* verilator coverage_on */

  // Width-dependent types. The class is only a parameterized namespace for
  // typedefs: it is never constructed.
  /* verilator lint_off DECLFILENAME */  // a type namespace inside the package, not a file's unit
  /* verilator coverage_off */  // never constructed: its implicit constructor never runs
  class sq_types #(
      int unsigned RADICAND_W = 32,
      int unsigned FRAC_BITS  = 0,
      int unsigned TAG_W      = 8
  );
    localparam int unsigned ROOT_W = root_width(RADICAND_W, FRAC_BITS);
    // The remainder is at most 2*root; the partial one also needs a sign.
    localparam int unsigned REM_W = ROOT_W + 1;
    localparam int unsigned PART_REM_W = ROOT_W + 2;

    // Between stages: the unused radicand bits at the top, the root so far
    // right-aligned, the partial remainder sign-extended.
    typedef struct packed {
      logic [PART_REM_W-1:0] rem;
      logic [ROOT_W-1:0]     root;
      logic [RADICAND_W-1:0] radicand;
      logic [TAG_W-1:0]      tag;
    } partial_t;

    // Last stage to the correction: the remainder may still be negative.
    typedef struct packed {
      logic [PART_REM_W-1:0] rem;
      logic [ROOT_W-1:0]     root;
      logic [TAG_W-1:0]      tag;
    } raw_result_t;

    typedef struct packed {
      logic [REM_W-1:0]  rem;
      logic [ROOT_W-1:0] root;
      logic [TAG_W-1:0]  tag;
    } result_t;
  endclass
  /* verilator coverage_on */
  /* verilator lint_on DECLFILENAME */

endpackage
