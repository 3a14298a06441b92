// Capture checker for eb_capture: its own model of the valid bits and of the
// last hit each register took; a strobe is captured exactly when its
// register is empty or drained, and only a full register is drained.
module eb_capture_chk
  import eb_pkg::*;
#(
    parameter int unsigned NUM_CH = 16,
    parameter int unsigned PH_W   = 12
) (
    input logic                            clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic     [NUM_CH-1:0]           hit_strobe,
    input logic     [NUM_CH-1:0][PH_W-1:0] hit_height,
    input logic     [  TS_W-1:0]           ts_cap_time_c,
    input logic     [NUM_CH-1:0]           pack_all_drain_p,
    input logic     [NUM_CH-1:0]           cap_arb_valid_c,
    input logic     [NUM_CH-1:0]           cap_arb_load_c,
    input capture_t [NUM_CH-1:0]           cap_pack_entry_c,
    input logic     [NUM_CH-1:0]           cap_pack_busy_c,
    // Replica disagreement of the valid bits, for a cover point.
    input logic                            cap_ring_tmr_err_q
);

  logic     [NUM_CH-1:0] valid_ref_q;
  logic     [NUM_CH-1:0] lost_ref;
  capture_t [NUM_CH-1:0] entry_ref_q;

  always_comb begin
    lost_ref = hit_strobe & valid_ref_q & ~pack_all_drain_p;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_ref_q <= '0;
    end else begin
      valid_ref_q <= (valid_ref_q & ~pack_all_drain_p) | hit_strobe;
    end
  end

  // Reference entries: data, written with each load the model predicts.
  for (genvar c = 0; c < NUM_CH; c++) begin : gen_entry_ref
    always_ff @(posedge clk) begin
      if (hit_strobe[c] && !lost_ref[c]) begin
        entry_ref_q[c] <= '{time_stamp: ts_cap_time_c, height: HEIGHT_FIELD_W'(hit_height[c])};
      end
    end
  end

  // Every property ignores time 0: with random initial values the simulator
  // can see a clock edge there before any reset has reached the flops.
  a_valid_model :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cap_arb_valid_c == valid_ref_q)
  else $error("eb_capture_chk: capture valid bits differ from the capture rule");

  a_busy_exact :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cap_pack_busy_c == (hit_strobe & valid_ref_q))
  else $error("eb_capture_chk: strobes into full registers misreported to the packer");

  a_load_exact :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cap_arb_load_c == (hit_strobe & ~lost_ref))
  else $error("eb_capture_chk: a strobe neither captured nor lost");

  a_drain_full :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) (pack_all_drain_p & ~cap_arb_valid_c) == '0)
  else $error("eb_capture_chk: an empty capture register drained");

  for (genvar c = 0; c < NUM_CH; c++) begin : gen_entry_chk
    a_entry_kept :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        cap_arb_valid_c[c] |-> cap_pack_entry_c[c] == entry_ref_q[c])
    else $error("eb_capture_chk: channel %0d holds other than its hit's timestamp and height", c);
  end

  // Cover points: a hit lost, a capture into the register drained in the
  // same cycle, several hits lost in one cycle, every channel capturing in
  // one cycle, strobes during reset, a reset with captures waiting, and an
  // upset in a valid-bit replica.
  int unsigned lost_in_cycle;

  always_comb begin
    lost_in_cycle = $countones(cap_pack_busy_c & ~pack_all_drain_p);
  end

  c_hit_lost :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (cap_pack_busy_c & ~pack_all_drain_p) != '0);

  c_capture_on_drain :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (cap_pack_busy_c & pack_all_drain_p) != '0);

  c_several_lost :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) lost_in_cycle > 1);

  c_all_channels_capture :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) cap_arb_load_c == '1);

  c_strobe_in_reset :
  cover property (@(posedge clk) disable iff ($time == 0) !rst_n && hit_strobe != '0);

  c_reset_captures_waiting :
  cover property (@(posedge clk) disable iff ($time == 0) rst_n && cap_arb_valid_c != '0 ##1 !rst_n);

  c_upset_valid :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) cap_ring_tmr_err_q);

endmodule

bind eb_capture eb_capture_chk #(
    .NUM_CH(NUM_CH),
    .PH_W  (PH_W)
) u_eb_capture_chk (.*);
