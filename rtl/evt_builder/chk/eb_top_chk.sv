// Top-level checker for evt_builder: the write-port hold rule, its own ring
// write pointer, no write into the unread part of the ring, time order of
// the written hit words within an epoch, and the readout pointer protocol.
module eb_top_chk
  import eb_pkg::*;
#(
    parameter  int unsigned BUF_DEPTH  = 4096,
    parameter  int unsigned ADDR_W     = 12,
    parameter  int unsigned FIFO_DEPTH = 32,
    localparam int unsigned COUNT_W    = count_width(FIFO_DEPTH)
) (
    input logic                clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                wr_req,
    input logic  [ ADDR_W-1:0] wr_addr,
    input word_t               wr_data,
    input logic                wr_gnt,
    input logic  [ ADDR_W-1:0] rd_ptr,
    input logic  [ ADDR_W-1:0] ring_wr_ptr,
    input logic  [COUNT_W-1:0] fifo_ring_count_f,
    // The timestamp and its replica disagreement, for the cover points.
    input logic  [   TS_W-1:0] ts_cap_time_c,
    input logic                ts_ring_tmr_err_q
);

  localparam longint unsigned RING_WORDS = longint'(BUF_DEPTH);

  logic                         accepted;
  word_type_e                   kind;
  /* verilator lint_off UNUSEDSIGNAL */  // only the fine timestamp is checked here
  hit_word_t                    hit_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         rd_in_ring;
  logic                         prev_rd_in_ring;
  longint unsigned              addr_ref_q;
  longint unsigned              prev_rd_q;
  logic                         prev_valid_q;
  logic                         epoch_seen_q;
  logic                         fine_valid_q;
  logic            [FINE_W-1:0] fine_q;
  // The readout pointer as last seen inside the ring: an out-of-ring value
  // leaves it where it was.
  longint unsigned              rd_last_q;
  longint unsigned              rd_now;

  // Distance from b forward to a around the ring.
  function automatic longint unsigned ring_dist(input longint unsigned a, input longint unsigned b);
    return (a >= b) ? a - b : a + RING_WORDS - b;
  endfunction

  always_comb begin
    accepted        = wr_req && wr_gnt;
    kind            = word_type_e'(wr_data[WORD_W-1-:TYPE_W]);
    hit_word        = hit_word_t'(wr_data);
    rd_in_ring      = longint'(rd_ptr) < RING_WORDS;
    prev_rd_in_ring = prev_rd_q < RING_WORDS;
    rd_now          = rd_in_ring ? longint'(rd_ptr) : rd_last_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_ref_q   <= 0;
      rd_last_q    <= 0;
      prev_rd_q    <= 0;
      prev_valid_q <= 1'b0;
      epoch_seen_q <= 1'b0;
      fine_valid_q <= 1'b0;
      fine_q       <= '0;
    end else begin
      prev_rd_q    <= longint'(rd_ptr);
      rd_last_q    <= rd_now;
      prev_valid_q <= 1'b1;
      if (accepted) begin
        addr_ref_q <= (addr_ref_q + 1 >= RING_WORDS) ? 0 : addr_ref_q + 1;
        if (kind == WORD_EPOCH) begin
          epoch_seen_q <= 1'b1;
          fine_valid_q <= 1'b0;
        end
        if (kind == WORD_STATUS) begin
          fine_valid_q <= 1'b0;
        end
        if (kind == WORD_HIT) begin
          fine_valid_q <= 1'b1;
          fine_q       <= hit_word.fine;
        end
      end
    end
  end

  // Every property ignores time 0: with random initial values the simulator
  // can see a clock edge there before any reset has reached the flops.
  a_wr_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_req && !wr_gnt |=> wr_req && $stable(
      wr_addr
  ) && $stable(
      wr_data
  ))
  else $error("eb_top_chk: wr_req, wr_addr or wr_data changed before wr_gnt");

  a_no_req_in_reset :
  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |-> !wr_req)
  else $error("eb_top_chk: wr_req during reset");

  // Capture, push and FIFO take LATENCY_MIN cycles, so no word can be offered
  // sooner after reset.
  a_no_req_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $rose(
      rst_n
  ) |-> !wr_req [* LATENCY_MIN])
  else $error("eb_top_chk: wr_req within LATENCY_MIN cycles of reset");

  a_req_has_word :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_req |-> fifo_ring_count_f != '0)
  else $error("eb_top_chk: wr_req with the FIFO empty");

  a_ring_one_free :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      wr_req |-> ((longint'(wr_addr) + 1) % RING_WORDS) != rd_now)
  else $error("eb_top_chk: a request for the ring's last free word");

  a_rd_ptr_from_last :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      prev_valid_q && !prev_rd_in_ring && rd_in_ring |-> ring_dist(
      longint'(rd_ptr), rd_last_q
  ) <= ring_dist(
      longint'(ring_wr_ptr), rd_last_q
  ))
  else $error("eb_top_chk: rd_ptr re-entered the ring backward or past the write pointer");

  a_wr_data_typed :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_req |-> kind != WORD_EMPTY)
  else $error("eb_top_chk: a word of type 00 offered");

  a_wr_addr_order :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      longint'(wr_addr) == addr_ref_q && ring_wr_ptr == wr_addr)
  else $error("eb_top_chk: write address is not the next ring address");

  a_ring_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      accepted && rd_in_ring |-> ring_dist(
      longint'(wr_addr), longint'(rd_ptr)
  ) >= ring_dist(
      addr_ref_q, longint'(rd_ptr)
  ) && ((longint'(wr_addr) + 1) % RING_WORDS) != longint'(rd_ptr))
  else $error("eb_top_chk: write into the unread part of the ring or into its last free word");

  a_hit_after_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      accepted && kind == WORD_HIT |-> epoch_seen_q)
  else $error("eb_top_chk: a hit word written before any epoch word");

  a_hit_fine_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      accepted && kind == WORD_HIT && fine_valid_q |-> hit_word.fine >= fine_q)
  else $error("eb_top_chk: fine timestamp of a written hit word decreased within an epoch");

  a_rd_ptr_forward :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      prev_valid_q && prev_rd_in_ring && rd_in_ring |-> ring_dist(
      longint'(rd_ptr), prev_rd_q
  ) <= ring_dist(
      longint'(ring_wr_ptr), prev_rd_q
  ))
  else $error("eb_top_chk: rd_ptr moved backward or past the write pointer");

  // Cover points: every word type written; the timestamp at its last value
  // before the 44-bit wrap; an upset in a timestamp replica; and a readout
  // pointer moved backward or past the write pointer, sampled at the falling
  // edge of the cycle of the move, since a_rd_ptr_forward fails at the next
  // rising edge and stops the simulation, possibly before a cover of that
  // edge counts.
  logic rd_bad_move;

  always_comb begin
    rd_bad_move = prev_valid_q && prev_rd_in_ring && rd_in_ring &&
        ring_dist(longint'(rd_ptr), prev_rd_q) > ring_dist(longint'(ring_wr_ptr), prev_rd_q);
  end

  c_write_hit :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) accepted && kind == WORD_HIT);

  c_write_epoch :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) accepted && kind == WORD_EPOCH);

  c_write_status :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) accepted && kind == WORD_STATUS);

  c_timestamp_wraps :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) ts_cap_time_c == '1);

  c_upset_timestamp :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) ts_ring_tmr_err_q);

  c_rd_ptr_bad_move :
  cover property (@(negedge clk) disable iff (!rst_n || $time == 0) rd_bad_move);

endmodule

bind evt_builder eb_top_chk #(
    .BUF_DEPTH (BUF_DEPTH),
    .ADDR_W    (ADDR_W),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_eb_top_chk (.*);
