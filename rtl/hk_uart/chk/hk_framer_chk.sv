// Bound checker for hk_framer: no illegal state in operation, the frame
// ending only at the last byte's character end, the frame counter stepping
// once per frame end, the CRC over bytes 2 to LAST_BYTE - 2 only, and
// tmr_err exactly one cycle after a replica disagreement.
module hk_framer_chk
  import hk_pkg::*;
#(
    parameter  int unsigned NUM_HK     = 8,
    parameter  int unsigned NUM_PULSE  = 8,
    parameter  int unsigned TMR_CTRL   = 1,
    localparam int unsigned BYTE_IDX_W = byte_idx_width(NUM_HK, NUM_PULSE)
) (
    input logic                  clk,
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    input logic                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                  start_all_go_c,
    input logic                  tx_fr_char_end_q,
    input logic                  fr_all_active_q,
    input logic                  fr_tx_load_c,
    input logic                  fr_crc_en_c,
    input logic                  fr_crc_init_c,
    input logic                  tmr_err,
    input logic                  state_mismatch,
    input logic                  fcnt_mismatch,
    input logic                  start_fr_mismatch_q,
    input logic                  baud_fr_mismatch_q,
    input logic                  tx_fr_mismatch_q,
    input logic [    FCNT_W-1:0] fcnt_q,
    // The framer's fr_state_t, {mode, byte_idx}, as a plain vector.
    input logic [BYTE_IDX_W+1:0] fr_state
);

  localparam int unsigned NUM_BYTES = frame_bytes(NUM_HK, NUM_PULSE);
  localparam logic [BYTE_IDX_W-1:0] LAST_BYTE = BYTE_IDX_W'(NUM_BYTES - 1);
  localparam logic [BYTE_IDX_W-1:0] CRC_FIRST = BYTE_IDX_W'(BYTE_FCNT_HI);
  localparam logic [BYTE_IDX_W-1:0] CRC_LAST = BYTE_IDX_W'(NUM_BYTES - 3);

  logic [           1:0] mode;
  logic [BYTE_IDX_W-1:0] byte_idx;
  logic [BYTE_IDX_W-1:0] next_idx;
  logic                  disagree;
  logic                  frame_done;
  logic                  active_prev_q;
  logic                  frame_done_q;
  logic                  disagree_q;
  logic [    FCNT_W-1:0] fcnt_prev_q;
  logic                  live_q;

  always_comb begin
    mode = fr_state[BYTE_IDX_W+:2];
    byte_idx = fr_state[BYTE_IDX_W-1:0];
    next_idx = byte_idx + BYTE_IDX_W'(1);
    disagree   = state_mismatch || fcnt_mismatch || start_fr_mismatch_q || baud_fr_mismatch_q ||
        tx_fr_mismatch_q;
    frame_done = fr_all_active_q && tx_fr_char_end_q && (byte_idx == LAST_BYTE);
  end

  // Last cycle's values; not reset, since reset spans a clock edge.
  always_ff @(posedge clk) begin
    active_prev_q <= fr_all_active_q;
    frame_done_q  <= frame_done;
    disagree_q    <= disagree;
    fcnt_prev_q   <= fcnt_q;
    live_q        <= rst_n;
  end

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      (mode == FR_IDLE) || ((mode == FR_SEND) && (byte_idx <= LAST_BYTE)))
  else $error("hk_framer_chk: illegal framer state mode %b byte %0d", mode, byte_idx);

  a_active_is_send :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fr_all_active_q == ((mode == FR_SEND) && (byte_idx <= LAST_BYTE)))
  else $error("hk_framer_chk: busy does not follow the framer state");

  a_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      live_q && active_prev_q && !fr_all_active_q |-> frame_done_q)
  else $error("hk_framer_chk: the frame ended before the last byte's character end");

  a_frame_counter :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      live_q |-> fcnt_q == fcnt_prev_q + FCNT_W'(frame_done_q))
  else $error("hk_framer_chk: frame counter %0d after %0d", fcnt_q, fcnt_prev_q);

  a_load :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fr_tx_load_c == (start_all_go_c || (fr_all_active_q && tx_fr_char_end_q &&
                                          (byte_idx != LAST_BYTE))))
  else $error("hk_framer_chk: a load not at a start or a character end with bytes to come");

  a_crc_window :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fr_crc_en_c == (fr_tx_load_c && !start_all_go_c && (next_idx >= CRC_FIRST) &&
                      (next_idx <= CRC_LAST)))
  else $error("hk_framer_chk: CRC enabled outside bytes 2 to LAST_BYTE - 2");

  a_crc_init :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      fr_crc_init_c == start_all_go_c)
  else $error("hk_framer_chk: CRC initialised outside a start cycle");

  // One replica upset changes no output: what it may show is tmr_err, one
  // cycle later and only then.
  a_tmr_err_next :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      live_q |-> tmr_err == disagree_q)
  else $error("hk_framer_chk: tmr_err is not the replica disagreement of the cycle before");

  // Cover points: the frame counter wrapping, and each TMR register's
  // replicas disagreeing.
  c_fcnt_wrap :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) frame_done && (fcnt_q == '1));

  if (TMR_CTRL != 0) begin : gen_tmr
    c_upset_state :
    cover property (@(posedge clk) disable iff (!rst_n || $time == 0) state_mismatch);

    c_upset_fcnt :
    cover property (@(posedge clk) disable iff (!rst_n || $time == 0) fcnt_mismatch);

    c_upset_period :
    cover property (@(posedge clk) disable iff (!rst_n || $time == 0) start_fr_mismatch_q);

    c_upset_baud :
    cover property (@(posedge clk) disable iff (!rst_n || $time == 0) baud_fr_mismatch_q);

    c_upset_tx :
    cover property (@(posedge clk) disable iff (!rst_n || $time == 0) tx_fr_mismatch_q);
  end else begin : gen_single
    a_no_disagreement :
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !disagree && !tmr_err)
    else $error("hk_framer_chk: replica disagreement reported without replicas");
  end

endmodule

bind hk_framer hk_framer_chk #(
    .NUM_HK   (NUM_HK),
    .NUM_PULSE(NUM_PULSE),
    .TMR_CTRL (TMR_CTRL)
) u_hk_framer_chk (
    .*,
    .fr_state(state_q)
);
