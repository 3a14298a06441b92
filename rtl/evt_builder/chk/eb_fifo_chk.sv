// FIFO checker for eb_fifo: its own count, high-water mark and copy of the
// words; no push when full, no pop when empty, the head is the oldest word.
module eb_fifo_chk
  import eb_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH = 32,
    localparam int unsigned COUNT_W    = count_width(FIFO_DEPTH)
) (
    input logic                clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                pack_fifo_push_p,
    input word_t               pack_fifo_word_p,
    input logic                ring_fifo_pop_w,
    input logic                fifo_pack_full_f,
    input word_t               fifo_ring_head_f,
    input logic  [COUNT_W-1:0] fifo_ring_count_f,
    input logic  [COUNT_W-1:0] fifo_hwm,
    // Replica disagreement of the pointers and of the high-water mark, for
    // the cover points.
    input logic                ptr_mismatch,
    input logic                hwm_mismatch
);

  int unsigned count_q;
  int unsigned hwm_q;
  int unsigned head_q;
  word_t       words_q [FIFO_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 0;
      hwm_q   <= 0;
      head_q  <= 0;
    end else begin
      count_q <= count_q + int'(pack_fifo_push_p && !fifo_pack_full_f) -
          int'(ring_fifo_pop_w && count_q != 0);
      hwm_q <= (count_q > hwm_q) ? count_q : hwm_q;
      if (ring_fifo_pop_w && count_q != 0) begin
        head_q <= (head_q + 1) % FIFO_DEPTH;
      end
    end
  end

  // Reference copy of the words: data, written at each accepted push.
  always_ff @(posedge clk) begin
    if (pack_fifo_push_p && !fifo_pack_full_f) begin
      words_q[(head_q+count_q)%FIFO_DEPTH] <= pack_fifo_word_p;
    end
  end

  // Every property ignores time 0: with random initial values the simulator
  // can see a clock edge there before any reset has reached the flops.
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) pack_fifo_push_p |-> !fifo_pack_full_f)
  else $error("eb_fifo_chk: push into a full FIFO");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) ring_fifo_pop_w |-> count_q != 0)
  else $error("eb_fifo_chk: pop from an empty FIFO");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      int'(fifo_ring_count_f) == count_q && count_q <= FIFO_DEPTH &&
      fifo_pack_full_f == (count_q == FIFO_DEPTH))
  else $error("eb_fifo_chk: count or full differs from pushes minus pops");

  a_hwm :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) int'(fifo_hwm) == hwm_q)
  else $error("eb_fifo_chk: high-water mark differs from the largest count");

  a_head_oldest :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      count_q != 0 |-> fifo_ring_head_f == words_q[head_q])
  else $error("eb_fifo_chk: head is not the oldest word");

  // Cover points: the FIFO full, full while its head leaves (no push in
  // that cycle), a push and a pop in one cycle, the high-water mark at
  // FIFO_DEPTH, a reset with words in the FIFO, an upset in each register.
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) fifo_pack_full_f);

  c_full_and_pop :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) fifo_pack_full_f && ring_fifo_pop_w);

  c_push_and_pop :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pack_fifo_push_p && ring_fifo_pop_w && !fifo_pack_full_f);

  c_hwm_full :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) int'(fifo_hwm) == FIFO_DEPTH);

  c_reset_fifo_words :
  cover property (@(posedge clk) disable iff ($time == 0) rst_n && fifo_ring_count_f != '0 ##1 !rst_n);

  c_upset_ptr :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) ptr_mismatch);

  c_upset_hwm :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) hwm_mismatch);

endmodule

bind eb_fifo eb_fifo_chk #(.FIFO_DEPTH(FIFO_DEPTH)) u_eb_fifo_chk (.*);
