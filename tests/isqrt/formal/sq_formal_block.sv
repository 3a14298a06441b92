// Formal harness of isqrt at a reduced radicand width: the valid/ready rules
// on both sides, results neither created nor lost, and one watched radicand
// (any one: the input watch picks it) comes out in its turn with its tag and
// the exact root and remainder. Reset in the first cycle; the upstream keeps
// its offers. Formal only: its own registers start from known values.
module sq_formal_block
  import sq_pkg::*;
#(
    parameter  int unsigned RADICAND_W     = 8,
    parameter  int unsigned FRAC_BITS      = 0,
    parameter  int unsigned BITS_PER_CYCLE = 1,
    parameter  int unsigned TAG_W          = 2,
    localparam int unsigned ROOT_W         = root_width(RADICAND_W, FRAC_BITS),
    localparam int unsigned REM_W          = ROOT_W + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic [RADICAND_W-1:0] in_radicand,
    input logic [     TAG_W-1:0] in_tag,
    input logic                  out_ready,
    // Picks the radicand accepted in this cycle as the watched one.
    input logic                  watch
);

  localparam int unsigned NUM_STAGES = num_stages(ROOT_W, BITS_PER_CYCLE);
  localparam int unsigned LATENCY = latency(ROOT_W, BITS_PER_CYCLE);
  localparam int unsigned PART_REM_W = ROOT_W + 2;
  // Products of roots up to 2**ROOT_W and the scaled radicand, signed.
  localparam int unsigned WIDE_W = 2 * ROOT_W + 4;
  localparam int unsigned COUNT_W = $clog2(LATENCY + 3);
  // Position of the watched radicand: 1 .. NUM_STAGES a stage, then the buffer.
  localparam int unsigned IN_BUFFER = NUM_STAGES + 1;
  localparam int unsigned POS_W = $clog2(IN_BUFFER + 1);

  typedef sq_types#(RADICAND_W, FRAC_BITS, TAG_W)::partial_t partial_t;
  typedef sq_types#(RADICAND_W, FRAC_BITS, TAG_W)::result_t result_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  logic              in_ready;
  logic              out_valid;
  logic [ROOT_W-1:0] out_root;
  logic [ REM_W-1:0] out_rem;
  logic [ TAG_W-1:0] out_tag;

  isqrt #(
      .RADICAND_W    (RADICAND_W),
      .FRAC_BITS     (FRAC_BITS),
      .BITS_PER_CYCLE(BITS_PER_CYCLE),
      .TAG_W         (TAG_W)
  ) dut (
      .*
  );

  // The leading 2j bits of the scaled radicand X = x * 4**FRAC_BITS.
  function automatic wide_t leading(input logic [RADICAND_W-1:0] radicand, input int j);
    return wide_t'((wide_t'(radicand) << (2 * FRAC_BITS)) >> (2 * (ROOT_W - j)));
  endfunction

  // The Algorithm section's invariant after iteration j: Q = floor(sqrt(X_j)),
  // R = X_j - Q**2 when R >= 0, else X_j - (Q+1)**2.
  function automatic logic partial_exact(input partial_t partial,
                                         input logic [RADICAND_W-1:0] radicand, input int j);
    wide_t part_x;
    wide_t root;
    wide_t rem;
    part_x = leading(radicand, j);
    root = wide_t'(partial.root);
    rem = wide_t'($signed(partial.rem));
    return (root * root <= part_x) && (part_x < (root + 1) * (root + 1))
        && (rem == ((rem >= 0) ? part_x - root * root : part_x - (root + 1) * (root + 1)))
        && (partial.radicand == RADICAND_W'(radicand << (2 * j)));
  endfunction

  // The Ports section's result: root**2 <= X < (root+1)**2, rem = X - root**2.
  function automatic logic result_exact(input result_t result,
                                        input logic [RADICAND_W-1:0] radicand);
    wide_t scaled;
    wide_t root;
    scaled = leading(radicand, ROOT_W);
    root   = wide_t'(result.root);
    return (root * root <= scaled) && (scaled < (root + 1) * (root + 1))
        && (wide_t'(result.rem) == scaled - root * root);
  endfunction

  logic transfer_in;
  logic transfer_out;

  always_comb begin
    transfer_in  = in_valid && in_ready;
    transfer_out = out_valid && out_ready;
  end

  // ---------------------------------------------------------------------------
  // Assumptions: reset in the first cycle; the upstream holds a raised offer,
  // unchanged, until in_ready (the Handshake section's obligation).
  // ---------------------------------------------------------------------------
  logic                  first_cycle_q = 1'b1;
  logic                  offer_waiting_q = 1'b0;
  logic [RADICAND_W-1:0] offer_radicand_q;
  logic [     TAG_W-1:0] offer_tag_q;

  always_ff @(posedge clk) begin
    first_cycle_q    <= 1'b0;
    offer_waiting_q  <= rst_n && in_valid && !in_ready;
    offer_radicand_q <= in_radicand;
    offer_tag_q      <= in_tag;
  end

  u_reset_first :
  assume property (@(posedge clk) !first_cycle_q || !rst_n);

  u_offer_held :
  assume property (@(posedge clk)
      !(rst_n && offer_waiting_q) || (in_valid && (in_radicand == offer_radicand_q)
      && (in_tag == offer_tag_q)));

  // ---------------------------------------------------------------------------
  // The harness's record: results in flight (accepted, not yet taken), and
  // the watched radicand with its place and the number of results ahead.
  // ---------------------------------------------------------------------------
  logic [   COUNT_W-1:0] in_flight_q;
  logic                  armed_q;
  logic [     POS_W-1:0] pos_q;
  logic [   COUNT_W-1:0] ahead_q;
  logic [RADICAND_W-1:0] watch_radicand_q;
  logic [     TAG_W-1:0] watch_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      armed_q     <= 1'b0;
      pos_q       <= '0;
      ahead_q     <= '0;
    end else begin
      in_flight_q <= in_flight_q + COUNT_W'(transfer_in) - COUNT_W'(transfer_out);
      if (!armed_q) begin
        if (transfer_in && watch) begin
          armed_q <= 1'b1;
          pos_q   <= POS_W'(1);
          ahead_q <= in_flight_q - COUNT_W'(transfer_out);
        end
      end else begin
        if ((pos_q != POS_W'(IN_BUFFER)) && in_ready) begin
          pos_q <= pos_q + POS_W'(1);
        end
        if (transfer_out) begin
          if (ahead_q == '0) begin
            armed_q <= 1'b0;
          end else begin
            ahead_q <= ahead_q - COUNT_W'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!armed_q && transfer_in && watch) begin
      watch_radicand_q <= in_radicand;
      watch_tag_q      <= in_tag;
    end
  end

  // Last cycle's outputs, for the hold rule, and rst_n.
  logic    held_q = 1'b0;
  logic    rst_n_q = 1'b0;
  result_t shown;
  result_t shown_q;

  always_comb begin
    shown.root = out_root;
    shown.rem  = out_rem;
    shown.tag  = out_tag;
  end

  always_ff @(posedge clk) begin
    held_q  <= rst_n && out_valid && !out_ready;
    rst_n_q <= rst_n;
    shown_q <= shown;
  end

  // What the block holds, read by hierarchical name: every stage's valid bit
  // and register, and the buffer.
  logic     [NUM_STAGES:1] stage_valid;
  partial_t [NUM_STAGES:1] stage_partial;
  logic                    skid_valid;
  result_t                 skid;
  logic     [ COUNT_W-1:0] held_count;
  logic     [ COUNT_W-1:0] ahead_held;

  for (genvar k = 1; k <= int'(NUM_STAGES); k++) begin : gen_stage
    always_comb begin
      stage_valid[k]   = dut.u_pipe.gen_stage[k].u_stage.valid_q;
      stage_partial[k] = dut.u_pipe.gen_stage[k].u_stage.partial_q;
    end
  end

  always_comb begin
    skid_valid = dut.u_fix.skid_valid_q;
    skid       = dut.u_fix.skid_q;
    held_count = COUNT_W'(out_valid) + COUNT_W'(skid_valid);
    ahead_held = COUNT_W'(out_valid) + COUNT_W'(skid_valid);
    for (int k = 1; k <= int'(NUM_STAGES); k++) begin
      held_count = held_count + COUNT_W'(stage_valid[k]);
      if (k > int'(pos_q)) begin
        ahead_held = ahead_held + COUNT_W'(stage_valid[k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties.
  // ---------------------------------------------------------------------------
  // Downstream: a raised out_valid holds with its result until out_ready.
  a_out_held :
  assert property (@(posedge clk) !(rst_n && held_q) || (out_valid && (shown == shown_q)));

  // Reset: in_ready and out_valid low.
  a_reset_quiet :
  assert property (@(posedge clk) rst_n || (!in_ready && !out_valid));

  // Upstream: in_ready from cycle 0 on is high exactly when the buffer holds
  // fewer than two results (the skid entry is empty); low in the cycle that
  // releases reset.
  a_ready_rule :
  assert property (@(posedge clk) !rst_n || (in_ready == (rst_n_q && !skid_valid)));

  // None created, none lost: the results the block holds are those
  // accepted and not yet taken, never more than LATENCY + 1.
  a_none_created_or_lost :
  assert property (@(posedge clk) !rst_n || (held_count == in_flight_q));

  a_in_flight_bound :
  assert property (@(posedge clk) in_flight_q <= COUNT_W'(LATENCY + 1));

  // The watched radicand, once all results ahead of it are taken, is on the
  // outputs with its tag and its exact root and remainder: results leave in
  // order, none is lost, each is exact.
  a_watched_in_turn_and_exact :
  assert property (@(posedge clk)
      !(rst_n && armed_q && (pos_q == POS_W'(IN_BUFFER)) && (ahead_q == '0))
      || (out_valid && (out_tag == watch_tag_q) && result_exact(
      shown, watch_radicand_q
  )));

  // ---------------------------------------------------------------------------
  // Induction helpers: the watched radicand's stage holds it with the exact
  // partial root and remainder of its iterations; in the buffer it is the
  // first entry or, with one result ahead, the skid entry; the count ahead is
  // what the block holds ahead of it.
  // ---------------------------------------------------------------------------
  logic watched_stage_ok;

  always_comb begin
    watched_stage_ok = 1'b1;
    for (int k = 1; k <= int'(NUM_STAGES); k++) begin
      if (int'(pos_q) == k) begin
        watched_stage_ok = stage_valid[k] && (stage_partial[k].tag == watch_tag_q) &&
            partial_exact(stage_partial[k], watch_radicand_q, k * int'(BITS_PER_CYCLE));
      end
    end
  end

  h_watched_stage :
  assert property (@(posedge clk)
      !(rst_n && armed_q && (pos_q != POS_W'(IN_BUFFER))) || watched_stage_ok);

  h_watched_skid :
  assert property (@(posedge clk)
      !(rst_n && armed_q && (pos_q == POS_W'(IN_BUFFER)) && (ahead_q != '0))
      || ((ahead_q == COUNT_W'(1)) && skid_valid && (skid.tag == watch_tag_q)
          && result_exact(
      skid, watch_radicand_q
  )));

  h_ahead :
  assert property (@(posedge clk)
      !(rst_n && armed_q && (pos_q != POS_W'(IN_BUFFER))) || (ahead_q == ahead_held));

  h_pos_range :
  assert property (@(posedge clk)
      !armed_q || ((pos_q >= POS_W'(1)) && (pos_q <= POS_W'(IN_BUFFER))));

  h_skid_behind_first :
  assert property (@(posedge clk) !skid_valid || out_valid);

endmodule
