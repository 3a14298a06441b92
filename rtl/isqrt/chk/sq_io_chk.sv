// Bound checker for the isqrt ports: valid/ready rules on both sides, results
// counted in and out, in_ready and out_valid cycle for cycle from its own copy
// of the stages and the output buffer, and each result's tag and value
// against its own radicand (root**2 + rem = X, rem <= 2*root).
// Simulation only: its reset-seen flag is the one initialised variable here.
module sq_io_chk
  import sq_pkg::*;
#(
    parameter  int unsigned RADICAND_W     = 32,
    parameter  int unsigned FRAC_BITS      = 0,
    parameter  int unsigned BITS_PER_CYCLE = 2,
    parameter  int unsigned TAG_W          = 8,
    localparam int unsigned ROOT_W         = root_width(RADICAND_W, FRAC_BITS),
    localparam int unsigned REM_W          = ROOT_W + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic [RADICAND_W-1:0] in_radicand,
    input logic [     TAG_W-1:0] in_tag,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [    ROOT_W-1:0] out_root,
    input logic [     REM_W-1:0] out_rem,
    input logic [     TAG_W-1:0] out_tag
);

  localparam int unsigned LATENCY = latency(ROOT_W, BITS_PER_CYCLE);
  localparam int unsigned NUM_STAGES = num_stages(ROOT_W, BITS_PER_CYCLE);
  // The output buffer holds at most two results.
  localparam int unsigned BUFFER_DEPTH = 2;
  // root**2 + rem is below 2**(2*ROOT_W + 1) even for a wrong result.
  localparam int unsigned CHECK_W = 2 * ROOT_W + 2;

  // Before the first reset the block holds random state and nothing can be
  // checked; this simulation-only flag is the one value known from time zero.
  /* verilator lint_off PROCASSINIT */  // flag must be known before any reset
  bit                                             reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  // The checker's own copy of the cycle-accurate rule: the stage slots,
  // which shift when its ready flop is high, and the output buffer as a
  // queue of at most two radicands, head at entry 0.
  logic                                           ready_q;
  logic        [  NUM_STAGES-1:0]                 stage_valid_q;
  logic        [  NUM_STAGES-1:0][RADICAND_W-1:0] stage_radicand_q;
  logic        [  NUM_STAGES-1:0][     TAG_W-1:0] stage_tag_q;
  int unsigned                                    queue_count_q;
  logic        [BUFFER_DEPTH-1:0][RADICAND_W-1:0] queue_radicand_q;
  logic        [BUFFER_DEPTH-1:0][     TAG_W-1:0] queue_tag_q;
  logic                                           out_of_reset_q;
  int unsigned                                    count_in_q;
  int unsigned                                    count_out_q;
  int unsigned                                    in_flight;
  logic                                           queue_pop;
  logic                                           queue_push;
  int unsigned                                    queue_count_next;
  logic                                           transfer_in;
  logic                                           transfer_out;
  logic        [     CHECK_W-1:0]                 scaled_expected;
  logic        [     CHECK_W-1:0]                 root_squared_plus_rem;
  logic        [       REM_W-1:0]                 root_twice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    transfer_in      = in_valid && in_ready;
    transfer_out     = out_valid && out_ready;
    queue_pop        = (queue_count_q != 0) && out_ready;
    queue_push       = ready_q && stage_valid_q[NUM_STAGES-1];
    queue_count_next = queue_count_q - int'(queue_pop) + int'(queue_push);
    in_flight        = queue_count_q;
    for (int k = 0; k < int'(NUM_STAGES); k++) begin
      in_flight = in_flight + int'(stage_valid_q[k]);
    end
    scaled_expected = CHECK_W'(queue_radicand_q[0]) << (2 * FRAC_BITS);
    root_squared_plus_rem = CHECK_W'(out_root) * CHECK_W'(out_root) + CHECK_W'(out_rem);
    root_twice = {out_root, 1'b0};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q        <= 1'b0;
      stage_valid_q  <= '0;
      queue_count_q  <= 0;
      out_of_reset_q <= 1'b0;
      count_in_q     <= 0;
      count_out_q    <= 0;
    end else begin
      out_of_reset_q <= 1'b1;
      ready_q        <= queue_count_next < BUFFER_DEPTH;
      queue_count_q  <= queue_count_next;
      if (ready_q) begin
        for (int k = int'(NUM_STAGES) - 1; k > 0; k--) begin
          stage_valid_q[k] <= stage_valid_q[k-1];
        end
        stage_valid_q[0] <= in_valid;
      end
      count_in_q  <= count_in_q + int'(transfer_in);
      count_out_q <= count_out_q + int'(transfer_out);
    end
  end

  always_ff @(posedge clk) begin
    if (ready_q) begin
      for (int k = int'(NUM_STAGES) - 1; k > 0; k--) begin
        stage_radicand_q[k] <= stage_radicand_q[k-1];
        stage_tag_q[k]      <= stage_tag_q[k-1];
      end
      stage_radicand_q[0] <= in_radicand;
      stage_tag_q[0]      <= in_tag;
    end
    // The head leaves, the entry behind it moves up, and a pushed result
    // joins at the tail that remains.
    if (queue_pop) begin
      queue_radicand_q[0] <= queue_radicand_q[1];
      queue_tag_q[0]      <= queue_tag_q[1];
    end
    if (queue_push) begin
      queue_radicand_q[queue_count_q-int'(queue_pop)] <= stage_radicand_q[NUM_STAGES-1];
      queue_tag_q[queue_count_q-int'(queue_pop)]      <= stage_tag_q[NUM_STAGES-1];
    end
  end

  in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    in_valid && !in_ready |=> in_valid && $stable(
      in_radicand
  ) && $stable(
      in_tag
  ))
  else $error("sq_io_chk: in_valid dropped or its radicand or tag changed before in_ready");

  out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    out_valid && !out_ready |=> out_valid && $stable(
      out_root
  ) && $stable(
      out_rem
  ) && $stable(
      out_tag
  ))
  else $error("sq_io_chk: out_valid dropped or a result output changed before out_ready");

  reset_quiet :
  assert property (@(posedge clk) disable iff (!reset_seen || $time == 0)
    !rst_n |-> !in_ready && !out_valid)
  else $error("sq_io_chk: in_ready or out_valid high during reset");

  ready_first_cycle_low :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    !out_of_reset_q |-> !in_ready)
  else $error("sq_io_chk: in_ready high in the cycle before cycle 0");

  ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    out_of_reset_q |-> (in_ready == (queue_count_q < BUFFER_DEPTH)))
  else $error("sq_io_chk: in_ready is not high exactly when the buffer holds fewer than two");

  // No result created: never more out than in, and the difference is what
  // the checker's own copy holds.
  none_created :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    (count_in_q - count_out_q) <= LATENCY + 1)
  else $error("sq_io_chk: more results out than radicands in, or more in flight than LATENCY + 1");

  none_lost :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    (count_in_q - count_out_q) == in_flight)
  else $error("sq_io_chk: results in flight differ from radicands in minus results out");

  exact_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    out_valid == (queue_count_q != 0))
  else $error("sq_io_chk: out_valid is not in the cycle the cycle-accurate rule gives");

  result_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    out_valid && (queue_count_q != 0) |-> (out_tag == queue_tag_q[0]))
  else $error("sq_io_chk: a result carries the wrong tag");

  result_value :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    out_valid && (queue_count_q != 0) |-> (root_squared_plus_rem == scaled_expected))
  else $error("sq_io_chk: out_root**2 + out_rem is not the radicand times 4**FRAC_BITS");

  remainder_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    out_valid |-> (out_rem <= root_twice))
  else $error("sq_io_chk: out_rem is above 2*out_root");

  // Cover points. A result is handed over when out_valid and out_ready are
  // high; its radicand is the head of the checker's copy of the buffer. The integer
  // root of that radicand is out_root without its FRAC_BITS fraction bits,
  // so squares and their neighbours are found at every FRAC_BITS.
  logic                  result_out;
  logic [RADICAND_W-1:0] result_radicand;
  logic [   CHECK_W-1:0] radicand_wide;
  logic [   CHECK_W-1:0] integer_root;
  logic [   CHECK_W-1:0] integer_root_squared;
  logic [   CHECK_W-1:0] next_root_squared;
  logic                  radicand_max;
  // This build's parameter values, as variables: each corner point below
  // exists in every build (so that a value no build tests is reported as
  // never hit) and can be hit only where its value is built.
  logic                  build_bits_per_cycle_1;
  logic                  build_bits_per_cycle_2;
  logic                  build_bits_per_cycle_4;
  logic                  build_integer;
  logic                  build_width_16;
  logic                  build_width_32;
  logic                  build_width_64;

  always_comb begin
    build_bits_per_cycle_1 = BITS_PER_CYCLE == 1;
    build_bits_per_cycle_2 = BITS_PER_CYCLE == 2;
    build_bits_per_cycle_4 = BITS_PER_CYCLE == 4;
    build_integer          = FRAC_BITS == 0;
    build_width_16         = RADICAND_W == 16;
    build_width_32         = RADICAND_W == 32;
    build_width_64         = RADICAND_W == 64;
  end

  always_comb begin
    result_out           = transfer_out && (queue_count_q != 0);
    result_radicand      = queue_radicand_q[0];
    radicand_wide        = CHECK_W'(result_radicand);
    integer_root         = CHECK_W'(out_root >> FRAC_BITS);
    integer_root_squared = integer_root * integer_root;
    next_root_squared    = (integer_root + CHECK_W'(1)) * (integer_root + CHECK_W'(1));
    radicand_max         = result_radicand == '1;
  end

  // Back-pressure: a stall, a stall held for LATENCY cycles, a held result
  // taken, an offer that waited for in_ready and was then taken, and a cycle
  // with a transfer on both sides.
  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    out_valid && !out_ready);

  c_stall_held :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    (out_valid && !out_ready) [* LATENCY]);

  c_stall_released :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    out_valid && !out_ready ##1 out_valid && out_ready);

  c_offer_waited :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    in_valid && !in_ready ##1 in_valid && in_ready);

  c_transfer_both :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    transfer_in && transfer_out);

  // Upstream violations: an offer withdrawn, or its radicand or tag changed,
  // while in_ready was low. Covered at the falling edge of the violating
  // cycle against the offer at the last rising edge, since in_valid_held
  // fails at the next rising edge and stops the simulation.
  logic                  offer_waiting_q;
  logic [RADICAND_W-1:0] offer_radicand_q;
  logic [     TAG_W-1:0] offer_tag_q;

  always_ff @(posedge clk) begin
    // Reset cycles hold no offer: the source may change its offer there.
    offer_waiting_q  <= rst_n && in_valid && !in_ready;
    offer_radicand_q <= in_radicand;
    offer_tag_q      <= in_tag;
  end

  c_offer_withdrawn :
  cover property (@(negedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    offer_waiting_q && !in_valid);

  c_offer_radicand_changed :
  cover property (@(negedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    offer_waiting_q && in_valid && (in_radicand != offer_radicand_q));

  c_offer_tag_changed :
  cover property (@(negedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    offer_waiting_q && in_valid && (in_tag != offer_tag_q));

  // Values, as results handed over.
  c_radicand_zero :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    result_out && (result_radicand == '0));

  c_radicand_one :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    result_out && (result_radicand == RADICAND_W'(1)));

  c_radicand_max :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    result_out && radicand_max);

  c_square :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    result_out && (result_radicand != '0) && (radicand_wide == integer_root_squared));

  c_square_minus_one :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    result_out && (result_radicand != '0) && (radicand_wide + CHECK_W'(1) == next_root_squared));

  c_square_plus_one :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    result_out && (integer_root != '0) && (radicand_wide == integer_root_squared + CHECK_W'(1)));

  c_remainder_max :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    result_out && (out_root != '0) && (out_rem == root_twice));

  // Reset with radicands in flight, and reset during a stall.
  c_reset_in_flight :
  cover property (@(posedge clk) disable iff (!reset_seen || $time == 0)
    rst_n && (in_flight != 0) ##1 !rst_n);

  c_reset_in_stall :
  cover property (@(posedge clk) disable iff (!reset_seen || $time == 0)
    rst_n && out_valid && !out_ready ##1 !rst_n);

  // The all-ones radicand at each tested parameter value: every
  // BITS_PER_CYCLE, FRAC_BITS zero and not, RADICAND_W 16, 32 and 64.
  c_max_bits_per_cycle_1 :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    build_bits_per_cycle_1 && result_out && radicand_max);

  c_max_bits_per_cycle_2 :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    build_bits_per_cycle_2 && result_out && radicand_max);

  c_max_bits_per_cycle_4 :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    build_bits_per_cycle_4 && result_out && radicand_max);

  c_max_integer :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    build_integer && result_out && radicand_max);

  c_max_fraction :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    !build_integer && result_out && radicand_max);

  c_max_width_16 :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    build_width_16 && result_out && radicand_max);

  c_max_width_32 :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    build_width_32 && result_out && radicand_max);

  c_max_width_64 :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen || $time == 0)
    build_width_64 && result_out && radicand_max);

endmodule

bind isqrt sq_io_chk #(
    .RADICAND_W    (RADICAND_W),
    .FRAC_BITS     (FRAC_BITS),
    .BITS_PER_CYCLE(BITS_PER_CYCLE),
    .TAG_W         (TAG_W)
) u_sq_io_chk (.*);
