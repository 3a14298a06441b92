// Framer: steps through the frame's bytes, one per character, from the
// start cycle to the CRC low byte; holds the framer state and the frame
// counter in TMR, selects the byte that the transmitter loads next, tells
// the CRC which bytes to take, and registers the block's TMR disagreement.
module hk_framer
  import hk_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter  int unsigned NUM_HK    = 8,
    parameter  int unsigned NUM_PULSE = 8,
    parameter  int unsigned TMR_CTRL  = 1,
    localparam int unsigned NUM_WORDS = num_words(NUM_HK, NUM_PULSE)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start_all_go_c,
    input  word_t [   NUM_HK-1:0] snap_fr_words_q,
    input  word_t [NUM_PULSE-1:0] cnt_fr_words_q,
    input  word_t                 start_fr_ovr_q,
    input  logic  [    CRC_W-1:0] crc_fr_value_q,
    input  logic                  tx_fr_char_end_q,
    input  logic                  start_fr_mismatch_q,
    input  logic                  baud_fr_mismatch_q,
    input  logic                  tx_fr_mismatch_q,
    output logic                  fr_all_active_q,
    output logic                  fr_tx_load_c,
    output byte_t                 fr_all_byte_c,
    output logic                  fr_crc_init_c,
    output logic                  fr_crc_en_c,
    output logic                  tmr_err
);

  localparam int unsigned NUM_REP = num_replicas(TMR_CTRL);
  localparam int unsigned BYTE_IDX_W = byte_idx_width(NUM_HK, NUM_PULSE);

  typedef logic [BYTE_IDX_W-1:0] byte_idx_t;

  typedef struct packed {
    fr_mode_e  mode;
    byte_idx_t byte_idx;
  } fr_state_t;

  localparam int unsigned FRAME_LEN = frame_len(NUM_HK, NUM_PULSE);
  localparam int unsigned NUM_BYTES = frame_bytes(NUM_HK, NUM_PULSE);
  localparam byte_idx_t LAST_BYTE = byte_idx_t'(NUM_BYTES - 1);
  // The CRC covers the counter, the length byte and the words.
  localparam byte_idx_t CRC_FIRST = byte_idx_t'(BYTE_FCNT_HI);
  localparam byte_idx_t CRC_LAST = byte_idx_t'(NUM_BYTES - 3);
  localparam fr_state_t IDLE_STATE = '{mode: FR_IDLE, byte_idx: '0};
  localparam fr_state_t FIRST_STATE = '{mode: FR_SEND, byte_idx: '0};

  if (NUM_HK < MIN_NUM_HK || NUM_HK > MAX_NUM_HK) begin : gen_num_hk_check
    $fatal(1, "hk_framer: NUM_HK must be 1 to 32");
  end
  if (NUM_PULSE < MIN_NUM_PULSE || NUM_PULSE > MAX_NUM_PULSE) begin : gen_num_pulse_check
    $fatal(1, "hk_framer: NUM_PULSE must be 1 to 32");
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "hk_framer: TMR_CTRL must be 0 or 1");
  end

  fr_state_t                             state_q;
  fr_state_t                             state_next;
  logic                                  more_bytes;
  logic                                  frame_done;
  byte_idx_t                             next_idx;
  word_t     [NUM_WORDS-1:0]             frame_words;
  byte_t     [NUM_BYTES-1:0]             frame_bytes_all;
  byte_t                                 next_byte;
  logic      [   FCNT_W-1:0]             fcnt_q;
  logic      [  NUM_REP-1:0]             state_en_rep;
  fr_state_t [  NUM_REP-1:0]             state_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // one next state serves all replicas, so only voter 0 is read
  fr_state_t [  NUM_REP-1:0]             state_q_rep;
  logic      [  NUM_REP-1:0][FCNT_W-1:0] fcnt_q_rep;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [  NUM_REP-1:0]             fcnt_en_rep;
  logic      [  NUM_REP-1:0][FCNT_W-1:0] fcnt_d_rep;
  logic                                  state_mismatch;
  logic                                  fcnt_mismatch;
  logic                                  tmr_err_q;

  always_comb begin
    state_q = state_q_rep[0];
    fcnt_q  = fcnt_q_rep[0];
  end

  // Illegal modes and indices beyond the frame count as not sending, so the
  // transmitter drives the line high and the state returns to IDLE.
  always_comb begin
    fr_all_active_q = (state_q.mode == FR_SEND) && (state_q.byte_idx <= LAST_BYTE);
  end

  // A char end comes only while sending.
  always_comb begin
    frame_done = tx_fr_char_end_q && (state_q.byte_idx == LAST_BYTE);
    more_bytes = tx_fr_char_end_q && (state_q.byte_idx != LAST_BYTE);
    next_idx   = state_q.byte_idx + byte_idx_t'(1);
  end

  always_comb begin
    if (start_all_go_c) begin
      state_next = FIRST_STATE;
    end else if (!fr_all_active_q || frame_done) begin
      state_next = IDLE_STATE;
    end else begin
      state_next = '{mode: FR_SEND, byte_idx: next_idx};
    end
  end

  always_comb begin
    state_en_rep = {NUM_REP{start_all_go_c || tx_fr_char_end_q || !fr_all_active_q}};
    state_d_rep  = {NUM_REP{state_next}};
  end

  ns_tmr_reg #(
      .WIDTH      ($bits(fr_state_t)),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE(IDLE_STATE)
  ) u_state_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (state_en_rep),
      .d_rep   (state_d_rep),
      .q_rep   (state_q_rep),
      .mismatch(state_mismatch)
  );

  // Frames completed since reset; constant while a frame is sent.
  always_comb begin
    fcnt_en_rep = {NUM_REP{frame_done}};
    fcnt_d_rep  = {NUM_REP{fcnt_q + FCNT_W'(1)}};
  end

  ns_tmr_reg #(
      .WIDTH      (FCNT_W),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_fcnt_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (fcnt_en_rep),
      .d_rep   (fcnt_d_rep),
      .q_rep   (fcnt_q_rep),
      .mismatch(fcnt_mismatch)
  );

  // Words in frame order: housekeeping, pulse counts, overrun count.
  always_comb begin
    for (int w = 0; w < int'(NUM_HK); w++) begin
      frame_words[w] = snap_fr_words_q[w];
    end
    for (int w = 0; w < int'(NUM_PULSE); w++) begin
      frame_words[NUM_HK+w] = cnt_fr_words_q[w];
    end
    frame_words[NUM_WORDS-1] = start_fr_ovr_q;
  end

  always_comb begin
    frame_bytes_all[BYTE_SYNC_HI] = SYNC_HI;
    frame_bytes_all[BYTE_SYNC_LO] = SYNC_LO;
    frame_bytes_all[BYTE_FCNT_HI] = fcnt_q[FCNT_W-1-:BYTE_W];
    frame_bytes_all[BYTE_FCNT_LO] = fcnt_q[BYTE_W-1:0];
    frame_bytes_all[BYTE_LEN]     = byte_t'(FRAME_LEN);
    for (int w = 0; w < int'(NUM_WORDS); w++) begin
      frame_bytes_all[BYTE_WORDS+2*w]   = frame_words[w][WORD_W-1-:BYTE_W];
      frame_bytes_all[BYTE_WORDS+2*w+1] = frame_words[w][BYTE_W-1:0];
    end
    frame_bytes_all[NUM_BYTES-2] = crc_fr_value_q[CRC_W-1-:BYTE_W];
    frame_bytes_all[NUM_BYTES-1] = crc_fr_value_q[BYTE_W-1:0];
  end

  // Loaded only when next_idx is in the frame; the guard keeps the mux in range.
  always_comb begin
    if (next_idx <= LAST_BYTE) begin
      next_byte = frame_bytes_all[next_idx];
    end else begin
      next_byte = SYNC_HI;
    end
  end

  always_comb begin
    fr_tx_load_c  = start_all_go_c || more_bytes;
    fr_all_byte_c = start_all_go_c ? SYNC_HI : next_byte;
    fr_crc_init_c = start_all_go_c;
    fr_crc_en_c   = more_bytes && (next_idx >= CRC_FIRST) && (next_idx <= CRC_LAST);
  end

  // Reported one cycle after any TMR register of the block disagrees.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_err_q <= 1'b0;
    end else begin
      tmr_err_q <= state_mismatch || fcnt_mismatch || start_fr_mismatch_q ||
          baud_fr_mismatch_q || tx_fr_mismatch_q;
    end
  end

  always_comb begin
    tmr_err = tmr_err_q;
  end

endmodule
