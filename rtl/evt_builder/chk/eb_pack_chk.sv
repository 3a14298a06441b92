// Packer checker for eb_packer: its own epoch, loss and sequence state;
// no push into a full FIFO, hit words only in their announced epoch with
// non-decreasing fine timestamps, status then epoch then hit after a loss,
// status counts and the lost-hit total as counted here.
module eb_pack_chk
  import eb_pkg::*;
#(
    parameter  int unsigned NUM_CH      = 16,
    localparam int unsigned LOST_STEP_W = count_width(NUM_CH)
) (
    input logic                        clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic     [      NUM_CH-1:0] arb_pack_grant_c,
    input logic     [  CH_FIELD_W-1:0] arb_pack_channel_c,
    input capture_t [      NUM_CH-1:0] cap_pack_entry_c,
    input logic     [      NUM_CH-1:0] cap_pack_busy_c,
    input logic                        fifo_pack_full_f,
    input logic     [      NUM_CH-1:0] pack_all_drain_p,
    input logic                        pack_fifo_push_p,
    input word_t                       pack_fifo_word_p,
    input logic     [LOST_TOTAL_W-1:0] lost_count,
    // The packer's pending count as the rules use it, the sums its
    // saturation reads, the losses of the last cycle and the replica
    // disagreements, for the cover points.
    input logic                        pending_any,
    input logic     [        LOST_W:0] pending_sum,
    input logic     [  LOST_TOTAL_W:0] total_sum,
    input logic     [ LOST_STEP_W-1:0] lost_last,
    input logic                        state_mismatch,
    input logic                        total_mismatch
);

  localparam longint unsigned LOST_MAX = (64'(1) << LOST_W) - 1;
  localparam longint unsigned TOTAL_MAX = (64'(1) << LOST_TOTAL_W) - 1;

  typedef enum logic [1:0] {
    SEQ_NONE,
    SEQ_AFTER_STATUS,
    SEQ_AFTER_EPOCH
  } seq_e;

  word_type_e                    kind;
  /* verilator lint_off UNUSEDSIGNAL */  // the type bits are checked through kind
  hit_word_t                     hit_word;
  status_word_t                  status_word;
  epoch_word_t                   epoch_word;
  /* verilator lint_on UNUSEDSIGNAL */
  capture_t                      picked;
  logic                          epoch_valid_q;
  logic            [EPOCH_W-1:0] epoch_q;
  logic                          fine_valid_q;
  logic            [ FINE_W-1:0] fine_q;
  logic                          loss_unreported_q;
  seq_e                          seq_q;
  longint unsigned               pending_q;
  longint unsigned               total_q;
  longint unsigned               lost_prev_q;
  longint unsigned               lost_now;

  always_comb begin
    kind        = word_type_e'(pack_fifo_word_p[WORD_W-1-:TYPE_W]);
    hit_word    = hit_word_t'(pack_fifo_word_p);
    status_word = status_word_t'(pack_fifo_word_p);
    epoch_word  = epoch_word_t'(pack_fifo_word_p);
    picked      = '0;
    for (int c = 0; c < int'(NUM_CH); c++) begin
      if (arb_pack_grant_c[c]) begin
        picked = cap_pack_entry_c[c];
      end
    end
    lost_now = longint'($countones(cap_pack_busy_c & ~pack_all_drain_p));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_valid_q     <= 1'b0;
      epoch_q           <= '0;
      fine_valid_q      <= 1'b0;
      fine_q            <= '0;
      loss_unreported_q <= 1'b0;
      seq_q             <= SEQ_NONE;
      pending_q         <= 0;
      total_q           <= 0;
      lost_prev_q       <= 0;
    end else begin
      // lost_count takes the hits lost in a cycle two cycles later.
      lost_prev_q <= lost_now;
      total_q     <= (total_q + lost_prev_q > TOTAL_MAX) ? TOTAL_MAX : total_q + lost_prev_q;
      if (pack_fifo_push_p && kind == WORD_STATUS) begin
        epoch_valid_q     <= 1'b0;
        fine_valid_q      <= 1'b0;
        loss_unreported_q <= (lost_now != 0);
        seq_q             <= SEQ_AFTER_STATUS;
        pending_q         <= lost_now;
      end else begin
        pending_q <= (pending_q + lost_now > LOST_MAX) ? LOST_MAX : pending_q + lost_now;
        if (lost_now != 0) begin
          loss_unreported_q <= 1'b1;
        end
        if (pack_fifo_push_p && kind == WORD_EPOCH) begin
          epoch_valid_q <= 1'b1;
          epoch_q       <= epoch_word.epoch;
          fine_valid_q  <= 1'b0;
          if (seq_q == SEQ_AFTER_STATUS) begin
            seq_q <= SEQ_AFTER_EPOCH;
          end
        end
        if (pack_fifo_push_p && kind == WORD_HIT) begin
          fine_valid_q <= 1'b1;
          fine_q       <= hit_word.fine;
          seq_q        <= SEQ_NONE;
        end
      end
    end
  end

  // Every property ignores time 0: with random initial values the simulator
  // can see a clock edge there before any reset has reached the flops.
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) pack_fifo_push_p |-> !fifo_pack_full_f)
  else $error("eb_pack_chk: push into a full FIFO");

  a_push_picked :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) pack_fifo_push_p |-> (|arb_pack_grant_c))
  else $error("eb_pack_chk: a word pushed with no capture picked");

  a_word_typed :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) pack_fifo_push_p |-> kind != WORD_EMPTY)
  else $error("eb_pack_chk: a word of type 00 pushed");

  a_hit_in_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pack_fifo_push_p && kind == WORD_HIT |-> epoch_valid_q &&
      picked.time_stamp[TS_W-1:FINE_W] == epoch_q)
  else $error("eb_pack_chk: a hit word outside its announced epoch");

  a_hit_fields :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pack_fifo_push_p && kind == WORD_HIT |-> hit_word.channel == arb_pack_channel_c &&
      hit_word.fine == picked.time_stamp[FINE_W-1:0] && hit_word.height == picked.height)
  else $error("eb_pack_chk: a hit word not carrying the picked capture");

  a_fine_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pack_fifo_push_p && kind == WORD_HIT && fine_valid_q |-> hit_word.fine >= fine_q)
  else $error("eb_pack_chk: fine timestamp decreased within an epoch");

  a_epoch_after_status :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pack_fifo_push_p && seq_q == SEQ_AFTER_STATUS |-> kind == WORD_EPOCH)
  else $error("eb_pack_chk: a status word not followed by an epoch word");

  a_hit_after_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pack_fifo_push_p && seq_q == SEQ_AFTER_EPOCH |-> kind == WORD_HIT)
  else $error("eb_pack_chk: the epoch word after a status word not followed by its hit word");

  a_loss_reported :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pack_fifo_push_p && kind == WORD_HIT && seq_q == SEQ_NONE |-> !loss_unreported_q)
  else $error("eb_pack_chk: a hit word after a loss without a status word");

  a_status_count :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pack_fifo_push_p && kind == WORD_STATUS |-> status_word.code == STATUS_LOST &&
      status_word.count != '0 && longint'(status_word.count) == pending_q)
  else $error("eb_pack_chk: status word code or count wrong");

  a_drain_hit :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pack_all_drain_p == ((pack_fifo_push_p && kind == WORD_HIT) ? arb_pack_grant_c : '0))
  else $error("eb_pack_chk: a capture drained other than by its hit word");

  a_lost_total :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) longint'(lost_count) == total_q)
  else $error("eb_pack_chk: lost_count differs from the hits lost");

  // A picked capture always moves a word when the FIFO has room, and at most
  // three words (epoch, status, epoch) go in between two hit words.
  localparam int unsigned WORDS_BETWEEN_HITS = WORDS_PER_CAPTURE_MAX - 1;

  int unsigned words_since_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_since_hit_q <= 0;
    end else if (pack_fifo_push_p) begin
      words_since_hit_q <= (kind == WORD_HIT) ? 0 : words_since_hit_q + 1;
    end
  end

  a_push_when_room :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (|arb_pack_grant_c) && !fifo_pack_full_f |-> pack_fifo_push_p)
  else $error("eb_pack_chk: a picked capture and room in the FIFO, but no push");

  a_words_per_hit :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pack_fifo_push_p && kind != WORD_HIT |-> words_since_hit_q < WORDS_BETWEEN_HITS)
  else $error("eb_pack_chk: more than three words between two hit words");

  // Cover points: every word type pushed; an epoch word for a changed epoch
  // and one after a status word; losses in the cycle of a status word and
  // while a status word is open; a picked capture held by a full FIFO; the
  // pending count and the lost-hit total saturating and a status word
  // carrying the saturated count (reached from counts a test loads, since
  // 2**26 losses take too long); a reset with a pending count; an upset in
  // each register.
  c_push_hit :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) pack_fifo_push_p && kind == WORD_HIT);

  c_push_epoch :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) pack_fifo_push_p && kind == WORD_EPOCH);

  c_push_status :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) pack_fifo_push_p && kind == WORD_STATUS);

  c_epoch_changed :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pack_fifo_push_p && kind == WORD_EPOCH && epoch_valid_q && seq_q == SEQ_NONE);

  c_epoch_after_status :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pack_fifo_push_p && kind == WORD_EPOCH && seq_q == SEQ_AFTER_STATUS);

  c_loss_in_status_cycle :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pack_fifo_push_p && kind == WORD_STATUS && lost_now != 0);

  c_loss_while_status_open :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) lost_now != 0 && seq_q != SEQ_NONE);

  c_push_held_full :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      arb_pack_grant_c != '0 && fifo_pack_full_f);

  c_pending_saturates :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) lost_last != '0 && pending_sum[LOST_W]);

  c_status_count_max :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      pack_fifo_push_p && kind == WORD_STATUS && status_word.count == '1);

  c_lost_total_saturates :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      lost_last != '0 && total_sum[LOST_TOTAL_W]);

  c_reset_loss_pending :
  cover property (@(posedge clk) disable iff ($time == 0) rst_n && pending_any ##1 !rst_n);

  c_upset_state :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) state_mismatch);

  c_upset_lost :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) total_mismatch);

endmodule

bind eb_packer eb_pack_chk #(.NUM_CH(NUM_CH)) u_eb_pack_chk (.*);
