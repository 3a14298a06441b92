// Age-matrix arbiter over the capture registers. The pick register holds the
// channel the packer works on; when that one is drained it takes the next
// pick, made one cycle ahead: the oldest other capture, or, with none, a hit
// captured in this cycle; among captures of one cycle the first at or after
// the round-robin pointer. Matrix, pointer and pick register in TMR.
module eb_age_arb
  import eb_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter int unsigned NUM_CH   = 16,
    parameter int unsigned TMR_CTRL = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [    NUM_CH-1:0] hit_strobe,
    input  logic [    NUM_CH-1:0] cap_arb_valid_c,
    input  logic [    NUM_CH-1:0] cap_arb_load_c,
    input  logic [    NUM_CH-1:0] pack_all_drain_p,
    output logic [    NUM_CH-1:0] arb_pack_grant_c,
    output logic [CH_FIELD_W-1:0] arb_pack_channel_c,
    output logic                  arb_ring_tmr_err_q
);

  localparam int unsigned NUM_REP = num_replicas(TMR_CTRL);
  localparam int unsigned RR_W = $clog2(NUM_CH);
  localparam logic [RR_W-1:0] LAST_CH = RR_W'(NUM_CH - 1);
  localparam int unsigned AGE_BITS = age_matrix_bits(NUM_CH);

  if (NUM_CH < MIN_NUM_CH || NUM_CH > MAX_NUM_CH) begin : gen_num_ch_check
    $fatal(1, "eb_age_arb: NUM_CH must be 2 to 16");
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "eb_age_arb: TMR_CTRL must be 0 or 1");
  end

  // older[i][j]: channel i's capture was taken in an earlier cycle than j's.
  // The diagonal is always zero and is not stored: the register holds the
  // other entries, older[i][j] at bit age_matrix_bit(i, j, NUM_CH).
  typedef logic [NUM_CH-1:0][NUM_CH-1:0] age_matrix_t;
  typedef logic [AGE_BITS-1:0] age_store_t;

  // The channel the packer works on, and whether it holds one.
  typedef struct packed {
    logic            valid;
    logic [RR_W-1:0] channel;
  } pick_t;

  age_matrix_t                         older_q;
  age_store_t                          age_store_q;
  age_store_t                          age_store_next;
  logic        [ NUM_CH-1:0]           stay;
  logic        [ NUM_CH-1:0]           rest;
  logic        [ NUM_CH-1:0]           fresh;
  logic        [ NUM_CH-1:0]           candidate;
  logic        [ NUM_CH-1:0]           pool;
  logic        [ NUM_CH-1:0]           upper;
  logic        [ NUM_CH-1:0]           pick_from;
  logic                                picked;
  logic        [   RR_W-1:0]           next_from;
  logic        [   RR_W-1:0]           rr_q;
  logic        [   RR_W-1:0]           rr_next;
  logic        [   RR_W-1:0]           drain_channel;
  pick_t                               pick_q;
  pick_t                               pick_next;
  logic                                pick_live;
  logic                                pick_hold;

  logic        [NUM_REP-1:0]           age_en_rep;
  age_store_t  [NUM_REP-1:0]           age_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // one next state serves all replicas, so only voter 0 is read
  age_store_t  [NUM_REP-1:0]           age_q_rep;
  logic        [NUM_REP-1:0][RR_W-1:0] rr_q_rep;
  pick_t       [NUM_REP-1:0]           pick_q_rep;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [NUM_REP-1:0]           rr_en_rep;
  logic        [NUM_REP-1:0][RR_W-1:0] rr_d_rep;
  logic        [NUM_REP-1:0]           pick_en_rep;
  pick_t       [NUM_REP-1:0]           pick_d_rep;
  logic                                age_mismatch;
  logic                                rr_mismatch;
  logic                                pick_mismatch;

  always_comb begin
    age_store_q = age_q_rep[0];
    rr_q        = rr_q_rep[0];
    pick_q      = pick_q_rep[0];
  end

  always_comb begin
    for (int i = 0; i < int'(NUM_CH); i++) begin
      for (int j = 0; j < int'(NUM_CH); j++) begin
        if (i == j) begin
          older_q[i][j] = 1'b0;
        end else begin
          older_q[i][j] = age_store_q[age_matrix_bit(i, j, NUM_CH)];
        end
      end
    end
  end

  // The grant is the pick register, and only while its channel is full: it
  // comes from flops, so the packer's decision is not in series with the
  // matrix and the round robin.
  always_comb begin
    for (int i = 0; i < int'(NUM_CH); i++) begin
      arb_pack_grant_c[i] = pick_q.valid && (pick_q.channel == RR_W'(i)) && cap_arb_valid_c[i];
    end
    arb_pack_channel_c = CH_FIELD_W'(pick_q.channel);
    pick_live          = |arb_pack_grant_c;
    // The packer drains only the granted channel.
    pick_hold          = pick_live && !(|pack_all_drain_p);
  end

  // Next pick, from the full channels other than the granted one (the rest).
  // Candidates have no channel of the rest older. If an inconsistent matrix
  // (upsets in two replicas) leaves none, every one of them competes, so the
  // arbiter cannot hang. With no rest, the pool is the hits captured in this
  // cycle, which are all younger than any rest: strobes into empty registers
  // and into the granted one, which is then drained (if it is not, the pick
  // register holds and the next pick is not used). That keeps the packer
  // busy in the cycle after a capture, as if the pick were made then, with
  // no path through the packer's drain decision.
  always_comb begin
    rest  = cap_arb_valid_c & ~arb_pack_grant_c;
    fresh = hit_strobe & (~cap_arb_valid_c | arb_pack_grant_c);
    for (int i = 0; i < int'(NUM_CH); i++) begin
      candidate[i] = rest[i];
      for (int j = 0; j < int'(NUM_CH); j++) begin
        if (older_q[j][i] && rest[j]) begin
          candidate[i] = 1'b0;
        end
      end
    end
    if (|candidate) begin
      pool = candidate;
    end else if (|rest) begin
      pool = rest;
    end else begin
      pool = fresh;
    end
  end

  // Round robin: the lowest candidate at or after the pointer, else the
  // lowest candidate. The next pick is used once the granted channel is
  // drained, when the pointer becomes that channel plus one, so it is
  // counted from there already.
  always_comb begin
    if (pick_live) begin
      next_from = (pick_q.channel >= LAST_CH) ? '0 : pick_q.channel + RR_W'(1);
    end else begin
      next_from = rr_q;
    end
    for (int i = 0; i < int'(NUM_CH); i++) begin
      upper[i] = pool[i] && (RR_W'(i) >= next_from);
    end
    pick_from = (|upper) ? upper : pool;
    pick_next = '0;
    picked    = 1'b0;
    for (int i = 0; i < int'(NUM_CH); i++) begin
      if (pick_from[i] && !picked) begin
        pick_next.valid   = 1'b1;
        pick_next.channel = RR_W'(i);
        picked            = 1'b1;
      end
    end
  end

  // A new capture is younger than every capture that stays; captures of one
  // cycle are mutually unordered; a drained register leaves the matrix.
  always_comb begin
    for (int i = 0; i < int'(NUM_CH); i++) begin
      stay[i] = cap_arb_valid_c[i] && !pack_all_drain_p[i];
    end
    age_store_next = '0;
    for (int i = 0; i < int'(NUM_CH); i++) begin
      for (int j = 0; j < int'(NUM_CH); j++) begin
        if (i != j) begin
          if (cap_arb_load_c[j]) begin
            age_store_next[age_matrix_bit(i, j, NUM_CH)] = stay[i];
          end else if (cap_arb_load_c[i]) begin
            age_store_next[age_matrix_bit(i, j, NUM_CH)] = 1'b0;
          end else begin
            age_store_next[age_matrix_bit(i, j, NUM_CH)] = older_q[i][j] && stay[i] && stay[j];
          end
        end
      end
    end
  end

  // The pointer moves past the channel whose hit word was pushed.
  always_comb begin
    drain_channel = '0;
    for (int i = 0; i < int'(NUM_CH); i++) begin
      if (pack_all_drain_p[i]) begin
        drain_channel = RR_W'(i);
      end
    end
    rr_next = (drain_channel >= LAST_CH) ? '0 : drain_channel + RR_W'(1);
  end

  // The pick register holds its channel until the hit word is pushed, and
  // otherwise takes the next pick (or none).
  always_comb begin
    age_en_rep  = {NUM_REP{(|cap_arb_load_c) || (|pack_all_drain_p)}};
    age_d_rep   = {NUM_REP{age_store_next}};
    rr_en_rep   = {NUM_REP{|pack_all_drain_p}};
    rr_d_rep    = {NUM_REP{rr_next}};
    pick_en_rep = {NUM_REP{!pick_hold}};
    pick_d_rep  = {NUM_REP{pick_next}};
  end

  ns_tmr_reg #(
      .WIDTH      (AGE_BITS),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_age_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (age_en_rep),
      .d_rep   (age_d_rep),
      .q_rep   (age_q_rep),
      .mismatch(age_mismatch)
  );

  ns_tmr_reg #(
      .WIDTH      (RR_W),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_rr_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (rr_en_rep),
      .d_rep   (rr_d_rep),
      .q_rep   (rr_q_rep),
      .mismatch(rr_mismatch)
  );

  ns_tmr_reg #(
      .WIDTH      ($bits(pick_t)),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_pick_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (pick_en_rep),
      .d_rep   (pick_d_rep),
      .q_rep   (pick_q_rep),
      .mismatch(pick_mismatch)
  );

  always_comb begin
    arb_ring_tmr_err_q = age_mismatch || rr_mismatch || pick_mismatch;
  end

endmodule
