// Bound checker for the TMR registers of safe_seq (every ns_tmr_reg in the
// block): a single-replica disagreement is healed at the next edge, so upsets
// in different cycles never add up; wd_vote_chk checks the vote itself.
module wd_tmr_chk #(
    parameter  int unsigned WIDTH    = 1,
    parameter  int unsigned TMR_CTRL = 1,
    localparam int unsigned NUM_REP  = (TMR_CTRL != 0) ? 3 : 1
) (
    input logic                          clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NUM_REP-1:0][WIDTH-1:0] replica_q,
    /* verilator lint_off UNUSEDSIGNAL */  // with TMR the vote is wd_vote_chk's to check
    input logic [NUM_REP-1:0][WIDTH-1:0] q_rep,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          mismatch
);

  if (NUM_REP == 3) begin : gen_tmr
    logic one_off;

    // At most one replica differs from the other two.
    always_comb begin
      one_off = (replica_q[0] == replica_q[1]) || (replica_q[0] == replica_q[2]) ||
          (replica_q[1] == replica_q[2]);
    end

    // The bench never upsets one register in two consecutive cycles.
    a_upset_healed :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        mismatch && one_off |=> !mismatch)
    else $error("wd_tmr_chk: a replica disagreement outlived the next edge");

    c_upset_healed :
    cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
        mismatch && one_off ##1 !mismatch);
  end else begin : gen_single
    a_no_mismatch :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        !mismatch && q_rep == replica_q)
    else $error("wd_tmr_chk: a single copy disagrees with itself");
  end

endmodule

bind ns_tmr_reg wd_tmr_chk #(
    .WIDTH   (WIDTH),
    .TMR_CTRL(TMR_CTRL)
) u_wd_tmr_chk (.*);
