// Bound to every ns_tmr_reg of safe_seq: with one replica off, each voter
// gives the value of the two that agree, so one upset changes no output.
module wd_vote_chk #(
    parameter  int unsigned WIDTH    = 1,
    parameter  int unsigned TMR_CTRL = 1,
    localparam int unsigned NUM_REP  = (TMR_CTRL != 0) ? 3 : 1
) (
    /* verilator lint_off UNUSEDSIGNAL */  // with TMR_CTRL = 0 there is no vote to check
    input logic                          clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NUM_REP-1:0][WIDTH-1:0] replica_q,
    input logic [NUM_REP-1:0][WIDTH-1:0] q_rep
    /* verilator lint_on UNUSEDSIGNAL */
);

  if (NUM_REP == 3) begin : gen_tmr
    a_vote_masks_upset :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        (replica_q[1] == replica_q[2]) || (replica_q[0] == replica_q[1])
        || (replica_q[0] == replica_q[2])
        |-> q_rep == {3{(replica_q[1] == replica_q[2]) ? replica_q[1] : replica_q[0]}})
    else $error("wd_vote_chk: a voter does not give the value of the agreeing replicas");
  end

endmodule

bind ns_tmr_reg wd_vote_chk #(
    .WIDTH   (WIDTH),
    .TMR_CTRL(TMR_CTRL)
) u_wd_vote_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .replica_q(replica_q),
    .q_rep    (q_rep)
);
