// Arbiter checker for eb_age_arb: its own record of each capture's cycle and
// its own round-robin pointer predict every grant (oldest capture first,
// same-cycle captures in round-robin order); the age matrix stays consistent.
module eb_arb_chk
  import eb_pkg::*;
#(
    parameter  int unsigned NUM_CH = 16,
    localparam int unsigned RR_W   = $clog2(NUM_CH)
) (
    input logic                              clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [    NUM_CH-1:0]             cap_arb_valid_c,
    input logic [    NUM_CH-1:0]             cap_arb_load_c,
    input logic [    NUM_CH-1:0]             pack_all_drain_p,
    input logic [    NUM_CH-1:0]             arb_pack_grant_c,
    input logic [CH_FIELD_W-1:0]             arb_pack_channel_c,
    input logic [    NUM_CH-1:0][NUM_CH-1:0] older_q,
    // The arbiter's own candidates, pick pool and channels of the pool at or
    // after the pointer (all for the next pick: among the full channels but
    // the granted one) and the replica disagreements, for the cover points;
    // the pointer, checked against the checker's own.
    input logic [    NUM_CH-1:0]             candidate,
    input logic [    NUM_CH-1:0]             pool,
    input logic [    NUM_CH-1:0]             upper,
    input logic [      RR_W-1:0]             rr_q,
    input logic                              age_mismatch,
    input logic                              rr_mismatch,
    input logic                              pick_mismatch
);

  longint unsigned                  cycle_q;
  longint unsigned                  load_cycle_q[NUM_CH];
  int unsigned                      rr_ref_q;
  longint unsigned                  oldest;
  logic            [    NUM_CH-1:0] grant_ref;
  logic            [CH_FIELD_W-1:0] channel_ref;
  logic                             found;
  logic                             matrix_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q  <= 0;
      rr_ref_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      for (int c = 0; c < int'(NUM_CH); c++) begin
        if (pack_all_drain_p[c]) begin
          rr_ref_q <= (c == int'(NUM_CH) - 1) ? 0 : c + 1;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : gen_load_cycle
    always_ff @(posedge clk) begin
      if (cap_arb_load_c[c]) begin
        load_cycle_q[c] <= cycle_q;
      end
    end
  end

  // Expected grant: the earliest capture cycle among full channels, then the
  // first such channel at or after the pointer, counting upward with wrap.
  always_comb begin
    oldest = '1;
    for (int c = 0; c < int'(NUM_CH); c++) begin
      if (cap_arb_valid_c[c] && load_cycle_q[c] < oldest) begin
        oldest = load_cycle_q[c];
      end
    end
    grant_ref   = '0;
    channel_ref = '0;
    found       = 1'b0;
    // First the channels at or after the pointer, then those below it.
    for (int pass = 0; pass < 2; pass++) begin
      for (int c = 0; c < int'(NUM_CH); c++) begin
        if (!found && ((c >= int'(rr_ref_q)) == (pass == 0)) && cap_arb_valid_c[c] &&
            load_cycle_q[c] == oldest) begin
          grant_ref[c] = 1'b1;
          channel_ref  = CH_FIELD_W'(c);
          found        = 1'b1;
        end
      end
    end
  end

  // Among full channels, never older both ways; never on the diagonal.
  always_comb begin
    matrix_ok = 1'b1;
    for (int i = 0; i < int'(NUM_CH); i++) begin
      if (older_q[i][i]) begin
        matrix_ok = 1'b0;
      end
      for (int j = 0; j < int'(NUM_CH); j++) begin
        if (cap_arb_valid_c[i] && cap_arb_valid_c[j] && older_q[i][j] && older_q[j][i]) begin
          matrix_ok = 1'b0;
        end
      end
    end
  end

  // Every property ignores time 0: with random initial values the simulator
  // can see a clock edge there before any reset has reached the flops.
  a_grant_onehot0 :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $onehot0(arb_pack_grant_c))
  else $error("eb_arb_chk: more than one channel granted");

  a_grant_full :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (arb_pack_grant_c & ~cap_arb_valid_c) == '0)
  else $error("eb_arb_chk: an empty channel granted");

  a_grant_present :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (|cap_arb_valid_c) |-> (|arb_pack_grant_c))
  else $error("eb_arb_chk: full channels but no grant");

  a_grant_oldest_rr :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (|cap_arb_valid_c) |-> arb_pack_grant_c == grant_ref && arb_pack_channel_c == channel_ref)
  else $error("eb_arb_chk: grant is not the oldest capture in round-robin order");

  a_matrix_consistent :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) matrix_ok)
  else $error("eb_arb_chk: age matrix set both ways or on its diagonal");

  // A drained or empty register leaves the matrix, so an entry orders two
  // full channels only.
  logic matrix_full_only;

  always_comb begin
    matrix_full_only = 1'b1;
    for (int i = 0; i < int'(NUM_CH); i++) begin
      for (int j = 0; j < int'(NUM_CH); j++) begin
        if (older_q[i][j] && !(cap_arb_valid_c[i] && cap_arb_valid_c[j])) begin
          matrix_full_only = 1'b0;
        end
      end
    end
  end

  a_matrix_full_only :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) matrix_full_only)
  else $error("eb_arb_chk: age matrix orders a channel that is not full");

  // The pointer is one past the channel of the last drain, wrapping to 0
  // after the last channel, and 0 out of reset.
  a_rr_pointer :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) int'(rr_q) == rr_ref_q)
  else $error("eb_arb_chk: round-robin pointer is not one past the last drained channel");

  // Cover points: several candidates of one capture cycle (round robin
  // decides), candidates only below the pointer (the pick wraps), the
  // pointer wrapping from the last channel to 0, an older capture below the
  // pointer granted while a younger one at or after it waits (age before
  // round robin), no candidate among the full channels but the granted one
  // (a matrix only upsets in two replicas make, loaded by a test), and an
  // upset in each register.
  logic [NUM_CH-1:0] at_or_after_rr;

  always_comb begin
    for (int c = 0; c < int'(NUM_CH); c++) begin
      at_or_after_rr[c] = (RR_W'(c) >= rr_q);
    end
  end

  c_same_cycle_candidates :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) $countones(candidate) > 1);

  c_rr_pick_wraps :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) pool != '0 && upper == '0);

  c_rr_pointer_wraps :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) pack_all_drain_p[NUM_CH-1]);

  c_age_before_rr :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (cap_arb_valid_c & ~arb_pack_grant_c & at_or_after_rr) != '0 &&
      (arb_pack_grant_c & ~at_or_after_rr) != '0);

  c_no_candidate :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (cap_arb_valid_c & ~arb_pack_grant_c) != '0 && candidate == '0);

  c_upset_age :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) age_mismatch);

  c_upset_rr :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) rr_mismatch);

  c_upset_pick :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) pick_mismatch);

endmodule

bind eb_age_arb eb_arb_chk #(.NUM_CH(NUM_CH)) u_eb_arb_chk (.*);
