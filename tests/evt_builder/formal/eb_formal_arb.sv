// Formal harness of the capture registers and the age-matrix arbiter from
// any state, replicas disagreeing included, with no assumption at all: the
// grant rule holds in every cycle, and the matrix is consistent for every
// pair of channels of which one has captured since the trace began.
// Formal only: its own registers start from known values.
module eb_formal_arb
  import eb_pkg::*;
#(
    parameter int unsigned NUM_CH   = 16,
    parameter int unsigned PH_W     = 1,
    parameter int unsigned TMR_CTRL = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [NUM_CH-1:0]           hit_strobe,
    input logic [NUM_CH-1:0][PH_W-1:0] hit_height,
    input logic [  TS_W-1:0]           ts_cap_time_c,
    // The packer drains the picked channel or none.
    input logic                        drain_picked
);

  logic     [    NUM_CH-1:0]             cap_arb_valid_c;
  logic     [    NUM_CH-1:0]             cap_arb_load_c;
  /* verilator lint_off UNUSEDSIGNAL */  // the entries are data, not checked here
  capture_t [    NUM_CH-1:0]             cap_pack_entry_c;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [    NUM_CH-1:0]             cap_pack_busy_c;
  logic                                  cap_ring_tmr_err_q;
  logic     [    NUM_CH-1:0]             pack_all_drain_p;
  logic     [    NUM_CH-1:0]             arb_pack_grant_c;
  logic     [CH_FIELD_W-1:0]             arb_pack_channel_c;
  logic                                  arb_ring_tmr_err_q;
  logic     [    NUM_CH-1:0][NUM_CH-1:0] older;

  eb_capture #(
      .NUM_CH  (NUM_CH),
      .PH_W    (PH_W),
      .TMR_CTRL(TMR_CTRL)
  ) u_capture (
      .*
  );

  eb_age_arb #(
      .NUM_CH  (NUM_CH),
      .TMR_CTRL(TMR_CTRL)
  ) u_age_arb (
      .*
  );

  always_comb begin
    pack_all_drain_p = drain_picked ? arb_pack_grant_c : '0;
    older            = u_age_arb.older_q;
  end

  // Channels that captured (or were reset) since the trace began, and
  // whether the matrix was written at all since then.
  logic [NUM_CH-1:0] fresh_q = '0;
  logic              written_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q   <= '1;
      written_q <= 1'b1;
    end else begin
      fresh_q   <= fresh_q | cap_arb_load_c;
      written_q <= written_q || (|cap_arb_load_c) || (|pack_all_drain_p);
    end
  end

  logic grant_number_ok;
  logic pairs_consistent;
  logic diagonal_clear;

  always_comb begin
    grant_number_ok  = 1'b1;
    pairs_consistent = 1'b1;
    diagonal_clear   = 1'b1;
    for (int i = 0; i < int'(NUM_CH); i++) begin
      if (arb_pack_grant_c[i] && (arb_pack_channel_c != CH_FIELD_W'(i))) begin
        grant_number_ok = 1'b0;
      end
      if (older[i][i]) begin
        diagonal_clear = 1'b0;
      end
      for (int j = 0; j < int'(NUM_CH); j++) begin
        // A pair of which one channel captured since the start: never set
        // both ways, and set only between full channels.
        if ((i != j) && (fresh_q[i] || fresh_q[j]) && older[i][j]
            && (older[j][i] || !cap_arb_valid_c[i] || !cap_arb_valid_c[j])) begin
          pairs_consistent = 1'b0;
        end
      end
    end
  end

  a_any_one_hot0 :
  assert property (@(posedge clk) (arb_pack_grant_c & (arb_pack_grant_c - NUM_CH'(1))) == '0);

  a_any_full_only :
  assert property (@(posedge clk) (arb_pack_grant_c & ~cap_arb_valid_c) == '0);

  // The pick register starts anywhere: the grant is present from the second
  // cycle of the trace on, once it has loaded at one edge.
  logic edge_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    edge_seen_q <= 1'b1;
  end

  a_any_present :
  assert property (@(posedge clk)
      !edge_seen_q || (cap_arb_valid_c == '0) || (arb_pack_grant_c != '0));

  a_any_channel :
  assert property (@(posedge clk) grant_number_ok);

  a_recover_pairs :
  assert property (@(posedge clk) pairs_consistent);

  a_recover_diagonal :
  assert property (@(posedge clk) !written_q || diagonal_clear);

endmodule
