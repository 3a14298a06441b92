// evt_builder top level: per-channel hit capture, oldest-first packing of
// hit, epoch and status words into an event FIFO, and ring-buffer writes
// through nibble_scrub's write port. Wiring only.
module evt_builder
  import eb_pkg::*;
#(
    parameter  int unsigned            NUM_CH     = 16,
    parameter  int unsigned            PH_W       = 12,
    parameter  int unsigned            FIFO_DEPTH = 32,
    parameter  int unsigned            BUF_DEPTH  = 4096,
    parameter  int unsigned            ADDR_W     = 12,
    parameter  int unsigned            TMR_CTRL   = 1,
    parameter  logic        [TS_W-1:0] TS_RESET   = '0,
    localparam int unsigned            COUNT_W    = count_width(FIFO_DEPTH)
) (
    input  logic                               clk,
    /* verilator lint_off SYNCASYNCNET */  // bound checkers sample rst_n to disable assertions
    input  logic                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic  [      NUM_CH-1:0]           hit_strobe,
    input  logic  [      NUM_CH-1:0][PH_W-1:0] hit_height,
    output logic                               wr_req,
    output logic  [      ADDR_W-1:0]           wr_addr,
    output word_t                              wr_data,
    input  logic                               wr_gnt,
    input  logic  [      ADDR_W-1:0]           rd_ptr,
    output logic  [      ADDR_W-1:0]           ring_wr_ptr,
    output logic  [      ADDR_W-1:0]           ring_level,
    output logic  [LOST_TOTAL_W-1:0]           lost_count,
    output logic  [     COUNT_W-1:0]           fifo_hwm,
    output logic                               tmr_err
);

  // Units besides the ring writer that report a replica disagreement:
  // timestamp, capture, arbiter, packer and FIFO.
  localparam int unsigned TMR_SOURCES = 5;

  if (NUM_CH < MIN_NUM_CH || NUM_CH > MAX_NUM_CH) begin : gen_num_ch_check
    $fatal(1, "evt_builder: NUM_CH must be 2 to 16");
  end
  if (PH_W < MIN_PH_W || PH_W > MAX_PH_W) begin : gen_ph_w_check
    $fatal(1, "evt_builder: PH_W must be 1 to 12");
  end
  if (FIFO_DEPTH < MIN_FIFO_DEPTH || FIFO_DEPTH > MAX_FIFO_DEPTH ||
      (FIFO_DEPTH & (FIFO_DEPTH - 1)) != 0) begin : gen_fifo_depth_check
    $fatal(1, "evt_builder: FIFO_DEPTH must be a power of two, 2 to 256");
  end
  if (ADDR_W < 1 || ADDR_W > 32) begin : gen_addr_w_check
    $fatal(1, "evt_builder: ADDR_W must be 1 to 32");
  end
  if (BUF_DEPTH < 2 || longint'(BUF_DEPTH) > (longint'(1) << ADDR_W)) begin : gen_buf_depth_check
    $fatal(1, "evt_builder: BUF_DEPTH must be 2 to 2**ADDR_W");
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "evt_builder: TMR_CTRL must be 0 or 1");
  end

  logic     [       TS_W-1:0] ts_cap_time_c;
  logic     [     NUM_CH-1:0] cap_arb_valid_c;
  logic     [     NUM_CH-1:0] cap_arb_load_c;
  capture_t [     NUM_CH-1:0] cap_pack_entry_c;
  logic     [     NUM_CH-1:0] cap_pack_busy_c;
  logic     [     NUM_CH-1:0] arb_pack_grant_c;
  logic     [ CH_FIELD_W-1:0] arb_pack_channel_c;
  logic     [     NUM_CH-1:0] pack_all_drain_p;
  logic                       pack_fifo_push_p;
  word_t                      pack_fifo_word_p;
  logic                       fifo_pack_full_f;
  word_t                      fifo_ring_head_f;
  logic     [    COUNT_W-1:0] fifo_ring_count_f;
  logic                       ring_fifo_pop_w;
  logic                       ts_ring_tmr_err_q;
  logic                       cap_ring_tmr_err_q;
  logic                       arb_ring_tmr_err_q;
  logic                       pack_ring_tmr_err_q;
  logic                       fifo_ring_tmr_err_q;
  logic     [TMR_SOURCES-1:0] all_ring_tmr_err_q;

  eb_timestamp #(
      .TMR_CTRL(TMR_CTRL),
      .TS_RESET(TS_RESET)
  ) u_timestamp (
      .clk              (clk),
      .rst_n            (rst_n),
      .ts_cap_time_c    (ts_cap_time_c),
      .ts_ring_tmr_err_q(ts_ring_tmr_err_q)
  );

  eb_capture #(
      .NUM_CH  (NUM_CH),
      .PH_W    (PH_W),
      .TMR_CTRL(TMR_CTRL)
  ) u_capture (
      .clk               (clk),
      .rst_n             (rst_n),
      .hit_strobe        (hit_strobe),
      .hit_height        (hit_height),
      .ts_cap_time_c     (ts_cap_time_c),
      .pack_all_drain_p  (pack_all_drain_p),
      .cap_arb_valid_c   (cap_arb_valid_c),
      .cap_arb_load_c    (cap_arb_load_c),
      .cap_pack_entry_c  (cap_pack_entry_c),
      .cap_pack_busy_c   (cap_pack_busy_c),
      .cap_ring_tmr_err_q(cap_ring_tmr_err_q)
  );

  eb_age_arb #(
      .NUM_CH  (NUM_CH),
      .TMR_CTRL(TMR_CTRL)
  ) u_age_arb (
      .clk               (clk),
      .rst_n             (rst_n),
      .hit_strobe        (hit_strobe),
      .cap_arb_valid_c   (cap_arb_valid_c),
      .cap_arb_load_c    (cap_arb_load_c),
      .pack_all_drain_p  (pack_all_drain_p),
      .arb_pack_grant_c  (arb_pack_grant_c),
      .arb_pack_channel_c(arb_pack_channel_c),
      .arb_ring_tmr_err_q(arb_ring_tmr_err_q)
  );

  eb_packer #(
      .NUM_CH  (NUM_CH),
      .TMR_CTRL(TMR_CTRL)
  ) u_packer (
      .clk                (clk),
      .rst_n              (rst_n),
      .arb_pack_grant_c   (arb_pack_grant_c),
      .arb_pack_channel_c (arb_pack_channel_c),
      .cap_pack_entry_c   (cap_pack_entry_c),
      .cap_pack_busy_c    (cap_pack_busy_c),
      .fifo_pack_full_f   (fifo_pack_full_f),
      .pack_all_drain_p   (pack_all_drain_p),
      .pack_fifo_push_p   (pack_fifo_push_p),
      .pack_fifo_word_p   (pack_fifo_word_p),
      .lost_count         (lost_count),
      .pack_ring_tmr_err_q(pack_ring_tmr_err_q)
  );

  eb_fifo #(
      .FIFO_DEPTH(FIFO_DEPTH),
      .TMR_CTRL  (TMR_CTRL)
  ) u_fifo (
      .clk                (clk),
      .rst_n              (rst_n),
      .pack_fifo_push_p   (pack_fifo_push_p),
      .pack_fifo_word_p   (pack_fifo_word_p),
      .ring_fifo_pop_w    (ring_fifo_pop_w),
      .fifo_pack_full_f   (fifo_pack_full_f),
      .fifo_ring_head_f   (fifo_ring_head_f),
      .fifo_ring_count_f  (fifo_ring_count_f),
      .fifo_hwm           (fifo_hwm),
      .fifo_ring_tmr_err_q(fifo_ring_tmr_err_q)
  );

  always_comb begin
    all_ring_tmr_err_q = {
      ts_ring_tmr_err_q,
      cap_ring_tmr_err_q,
      arb_ring_tmr_err_q,
      pack_ring_tmr_err_q,
      fifo_ring_tmr_err_q
    };
  end

  eb_ring_writer #(
      .BUF_DEPTH  (BUF_DEPTH),
      .ADDR_W     (ADDR_W),
      .FIFO_DEPTH (FIFO_DEPTH),
      .TMR_CTRL   (TMR_CTRL),
      .TMR_SOURCES(TMR_SOURCES)
  ) u_ring_writer (
      .clk               (clk),
      .rst_n             (rst_n),
      .fifo_ring_head_f  (fifo_ring_head_f),
      .fifo_ring_count_f (fifo_ring_count_f),
      .ring_fifo_pop_w   (ring_fifo_pop_w),
      .wr_req            (wr_req),
      .wr_addr           (wr_addr),
      .wr_data           (wr_data),
      .wr_gnt            (wr_gnt),
      .rd_ptr            (rd_ptr),
      .ring_wr_ptr       (ring_wr_ptr),
      .ring_level        (ring_level),
      .all_ring_tmr_err_q(all_ring_tmr_err_q),
      .tmr_err           (tmr_err)
  );

endmodule
