// Per-channel one-entry capture registers: each holds one hit's full
// timestamp and height until the packer drains it; a strobe into a register
// that stays full is a lost hit. Valid bits in TMR, entries are data.
// Strobes into full registers go to the packer before the drain decision,
// which tells the lost ones from the one drained in the same cycle.
module eb_capture
  import eb_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter int unsigned NUM_CH   = 16,
    parameter int unsigned PH_W     = 12,
    parameter int unsigned TMR_CTRL = 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic     [NUM_CH-1:0]           hit_strobe,
    input  logic     [NUM_CH-1:0][PH_W-1:0] hit_height,
    input  logic     [  TS_W-1:0]           ts_cap_time_c,
    input  logic     [NUM_CH-1:0]           pack_all_drain_p,
    output logic     [NUM_CH-1:0]           cap_arb_valid_c,
    output logic     [NUM_CH-1:0]           cap_arb_load_c,
    output capture_t [NUM_CH-1:0]           cap_pack_entry_c,
    output logic     [NUM_CH-1:0]           cap_pack_busy_c,
    output logic                            cap_ring_tmr_err_q
);

  localparam int unsigned NUM_REP = num_replicas(TMR_CTRL);

  if (NUM_CH < MIN_NUM_CH || NUM_CH > MAX_NUM_CH) begin : gen_num_ch_check
    $fatal(1, "eb_capture: NUM_CH must be 2 to 16");
  end
  if (PH_W < MIN_PH_W || PH_W > MAX_PH_W) begin : gen_ph_w_check
    $fatal(1, "eb_capture: PH_W must be 1 to 12");
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "eb_capture: TMR_CTRL must be 0 or 1");
  end

  logic [NUM_REP-1:0]             valid_en_rep;
  logic [NUM_REP-1:0][NUM_CH-1:0] valid_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // one next state serves all replicas, so only voter 0 is read
  logic [NUM_REP-1:0][NUM_CH-1:0] valid_q_rep;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ NUM_CH-1:0]             valid_q;
  logic [ NUM_CH-1:0]             valid_next;

  always_comb begin
    valid_q = valid_q_rep[0];
  end

  // Strobes into full registers go to the packer, whose drain decision comes
  // back into the loads below, so they have a process of their own.
  always_comb begin
    cap_pack_busy_c = hit_strobe & valid_q;
    cap_arb_valid_c = valid_q;
  end

  // A register drained in this cycle takes a new hit in the same cycle, so a
  // channel can capture at every push of its hit word.
  always_comb begin
    for (int c = 0; c < int'(NUM_CH); c++) begin
      cap_arb_load_c[c] = hit_strobe[c] && (!valid_q[c] || pack_all_drain_p[c]);
      valid_next[c]     = cap_arb_load_c[c] || (valid_q[c] && !pack_all_drain_p[c]);
    end
  end

  always_comb begin
    valid_en_rep = {NUM_REP{(|hit_strobe) || (|pack_all_drain_p)}};
    valid_d_rep  = {NUM_REP{valid_next}};
  end

  ns_tmr_reg #(
      .WIDTH      (NUM_CH),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_valid_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (valid_en_rep),
      .d_rep   (valid_d_rep),
      .q_rep   (valid_q_rep),
      .mismatch(cap_ring_tmr_err_q)
  );

  // Entries are data: not reset, loaded only with their hit.
  for (genvar c = 0; c < NUM_CH; c++) begin : gen_entry
    always_ff @(posedge clk) begin
      if (cap_arb_load_c[c]) begin
        cap_pack_entry_c[c] <= '{
            time_stamp: ts_cap_time_c,
            height: HEIGHT_FIELD_W'(hit_height[c])
        };
      end
    end
  end

endmodule
