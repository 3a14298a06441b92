// Formal harness of evt_builder's TMR: two instances with the same inputs,
// one of which has one replica bit of one TMR register inverted in any
// cycle (inserted by the proof script on the input upset_sel), every port
// but tmr_err equal in every cycle, and tmr_err pulsing after each upset.
// Formal only: its own registers start from known values.
module eb_formal_tmr
  import eb_pkg::*;
#(
    parameter  int unsigned            NUM_CH     = 3,
    parameter  int unsigned            PH_W       = 2,
    parameter  int unsigned            FIFO_DEPTH = 4,
    parameter  int unsigned            BUF_DEPTH  = 5,
    parameter  int unsigned            ADDR_W     = 3,
    parameter  logic        [TS_W-1:0] TS_RESET   = '0,
    // Wide enough to number every replica bit of the upset instance.
    parameter  int unsigned            UPSET_W    = 10,
    localparam int unsigned            COUNT_W    = count_width(FIFO_DEPTH)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [ NUM_CH-1:0]           hit_strobe,
    input logic [ NUM_CH-1:0][PH_W-1:0] hit_height,
    input logic                         wr_gnt,
    input logic [ ADDR_W-1:0]           rd_ptr,
    // Selects the replica bit inverted in this cycle; 0 (or a number past
    // the last bit) inverts none. Read by the inserted inverters only.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [UPSET_W-1:0]           upset_sel
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned TMR_CTRL = 1;
  localparam int unsigned NUM_REP = 3;
  localparam int unsigned INDEX_W = $clog2(FIFO_DEPTH);
  localparam int unsigned STATE_W = 3 + EPOCH_W + LOST_W + count_width(NUM_CH);
  // The TMR registers, in the order of the specification's table with the
  // pick register last, and a width that holds any of them.
  localparam int unsigned NUM_REGS = 10;
  localparam int unsigned REG_MAX_W = TS_W + STATE_W + NUM_CH * NUM_CH;

  typedef struct packed {
    logic                    wr_req;
    logic [ADDR_W-1:0]       wr_addr;
    word_t                   wr_data;
    logic [ADDR_W-1:0]       ring_wr_ptr;
    logic [ADDR_W-1:0]       ring_level;
    logic [LOST_TOTAL_W-1:0] lost_count;
    logic [COUNT_W-1:0]      fifo_hwm;
    logic                    tmr_err;
  } outputs_t;

  outputs_t clean;
  outputs_t upset;

  evt_builder #(
      .NUM_CH    (NUM_CH),
      .PH_W      (PH_W),
      .FIFO_DEPTH(FIFO_DEPTH),
      .BUF_DEPTH (BUF_DEPTH),
      .ADDR_W    (ADDR_W),
      .TMR_CTRL  (TMR_CTRL),
      .TS_RESET  (TS_RESET)
  ) u_clean (
      .clk        (clk),
      .rst_n      (rst_n),
      .hit_strobe (hit_strobe),
      .hit_height (hit_height),
      .wr_req     (clean.wr_req),
      .wr_addr    (clean.wr_addr),
      .wr_data    (clean.wr_data),
      .wr_gnt     (wr_gnt),
      .rd_ptr     (rd_ptr),
      .ring_wr_ptr(clean.ring_wr_ptr),
      .ring_level (clean.ring_level),
      .lost_count (clean.lost_count),
      .fifo_hwm   (clean.fifo_hwm),
      .tmr_err    (clean.tmr_err)
  );

  evt_builder #(
      .NUM_CH    (NUM_CH),
      .PH_W      (PH_W),
      .FIFO_DEPTH(FIFO_DEPTH),
      .BUF_DEPTH (BUF_DEPTH),
      .ADDR_W    (ADDR_W),
      .TMR_CTRL  (TMR_CTRL),
      .TS_RESET  (TS_RESET)
  ) u_upset (
      .clk        (clk),
      .rst_n      (rst_n),
      .hit_strobe (hit_strobe),
      .hit_height (hit_height),
      .wr_req     (upset.wr_req),
      .wr_addr    (upset.wr_addr),
      .wr_data    (upset.wr_data),
      .wr_gnt     (wr_gnt),
      .rd_ptr     (rd_ptr),
      .ring_wr_ptr(upset.ring_wr_ptr),
      .ring_level (upset.ring_level),
      .lost_count (upset.lost_count),
      .fifo_hwm   (upset.fifo_hwm),
      .tmr_err    (upset.tmr_err)
  );

  // The replicas of every TMR register of both instances, as the voters see
  // them (after an inserted inversion), zero-extended to one width.
  typedef logic [NUM_REGS-1:0][NUM_REP-1:0][REG_MAX_W-1:0] replicas_t;

  replicas_t clean_rep;
  replicas_t upset_rep;

  always_comb begin
    for (int k = 0; k < int'(NUM_REP); k++) begin
      clean_rep[0][k] = REG_MAX_W'(u_clean.u_timestamp.u_time_tmr.replica_q[k]);
      clean_rep[1][k] = REG_MAX_W'(u_clean.u_capture.u_valid_tmr.replica_q[k]);
      clean_rep[2][k] = REG_MAX_W'(u_clean.u_age_arb.u_age_tmr.replica_q[k]);
      clean_rep[3][k] = REG_MAX_W'(u_clean.u_age_arb.u_rr_tmr.replica_q[k]);
      clean_rep[4][k] = REG_MAX_W'(u_clean.u_packer.u_state_tmr.replica_q[k]);
      clean_rep[5][k] = REG_MAX_W'(u_clean.u_packer.u_lost_tmr.replica_q[k]);
      clean_rep[6][k] = REG_MAX_W'(u_clean.u_fifo.u_ptr_tmr.replica_q[k]);
      clean_rep[7][k] = REG_MAX_W'(u_clean.u_fifo.u_hwm_tmr.replica_q[k]);
      clean_rep[8][k] = REG_MAX_W'(u_clean.u_ring_writer.u_ring_tmr.replica_q[k]);
      clean_rep[9][k] = REG_MAX_W'(u_clean.u_age_arb.u_pick_tmr.replica_q[k]);
      upset_rep[0][k] = REG_MAX_W'(u_upset.u_timestamp.u_time_tmr.replica_q[k]);
      upset_rep[1][k] = REG_MAX_W'(u_upset.u_capture.u_valid_tmr.replica_q[k]);
      upset_rep[2][k] = REG_MAX_W'(u_upset.u_age_arb.u_age_tmr.replica_q[k]);
      upset_rep[3][k] = REG_MAX_W'(u_upset.u_age_arb.u_rr_tmr.replica_q[k]);
      upset_rep[4][k] = REG_MAX_W'(u_upset.u_packer.u_state_tmr.replica_q[k]);
      upset_rep[5][k] = REG_MAX_W'(u_upset.u_packer.u_lost_tmr.replica_q[k]);
      upset_rep[6][k] = REG_MAX_W'(u_upset.u_fifo.u_ptr_tmr.replica_q[k]);
      upset_rep[7][k] = REG_MAX_W'(u_upset.u_fifo.u_hwm_tmr.replica_q[k]);
      upset_rep[8][k] = REG_MAX_W'(u_upset.u_ring_writer.u_ring_tmr.replica_q[k]);
      upset_rep[9][k] = REG_MAX_W'(u_upset.u_age_arb.u_pick_tmr.replica_q[k]);
    end
  end

  // Reset in the first cycle, so that both instances start alike.
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  u_reset_first :
  assume property (@(posedge clk) !first_cycle_q || !rst_n);

  // A disagreement among the upset instance's replicas, seen one cycle later
  // on tmr_err.
  logic upset_seen;
  logic upset_seen_q;

  always_comb begin
    upset_seen = 1'b0;
    for (int r = 0; r < int'(NUM_REGS); r++) begin
      if ((upset_rep[r][0] != upset_rep[r][1]) || (upset_rep[r][1] != upset_rep[r][2])) begin
        upset_seen = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upset_seen_q <= 1'b0;
    end else begin
      upset_seen_q <= upset_seen;
    end
  end

  // ---------------------------------------------------------------------------
  // Every port but tmr_err equal in every cycle (wr_data while it is offered);
  // tmr_err low on the clean instance and high on the other exactly in the
  // cycle after an upset.
  // ---------------------------------------------------------------------------
  a_tmr_ports_equal :
  assert property (@(posedge clk)
      (upset.wr_req == clean.wr_req) && (upset.wr_addr == clean.wr_addr)
      && (!clean.wr_req || (upset.wr_data == clean.wr_data))
      && (upset.ring_wr_ptr == clean.ring_wr_ptr) && (upset.ring_level == clean.ring_level)
      && (upset.lost_count == clean.lost_count) && (upset.fifo_hwm == clean.fifo_hwm));

  a_tmr_err_clean :
  assert property (@(posedge clk) !clean.tmr_err);

  a_tmr_err_upset :
  assert property (@(posedge clk) upset.tmr_err == upset_seen_q);

  // ---------------------------------------------------------------------------
  // Induction helpers: the clean replicas agree; the upset instance differs
  // from the clean one in at most one replica of each register; the data
  // that is read (full capture registers, FIFO words, ring level) is equal.
  // ---------------------------------------------------------------------------
  logic                      clean_agree;
  logic                      one_replica_off;
  logic                      data_equal;
  logic        [ NUM_CH-1:0] cap_valid;
  logic        [COUNT_W-1:0] fifo_count;
  logic        [COUNT_W-1:0] fifo_rd_ptr;
  logic        [INDEX_W-1:0] offset;
  int unsigned               replicas_off;

  always_comb begin
    cap_valid = u_clean.cap_arb_valid_c;
    fifo_count = u_clean.fifo_ring_count_f;
    fifo_rd_ptr = u_clean.u_fifo.ptr_q.rd;
    clean_agree = 1'b1;
    one_replica_off = 1'b1;
    for (int r = 0; r < int'(NUM_REGS); r++) begin
      if ((clean_rep[r][0] != clean_rep[r][1]) || (clean_rep[r][1] != clean_rep[r][2])) begin
        clean_agree = 1'b0;
      end
      replicas_off = 0;
      for (int k = 0; k < int'(NUM_REP); k++) begin
        if (upset_rep[r][k] != clean_rep[r][k]) begin
          replicas_off = replicas_off + 1;
        end
      end
      if (replicas_off > 1) begin
        one_replica_off = 1'b0;
      end
    end
    data_equal = (u_upset.u_ring_writer.level_q == u_clean.u_ring_writer.level_q);
    for (int c = 0; c < int'(NUM_CH); c++) begin
      if (cap_valid[c]
          && (u_upset.u_capture.cap_pack_entry_c[c] != u_clean.u_capture.cap_pack_entry_c[c])) begin
        data_equal = 1'b0;
      end
    end
    offset = '0;
    for (int i = 0; i < int'(FIFO_DEPTH); i++) begin
      offset = INDEX_W'(i) - fifo_rd_ptr[INDEX_W-1:0];
      if ((COUNT_W'(offset) < fifo_count)
          && (u_upset.u_fifo.u_mem.storage_q[i] != u_clean.u_fifo.u_mem.storage_q[i])) begin
        data_equal = 1'b0;
      end
    end
  end

  h_clean_agree :
  assert property (@(posedge clk) clean_agree);

  h_one_replica_off :
  assert property (@(posedge clk) one_replica_off);

  h_data_equal :
  assert property (@(posedge clk) data_equal);

endmodule
