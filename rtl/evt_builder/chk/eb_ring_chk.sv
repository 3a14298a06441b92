// Ring-writer checker for eb_ring_writer: tmr_err one cycle after any
// replica disagreement, and cover points for requests held and granted,
// grants without a request, the ring without space, a readout pointer out of
// the ring, wraps, a reset with a request pending, upsets. The write-port
// rules themselves are asserted by eb_top_chk.
module eb_ring_chk #(
    parameter int unsigned BUF_DEPTH   = 4096,
    parameter int unsigned ADDR_W      = 12,
    parameter int unsigned TMR_SOURCES = 1
) (
    input logic                   clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                   wr_req,
    input logic                   wr_gnt,
    input logic [     ADDR_W-1:0] wr_addr,
    input logic [     ADDR_W-1:0] rd_ptr,
    input logic                   accepted,
    input logic                   space,
    input logic                   rd_ptr_in_ring,
    input logic                   word_left,
    input logic                   ring_mismatch,
    input logic [TMR_SOURCES-1:0] all_ring_tmr_err_q,
    input logic                   tmr_err
);

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(BUF_DEPTH - 1);

  // Every property ignores time 0: with random initial values the simulator
  // can see a clock edge there before any reset has reached the flops.
  a_tmr_err_next :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $past(
      rst_n
  ) |-> tmr_err == $past(
      ring_mismatch || (|all_ring_tmr_err_q)
  ))
  else $error("eb_ring_chk: tmr_err is not the replica disagreement of the cycle before");

  c_req_held :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_req && !wr_gnt);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) accepted && word_left && space);

  c_gnt_without_req :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_gnt && !wr_req);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) rd_ptr_in_ring && !space && word_left);

  // Only where BUF_DEPTH is below 2**ADDR_W.
  c_rd_ptr_out_of_ring :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) !rd_ptr_in_ring && word_left);

  c_ring_wraps :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) accepted && wr_addr == LAST_ADDR);

  c_level_wraps :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_addr < rd_ptr);

  c_reset_req_pending :
  cover property (@(posedge clk) disable iff ($time == 0) rst_n && wr_req ##1 !rst_n);

  c_upset_ring :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) ring_mismatch);

endmodule

bind eb_ring_writer eb_ring_chk #(
    .BUF_DEPTH  (BUF_DEPTH),
    .ADDR_W     (ADDR_W),
    .TMR_SOURCES(TMR_SOURCES)
) u_eb_ring_chk (.*);
