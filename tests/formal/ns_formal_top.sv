// Formal harness of the whole block: grants, read latency, the hazard rule on
// one symbolic address, memory access rules, no uncorrectable word queued, the
// address at rest and no write-back from a read granted during an
// initialization. Every input is free but a reset in the first cycle and a
// constant watched address. Formal only: its registers start from known values.
module ns_formal_top
  import ns_pkg::*;
#(
    parameter  int unsigned DATA_W     = 8,
    parameter  int unsigned DEPTH      = 5,
    parameter  int unsigned ADDR_W     = 3,
    parameter  int unsigned FRAME_LEN  = 4,
    parameter  int unsigned TMR_CTRL   = 1,
    localparam int unsigned CHECK_W    = check_width(DATA_W),
    localparam int unsigned CODE_W     = DATA_W + CHECK_W,
    localparam int unsigned CORR_BIT_W = corr_bit_width(DATA_W),
    localparam int unsigned COUNT_W    = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wr_req,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [DATA_W-1:0] wr_data,
    input logic [CODE_W-1:0] wr_inject,
    input logic              rd_req,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [CODE_W-1:0] mem_rdata,
    input logic              scrub_en,
    input logic              init_req,
    input logic              count_clr,
    // The address whose write-backs are watched: any value, held for the trace.
    input logic [ADDR_W-1:0] watch_addr
);

  localparam int unsigned PHASE_W = $clog2(FRAME_LEN);
  localparam hsiao_matrix_t H_COLUMNS = hsiao_columns(DATA_W);
  // Cycles from a read's memory access to its report pulse: D, C, S, report.
  localparam int unsigned REPORT_LAT = 4;
  localparam int unsigned WATCH_COUNT_W = $clog2(WB_QUEUE_DEPTH + 2);
  localparam int unsigned QUEUE_COUNT_W = $clog2(WB_QUEUE_DEPTH + 1);

  logic                  wr_gnt;
  logic                  wr_addr_err;
  logic                  rd_gnt;
  logic [    DATA_W-1:0] rd_data;
  logic                  rd_valid;
  logic                  rd_corrected;
  logic                  rd_uncorrectable;
  logic                  rd_addr_err;
  logic                  mem_en;
  logic                  mem_we;
  logic [    ADDR_W-1:0] mem_addr;
  logic [    CODE_W-1:0] mem_wdata;
  logic                  corr_pulse;
  logic [    ADDR_W-1:0] corr_addr;
  logic                  uncorr_pulse;
  logic [    ADDR_W-1:0] uncorr_addr;
  logic                  err_from_scrub;
  logic                  sweep_done;
  logic                  tmr_err;
  logic                  wb_drop;
  logic                  init_busy;
  logic                  init_done;
  logic [CORR_BIT_W-1:0] corr_bit;
  logic [   CHECK_W-1:0] uncorr_syndrome;
  logic [   COUNT_W-1:0] corr_count;
  logic [   COUNT_W-1:0] uncorr_count;
  logic [   COUNT_W-1:0] upset_count;

  // Ports connect by name, so a new port needs only its declaration here.
  nibble_scrub #(
      .DATA_W   (DATA_W),
      .DEPTH    (DEPTH),
      .ADDR_W   (ADDR_W),
      .FRAME_LEN(FRAME_LEN),
      .TMR_CTRL (TMR_CTRL)
  ) dut (
      .*
  );

  // Internal observation points, by hierarchical name: the frame ring, the
  // sweep pointer, the result leaving stage S, the write-back command and
  // the queue's voted valid bits, addresses and codewords.
  typedef ns_types#(DATA_W, ADDR_W)::ecc_result_t ecc_result_t;

  logic        [     FRAME_LEN-1:0]             frame_ring;
  logic        [        ADDR_W-1:0]             scrub_ptr;
  ecc_result_t                                  result_s;
  logic                                         queue_issue;
  logic        [WB_QUEUE_DEPTH-1:0]             queue_valid;
  logic        [WB_QUEUE_DEPTH-1:0][ADDR_W-1:0] queue_addr;
  logic        [WB_QUEUE_DEPTH-1:0][CODE_W-1:0] queue_codeword;

  always_comb begin
    frame_ring  = dut.u_sched.frame_voted_rep[0];
    scrub_ptr   = dut.sched_scrub_ptr_g;
    result_s    = dut.pipe_all_result_s;
    queue_issue = dut.scrub_memp_wbcmd_g.en;
    for (int i = 0; i < int'(WB_QUEUE_DEPTH); i++) begin
      queue_valid[i]    = dut.u_scrub_ctrl.queue_ctrl_q[i].valid;
      queue_addr[i]     = dut.u_scrub_ctrl.queue_ctrl_q[i].addr;
      queue_codeword[i] = dut.u_scrub_ctrl.queue_codeword_q[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------
  logic              first_cycle_q = 1'b1;
  logic [ADDR_W-1:0] watch_addr_q;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
    watch_addr_q  <= watch_addr;
  end

  u_reset_first :
  assume property (@(posedge clk) !first_cycle_q || !rst_n);

  u_watch_constant :
  assume property (@(posedge clk) first_cycle_q || (watch_addr == watch_addr_q));

  // ---------------------------------------------------------------------------
  // Reference schedule: phase FRAME_LEN-1 in reset, 0 in cycle 0, one step a cycle.
  // ---------------------------------------------------------------------------
  logic [PHASE_W-1:0] phase_q;
  logic [PHASE_W-1:0] phase_prev_q;
  logic               write_slot;
  logic               read_slot;
  logic               after_write_slot;
  logic               after_writeback_slot;
  logic               client_write;
  // init_busy one cycle ago, and an initialization write on the pins (issued
  // in a write-back slot while init_busy was high).
  logic               init_busy_q;
  logic               init_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q      <= PHASE_W'(FRAME_LEN - 1);
      phase_prev_q <= PHASE_W'(FRAME_LEN - 1);
      init_busy_q  <= 1'b0;
      init_write_q <= 1'b0;
    end else begin
      phase_q      <= (phase_q == PHASE_W'(FRAME_LEN - 1)) ? '0 : phase_q + PHASE_W'(1);
      phase_prev_q <= phase_q;
      init_busy_q  <= init_busy;
      init_write_q <= init_busy && (phase_q == PHASE_W'(PHASE_WRITEBACK));
    end
  end

  always_comb begin
    write_slot           = (phase_q == PHASE_W'(PHASE_WRITE));
    read_slot            = (phase_q == PHASE_W'(PHASE_READ));
    after_write_slot     = (phase_prev_q == PHASE_W'(PHASE_WRITE));
    after_writeback_slot = (phase_prev_q == PHASE_W'(PHASE_WRITEBACK));
    // A write at the pins in the cycle after a write slot is a client write.
    client_write         = mem_we && after_write_slot;
  end

  // ---------------------------------------------------------------------------
  // Grants: only with a request in the own slot, and always there, so a held
  // request is granted at the first slot of its kind.
  // ---------------------------------------------------------------------------
  a_grant_wr :
  assert property (@(posedge clk) wr_gnt == (wr_req && write_slot));

  a_grant_rd :
  assert property (@(posedge clk) rd_gnt == (rd_req && read_slot));

  // ---------------------------------------------------------------------------
  // Read latency: rd_valid exactly READ_LAT cycles after every rd_gnt, never else.
  // ---------------------------------------------------------------------------
  logic [READ_LAT-1:0] rd_gnt_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_gnt_past_q <= '0;
    end else begin
      rd_gnt_past_q <= {rd_gnt_past_q[READ_LAT-2:0], rd_gnt};
    end
  end

  a_latency_rd_valid :
  assert property (@(posedge clk) rd_valid == rd_gnt_past_q[READ_LAT-1]);

  // ---------------------------------------------------------------------------
  // Memory access: never at or above DEPTH, none for an out-of-range grant,
  // and a write only in the cycle after a write or write-back slot.
  // ---------------------------------------------------------------------------
  logic oor_gnt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oor_gnt_q <= 1'b0;
    end else begin
      oor_gnt_q <= (wr_gnt && ({1'b0, wr_addr} >= (ADDR_W + 1)'(DEPTH)))
          || (rd_gnt && ({1'b0, rd_addr} >= (ADDR_W + 1)'(DEPTH)));
    end
  end

  a_mem_in_range :
  assert property (@(posedge clk) !mem_en || ({1'b0, mem_addr} < (ADDR_W + 1)'(DEPTH)));

  a_mem_no_oor_access :
  assert property (@(posedge clk) !oor_gnt_q || !mem_en);

  a_mem_we_slot :
  assert property (@(posedge clk) !mem_we || (mem_en && (after_write_slot || after_writeback_slot)));

  // ---------------------------------------------------------------------------
  // Address at rest: mem_addr is zero in every cycle with mem_en low, out of
  // reset and from the first edge in reset on. Having no reset, it holds its
  // value in the cycle in which rst_n falls, and is unknown in the first.
  // ---------------------------------------------------------------------------
  logic rst_n_q = 1'b1;
  logic addr_may_hold;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  always_comb begin
    addr_may_hold = first_cycle_q || (!rst_n && rst_n_q);
  end

  a_addr_zero_when_idle :
  assert property (@(posedge clk) addr_may_hold || mem_en || (mem_addr == '0));

  // ---------------------------------------------------------------------------
  // Hazard rule on the watched address, from the pins and reports alone.
  // clean_count_q counts the corrections of the watched word that entered the
  // queue from a read no client write overtook; a client write of the word
  // clears it. Every write-back of the word must spend one.
  // ---------------------------------------------------------------------------
  logic                     watch_read;
  logic                     watch_client_write;
  logic                     watch_writeback;
  logic [   REPORT_LAT-1:0] watch_read_past_q;
  logic [   REPORT_LAT-2:0] watch_write_past_q;
  logic                     watch_enqueued;
  logic [WATCH_COUNT_W-1:0] clean_count_q;

  always_comb begin
    // A read at the pins whose command issued while init_busy was high is a
    // client read granted during an initialization: its token carries wb_ok
    // low, so its correction never enters the queue.
    watch_read = mem_en && !mem_we && (mem_addr == watch_addr) && !init_busy_q;
    watch_client_write = client_write && (mem_addr == watch_addr);
    watch_writeback = mem_we && after_writeback_slot && !init_write_q && (mem_addr == watch_addr);
    // The report of a read accessed REPORT_LAT cycles ago, corrected, not
    // dropped, no client write of the word in its D, C or S cycle, and no
    // initialization running when it left stage S (the queue takes nothing then).
    watch_enqueued = corr_pulse && (corr_addr == watch_addr) && !wb_drop && !init_busy_q
        && watch_read_past_q[REPORT_LAT-1] && (watch_write_past_q == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_read_past_q  <= '0;
      watch_write_past_q <= '0;
      clean_count_q      <= '0;
    end else begin
      watch_read_past_q  <= {watch_read_past_q[REPORT_LAT-2:0], watch_read};
      watch_write_past_q <= {watch_write_past_q[REPORT_LAT-3:0], watch_client_write};
      // A client write kills the word's entries; an initialization flushes
      // the queue in its first cycle and keeps it empty.
      if (watch_client_write || init_busy) begin
        clean_count_q <= '0;
      end else begin
        clean_count_q <= clean_count_q + WATCH_COUNT_W'(watch_enqueued) - WATCH_COUNT_W'(watch_writeback);
      end
    end
  end

  a_hazard_wb_not_overtaken :
  assert property (@(posedge clk) !watch_writeback || (clean_count_q != '0));

  // ---------------------------------------------------------------------------
  // No write-back from a read granted during an initialization: a write-back
  // of the watched word at the pins needs a correction of it entering the
  // queue since init_busy was last high, from a read whose command issued
  // with init_busy low. Client writes do not matter here (property above).
  // ---------------------------------------------------------------------------
  logic init_wb_allowed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_wb_allowed_q <= 1'b0;
    end else if (init_busy) begin
      init_wb_allowed_q <= 1'b0;
    end else if (watch_enqueued) begin
      init_wb_allowed_q <= 1'b1;
    end
  end

  a_init_no_writeback_of_init_read :
  assert property (@(posedge clk) !watch_writeback || init_wb_allowed_q);

  // Induction helpers, true of a correct design and proved with the rest:
  // the schedule keeps the reference phase, and the count is exactly the
  // queue's entries of the watched word once this cycle's report and
  // write-back are taken into account.
  logic [FRAME_LEN-1:0] frame_expected;
  logic [WATCH_COUNT_W-1:0] watch_queued;

  always_comb begin
    frame_expected = FRAME_LEN'(1) << phase_q;
    watch_queued   = '0;
    for (int i = 0; i < int'(WB_QUEUE_DEPTH); i++) begin
      if (queue_valid[i] && (queue_addr[i] == watch_addr)) begin
        watch_queued = watch_queued + WATCH_COUNT_W'(1);
      end
    end
  end

  h_sched_aligned :
  assert property (@(posedge clk) frame_ring == frame_expected);

  h_ptr_in_range :
  assert property (@(posedge clk) {1'b0, scrub_ptr} < (ADDR_W + 1)'(DEPTH));

  h_watch_count_exact :
  assert property (@(posedge clk)
      (clean_count_q + WATCH_COUNT_W'(watch_enqueued) - WATCH_COUNT_W'(watch_writeback)) == watch_queued);

  // ---------------------------------------------------------------------------
  // Uncorrectable results never enter the queue: after one, the queue holds
  // no more than the entries that survived the client write's kill and the
  // write-back's issue, and every queued codeword has a zero syndrome, which
  // no uncorrectable word has.
  // ---------------------------------------------------------------------------
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [QUEUE_COUNT_W-1:0] queue_survivors;
  logic [QUEUE_COUNT_W-1:0] queue_survivors_q;
  logic                     uncorr_result_q;
  logic                     queue_syndromes_zero;

  function automatic logic [CHECK_W-1:0] syndrome_of(input logic [CODE_W-1:0] codeword);
    logic [CHECK_W-1:0] syndrome;
    syndrome = '0;
    for (int c = 0; c < int'(CODE_W); c++) begin
      if (codeword[c]) begin
        syndrome = syndrome ^ H_COLUMNS[c][CHECK_W-1:0];
      end
    end
    return syndrome;
  endfunction

  // A client write at the pins kills every entry of its address in the same
  // cycle; the issued entry leaves too.
  always_comb begin
    queue_count = '0;
    queue_survivors = '0;
    queue_syndromes_zero = 1'b1;
    for (int i = 0; i < int'(WB_QUEUE_DEPTH); i++) begin
      if (queue_valid[i]) begin
        queue_count = queue_count + QUEUE_COUNT_W'(1);
        if (!(client_write && (queue_addr[i] == mem_addr))) begin
          queue_survivors = queue_survivors + QUEUE_COUNT_W'(1);
        end
        if (syndrome_of(queue_codeword[i]) != '0) begin
          queue_syndromes_zero = 1'b0;
        end
      end
    end
    queue_survivors = queue_survivors - QUEUE_COUNT_W'(queue_issue);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_survivors_q <= '0;
      uncorr_result_q   <= 1'b0;
    end else begin
      queue_survivors_q <= queue_survivors;
      uncorr_result_q   <= result_s.token.valid && result_s.status.uncorrectable;
    end
  end

  a_queue_uncorr_not_queued :
  assert property (@(posedge clk) !uncorr_result_q || (queue_count <= queue_survivors_q));

  a_queue_syndrome_zero :
  assert property (@(posedge clk) queue_syndromes_zero);

endmodule
