// Formal harness of the whole event builder: the write-port hold rule and
// reset, ring order and no write over an unread word, FIFO bounds, arbiter
// grant and age matrix, packer progress and words per hit, no word of type
// 00. Inputs are free but for a reset in the first cycle, a constant watched
// address and the readout rule. Formal only: own registers start known.
module eb_formal_block
  import eb_pkg::*;
#(
    parameter  int unsigned            NUM_CH     = 3,
    parameter  int unsigned            PH_W       = 2,
    parameter  int unsigned            FIFO_DEPTH = 4,
    parameter  int unsigned            BUF_DEPTH  = 5,
    parameter  int unsigned            ADDR_W     = 3,
    parameter  int unsigned            TMR_CTRL   = 1,
    parameter  logic        [TS_W-1:0] TS_RESET   = '0,
    localparam int unsigned            COUNT_W    = count_width(FIFO_DEPTH)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [NUM_CH-1:0]           hit_strobe,
    input logic [NUM_CH-1:0][PH_W-1:0] hit_height,
    input logic                        wr_gnt,
    input logic [ADDR_W-1:0]           rd_ptr,
    // The ring address whose unread word is watched: any value, held for the trace.
    input logic [ADDR_W-1:0]           watch_addr
);

  localparam int unsigned INDEX_W = $clog2(FIFO_DEPTH);
  localparam logic [ADDR_W:0] RING_WORDS = (ADDR_W + 1)'(BUF_DEPTH);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(BUF_DEPTH - 1);
  localparam int unsigned SINCE_W = $clog2(LATENCY_MIN + 1);

  logic                     wr_req;
  logic  [      ADDR_W-1:0] wr_addr;
  word_t                    wr_data;
  logic  [      ADDR_W-1:0] ring_wr_ptr;
  logic  [      ADDR_W-1:0] ring_level;
  logic  [LOST_TOTAL_W-1:0] lost_count;
  logic  [     COUNT_W-1:0] fifo_hwm;
  logic                     tmr_err;

  evt_builder #(
      .NUM_CH    (NUM_CH),
      .PH_W      (PH_W),
      .FIFO_DEPTH(FIFO_DEPTH),
      .BUF_DEPTH (BUF_DEPTH),
      .ADDR_W    (ADDR_W),
      .TMR_CTRL  (TMR_CTRL),
      .TS_RESET  (TS_RESET)
  ) dut (
      .*
  );

  // Internal observation points, by hierarchical name: the push and pop
  // between packer, FIFO and ring writer, the FIFO pointers and storage, and
  // the arbiter's inputs, grant and voted age matrix.
  logic                               push;
  word_t                              push_word;
  logic                               pop;
  logic                               fifo_full;
  logic  [   COUNT_W-1:0]             fifo_count;
  logic  [   COUNT_W-1:0]             fifo_rd_ptr;
  word_t [FIFO_DEPTH-1:0]             fifo_storage;
  logic  [    NUM_CH-1:0]             cap_valid;
  logic  [    NUM_CH-1:0]             grant;
  logic  [CH_FIELD_W-1:0]             grant_channel;
  logic  [    NUM_CH-1:0][NUM_CH-1:0] older;

  always_comb begin
    push          = dut.pack_fifo_push_p;
    push_word     = dut.pack_fifo_word_p;
    pop           = dut.ring_fifo_pop_w;
    fifo_full     = dut.fifo_pack_full_f;
    fifo_count    = dut.fifo_ring_count_f;
    fifo_rd_ptr   = dut.u_fifo.ptr_q.rd;
    fifo_storage  = dut.u_fifo.u_mem.storage_q;
    cap_valid     = dut.cap_arb_valid_c;
    grant         = dut.arb_pack_grant_c;
    grant_channel = dut.arb_pack_channel_c;
    older         = dut.u_age_arb.older_q;
  end

  // Distance from b forward to a around the ring, both below BUF_DEPTH.
  function automatic logic [ADDR_W:0] ring_dist(input logic [ADDR_W-1:0] a,
                                                input logic [ADDR_W-1:0] b);
    return (a >= b) ? {1'b0, a} - {1'b0, b} : {1'b0, a} + RING_WORDS - {1'b0, b};
  endfunction

  function automatic logic [ADDR_W-1:0] ring_step(input logic [ADDR_W-1:0] addr);
    return (addr == LAST_ADDR) ? '0 : addr + ADDR_W'(1);
  endfunction

  // ---------------------------------------------------------------------------
  // Assumptions: reset in the first cycle, a constant watched address, and a
  // readout that moves only forward, at most to the write pointer. A pointer
  // at or above BUF_DEPTH is allowed at any time and leaves the readout where
  // it was (rd_last_q, the last pointer inside the ring).
  // ---------------------------------------------------------------------------
  logic              first_cycle_q = 1'b1;
  logic [ADDR_W-1:0] watch_addr_q;
  logic [ADDR_W-1:0] rd_last_q;
  logic [ADDR_W-1:0] wr_ptr_ref_q;
  logic              rd_in_ring;
  logic [ADDR_W-1:0] rd_now;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
    watch_addr_q  <= watch_addr;
  end

  always_comb begin
    rd_in_ring = ({1'b0, rd_ptr} < RING_WORDS);
    rd_now     = rd_in_ring ? rd_ptr : rd_last_q;
  end

  u_reset_first :
  assume property (@(posedge clk) !first_cycle_q || !rst_n);

  u_watch_constant :
  assume property (@(posedge clk) first_cycle_q || (watch_addr == watch_addr_q));

  u_rd_forward :
  assume property (@(posedge clk) !rst_n || (ring_dist(
      rd_now, rd_last_q
  ) <= ring_dist(
      wr_ptr_ref_q, rd_last_q
  )));

  // ---------------------------------------------------------------------------
  // The harness's own record: the readout position, the ring write pointer
  // stepped by each accepted write, the last cycle's pending request, cycles
  // since reset, the FIFO count from pushes and pops, and whether the
  // watched address holds a word written and not yet passed by the readout.
  // ---------------------------------------------------------------------------
  logic                accepted;
  logic                watch_passed;
  logic                watch_unread;
  logic                pending_q;
  logic  [ ADDR_W-1:0] pending_addr_q;
  word_t               pending_data_q;
  logic  [SINCE_W-1:0] since_reset_q;
  logic  [COUNT_W-1:0] count_ref_q;
  logic                watch_unread_q;

  always_comb begin
    accepted     = wr_req && wr_gnt;
    // The readout passed the watched word if it lies from the last position
    // up to, not including, the present one.
    watch_passed = ring_dist(watch_addr, rd_last_q) < ring_dist(rd_now, rd_last_q);
    watch_unread = watch_unread_q && !watch_passed;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_last_q      <= '0;
      wr_ptr_ref_q   <= '0;
      pending_q      <= 1'b0;
      pending_addr_q <= '0;
      pending_data_q <= '0;
      since_reset_q  <= '0;
      count_ref_q    <= '0;
      watch_unread_q <= 1'b0;
    end else begin
      rd_last_q      <= rd_now;
      wr_ptr_ref_q   <= accepted ? ring_step(wr_ptr_ref_q) : wr_ptr_ref_q;
      pending_q      <= wr_req && !wr_gnt;
      pending_addr_q <= wr_addr;
      pending_data_q <= wr_data;
      if (since_reset_q < SINCE_W'(LATENCY_MIN)) begin
        since_reset_q <= since_reset_q + SINCE_W'(1);
      end
      count_ref_q    <= count_ref_q + COUNT_W'(push) - COUNT_W'(pop);
      watch_unread_q <= (accepted && (wr_addr == watch_addr)) || watch_unread;
    end
  end

  // ---------------------------------------------------------------------------
  // Write port: a request holds with its address and data until its grant.
  // ---------------------------------------------------------------------------
  a_port_hold :
  assert property (@(posedge clk)
      !pending_q || (wr_req && (wr_addr == pending_addr_q) && (wr_data == pending_data_q)));

  // ---------------------------------------------------------------------------
  // Reset: no request in reset, nor in the LATENCY_MIN cycles after it (the
  // first of them still holds the reset state).
  // ---------------------------------------------------------------------------
  a_reset_no_req :
  assert property (@(posedge clk) rst_n || !wr_req);

  a_reset_quiet :
  assert property (@(posedge clk) (since_reset_q >= SINCE_W'(LATENCY_MIN)) || !wr_req);

  // ---------------------------------------------------------------------------
  // Ring: the write address is the next ring address, wrapping at BUF_DEPTH;
  // a write leaves one word free ahead of the readout; the watched word is
  // never written while unread.
  // ---------------------------------------------------------------------------
  a_ring_order :
  assert property (@(posedge clk) (wr_addr == wr_ptr_ref_q) && (ring_wr_ptr == wr_ptr_ref_q));

  a_ring_one_free :
  assert property (@(posedge clk) !accepted || (ring_step(wr_addr) != rd_now));

  a_ring_no_overwrite :
  assert property (@(posedge clk) !(accepted && (wr_addr == watch_addr) && watch_unread));

  // ---------------------------------------------------------------------------
  // FIFO: no push when full, no pop when empty, the count is pushes minus
  // pops and stays within 0..FIFO_DEPTH.
  // ---------------------------------------------------------------------------
  a_fifo_no_overflow :
  assert property (@(posedge clk) !push || (!fifo_full && (count_ref_q < COUNT_W'(FIFO_DEPTH))));

  a_fifo_no_underflow :
  assert property (@(posedge clk) !pop || (count_ref_q != '0));

  a_fifo_count :
  assert property (@(posedge clk)
      (fifo_count == count_ref_q) && (count_ref_q <= COUNT_W'(FIFO_DEPTH))
      && (fifo_full == (count_ref_q == COUNT_W'(FIFO_DEPTH))));

  // ---------------------------------------------------------------------------
  // Arbiter: grant one-hot or zero, only to a full channel, present whenever
  // a channel is full, with its channel number; no age-matrix entry set both
  // ways or on the diagonal.
  // ---------------------------------------------------------------------------
  logic grant_number_ok;
  logic matrix_ok;
  logic matrix_full_only;
  logic matrix_transitive;

  always_comb begin
    grant_number_ok   = 1'b1;
    matrix_ok         = 1'b1;
    matrix_full_only  = 1'b1;
    matrix_transitive = 1'b1;
    for (int i = 0; i < int'(NUM_CH); i++) begin
      if (grant[i] && (grant_channel != CH_FIELD_W'(i))) begin
        grant_number_ok = 1'b0;
      end
      if (older[i][i]) begin
        matrix_ok = 1'b0;
      end
      for (int j = 0; j < int'(NUM_CH); j++) begin
        if (older[i][j] && older[j][i]) begin
          matrix_ok = 1'b0;
        end
        if (older[i][j] && !(cap_valid[i] && cap_valid[j])) begin
          matrix_full_only = 1'b0;
        end
        // Row j holds the channels younger than j; each is younger than i.
        if (older[i][j] && ((older[j] & ~older[i]) != '0)) begin
          matrix_transitive = 1'b0;
        end
      end
    end
  end

  a_arb_one_hot0 :
  assert property (@(posedge clk) (grant & (grant - NUM_CH'(1))) == '0);

  a_arb_full_only :
  assert property (@(posedge clk) (grant & ~cap_valid) == '0);

  a_arb_present :
  assert property (@(posedge clk) (cap_valid == '0) || (grant != '0));

  a_arb_channel :
  assert property (@(posedge clk) grant_number_ok);

  a_arb_matrix :
  assert property (@(posedge clk) matrix_ok);

  // ---------------------------------------------------------------------------
  // Packer: a word is pushed whenever a channel is full and the FIFO is not,
  // and at most WORDS_BETWEEN_HITS words (epoch, status, epoch) go in between
  // two hit words, so a capture puts at most one more than that into the
  // stream. The words since the last hit word are counted here.
  // ---------------------------------------------------------------------------
  localparam int unsigned WORDS_BETWEEN_HITS = WORDS_PER_CAPTURE_MAX - 1;
  localparam int unsigned WORDS_W = $clog2(WORDS_BETWEEN_HITS + 2);

  logic               push_hit;
  logic [WORDS_W-1:0] words_q;

  always_comb begin
    push_hit = push && (push_word[WORD_W-1-:TYPE_W] == WORD_HIT);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q <= '0;
    end else if (push_hit) begin
      words_q <= '0;
    end else if (push && (words_q <= WORDS_W'(WORDS_BETWEEN_HITS))) begin
      words_q <= words_q + WORDS_W'(1);
    end
  end

  // The packer's loss and epoch state after the words since the last hit
  // word: status open or epoch known after one, status open after two,
  // epoch known after three, and a known epoch
  // after one or more is the picked capture's (the pick holds until its hit
  // word, since a new capture is younger than every waiting one).
  logic               status_open;
  logic               epoch_known;
  logic [EPOCH_W-1:0] known_epoch;
  logic [EPOCH_W-1:0] picked_epoch;

  always_comb begin
    status_open  = dut.u_packer.state_q.status_open;
    epoch_known  = dut.u_packer.state_q.epoch_known;
    known_epoch  = dut.u_packer.state_q.known_epoch;
    picked_epoch = dut.u_packer.picked_epoch;
  end

  h_words_one :
  assert property (@(posedge clk) (words_q == '0) || status_open || epoch_known);

  h_words_open :
  assert property (@(posedge clk) (words_q < WORDS_W'(2)) || status_open);

  h_words_known :
  assert property (@(posedge clk) (words_q < WORDS_W'(WORDS_BETWEEN_HITS)) || epoch_known);

  h_words_pick :
  assert property (@(posedge clk)
      (words_q == '0) || !epoch_known || ((grant != '0) && (picked_epoch == known_epoch)));

  a_pack_progress :
  assert property (@(posedge clk) (cap_valid == '0) || fifo_full || push);

  a_pack_words_per_hit :
  assert property (@(posedge clk) words_q <= WORDS_W'(WORDS_BETWEEN_HITS));

  // ---------------------------------------------------------------------------
  // Word types: no word of type 00 pushed or offered.
  // ---------------------------------------------------------------------------
  a_type_push :
  assert property (@(posedge clk) !push || (push_word[WORD_W-1-:TYPE_W] != WORD_EMPTY));

  a_type_offered :
  assert property (@(posedge clk) !wr_req || (wr_data[WORD_W-1-:TYPE_W] != WORD_EMPTY));

  // ---------------------------------------------------------------------------
  // Induction helpers, true of a correct design and proved in every task:
  // the harness pointers stay in the ring, a request has its word in the
  // FIFO and room ahead of the readout, every FIFO word is typed, the watched
  // word is unread exactly when it lies from the readout up to the write
  // pointer, and the age matrix relates full channels only and is
  // transitive (so some full channel is always a candidate).
  // ---------------------------------------------------------------------------
  logic fifo_words_typed;
  logic [INDEX_W-1:0] offset;

  always_comb begin
    fifo_words_typed = 1'b1;
    offset = '0;
    for (int i = 0; i < int'(FIFO_DEPTH); i++) begin
      offset = INDEX_W'(i) - fifo_rd_ptr[INDEX_W-1:0];
      if (((COUNT_W)'(offset) < fifo_count)
          && (fifo_storage[i][WORD_W-1-:TYPE_W] == WORD_EMPTY)) begin
        fifo_words_typed = 1'b0;
      end
    end
  end

  h_pointers_in_ring :
  assert property (@(posedge clk)
      ({1'b0, rd_last_q} < RING_WORDS) && ({1'b0, wr_ptr_ref_q} < RING_WORDS));

  h_req_has_word :
  assert property (@(posedge clk) !wr_req || (fifo_count != '0));

  h_req_has_room :
  assert property (@(posedge clk) !wr_req || (ring_step(wr_addr) != rd_now));

  h_fifo_typed :
  assert property (@(posedge clk) fifo_words_typed);

  h_watch_unread_exact :
  assert property (@(posedge clk)
      watch_unread_q == (({1'b0, watch_addr} < RING_WORDS)
      && (ring_dist(
      watch_addr, rd_last_q
  ) < ring_dist(
      wr_ptr_ref_q, rd_last_q
  ))));

  h_matrix_full_only :
  assert property (@(posedge clk) matrix_full_only);

  h_matrix_transitive :
  assert property (@(posedge clk) matrix_transitive);

endmodule
