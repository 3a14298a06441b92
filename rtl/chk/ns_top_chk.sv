// Bound checker for the top level: client handshake protocol, the fixed slot
// schedule of grants, fixed read latency, memory access rules, the response
// flags and the initialization sweep: client reads granted during it carry
// wb_ok low and are never written back. It keeps its own frame phase and
// initialization address, independent of the design's.
module ns_top_chk
  import ns_pkg::*;
#(
    parameter  int unsigned              DATA_W    = 32,
    parameter  int unsigned              DEPTH     = 4096,
    parameter  int unsigned              ADDR_W    = 12,
    parameter  int unsigned              FRAME_LEN = 4,
    parameter  logic        [DATA_W-1:0] INIT_DATA = '0,
    localparam int unsigned              CHECK_W   = check_width(DATA_W),
    localparam int unsigned              CODE_W    = DATA_W + CHECK_W
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           wr_req,
    input logic                              [ADDR_W-1:0] wr_addr,
    input logic                              [DATA_W-1:0] wr_data,
    input logic                              [CODE_W-1:0] wr_inject,
    input logic                                           wr_gnt,
    input logic                                           wr_addr_err,
    input logic                                           rd_req,
    input logic                              [ADDR_W-1:0] rd_addr,
    input logic                                           rd_gnt,
    input logic                                           rd_valid,
    input logic                                           rd_corrected,
    input logic                                           rd_uncorrectable,
    input logic                                           rd_addr_err,
    input logic                                           mem_en,
    input logic                                           mem_we,
    input logic                              [ADDR_W-1:0] mem_addr,
    input logic                              [CODE_W-1:0] mem_wdata,
    input logic                                           init_req,
    input logic                                           init_busy,
    input logic                                           init_done,
    // Correction reports, for the write-backs allowed after an initialization.
    input logic                                           corr_pulse,
    input logic                              [ADDR_W-1:0] corr_addr,
    input logic                                           wb_drop,
    // Replica disagreement of the write snoop, for the cover points.
    input logic                                           wrp_rep_tmr_err_m,
    // The write snoop and the stage-M read token, for the slot-order check and
    // the wb_ok of client reads granted during an initialization.
    /* verilator lint_off UNUSEDSIGNAL */  // the token's address is not checked
    input ns_types#(DATA_W, ADDR_W)::snoop_t              wrp_all_snoop_m,
    input ns_types#(DATA_W, ADDR_W)::token_t              memp_pipe_token_m
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam hsiao_matrix_t H_COLUMNS = hsiao_columns(DATA_W);
  // Cycles from a read's memory access to its report pulse: D, C, S, report.
  localparam int unsigned REPORT_LAT = 4;

  // H times a codeword, from the columns rather than the design's encoder.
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

  int unsigned                phase_q;
  logic                       wr_slot;
  logic                       rd_slot;
  logic                       wr_in_range;
  logic                       rd_in_range;
  logic                       wr_access_q;
  logic                       rd_access_q;
  logic                       wr_oor_gnt_q;
  logic                       rd_oor_gnt_q;
  logic                       we_slot_q;
  logic                       idle_slot_q;
  logic        [READ_LAT-1:0] rd_gnt_hist_q;
  // Initialization: the address the next initialization write must have, the
  // write expected on the pins, and init_busy one and two cycles back.
  logic                       init_wb_slot;
  logic                       init_last_slot;
  int unsigned                init_addr_q;
  logic                       init_write_due_q;
  int unsigned                init_write_addr_q;
  logic                       wb_slot_q;
  logic                       busy_scrub_slot_q;
  logic                       init_busy_d1_q;
  logic                       init_busy_d2_q;
  // A read token in stage D: the stage-M token of the cycle before.
  logic                       read_in_d_q;

  // The phase the schedule must have: FRAME_LEN-1 in reset, 0 in cycle 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= FRAME_LEN - 1;
    end else if (phase_q == FRAME_LEN - 1) begin
      phase_q <= 0;
    end else begin
      phase_q <= phase_q + 1;
    end
  end

  always_comb begin
    init_wb_slot   = init_busy && (phase_q == PHASE_WRITEBACK);
    init_last_slot = init_wb_slot && (init_addr_q == DEPTH - 1);
  end

  // The initialization starts from address 0 and takes one address per
  // write-back slot while init_busy is high.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_addr_q       <= 0;
      init_write_due_q  <= 1'b0;
      init_write_addr_q <= 0;
      wb_slot_q         <= 1'b0;
      busy_scrub_slot_q <= 1'b0;
      init_busy_d1_q    <= 1'b0;
      init_busy_d2_q    <= 1'b0;
    end else begin
      if (!init_busy && init_req) begin
        init_addr_q <= 0;
      end else if (init_wb_slot) begin
        init_addr_q <= init_addr_q + 1;
      end
      init_write_due_q  <= init_wb_slot;
      init_write_addr_q <= init_addr_q;
      wb_slot_q         <= (phase_q == PHASE_WRITEBACK);
      busy_scrub_slot_q <= init_busy && (phase_q == PHASE_SCRUB);
      init_busy_d1_q    <= init_busy;
      init_busy_d2_q    <= init_busy_d1_q;
    end
  end

  always_comb begin
    wr_slot     = (phase_q == PHASE_WRITE);
    rd_slot     = (phase_q == PHASE_READ);
    wr_in_range = ({1'b0, wr_addr} < (ADDR_W + 1)'(DEPTH));
    rd_in_range = ({1'b0, rd_addr} < (ADDR_W + 1)'(DEPTH));
  end

  // What the previous cycle's slot allows on the memory pins in this cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_access_q   <= 1'b0;
      rd_access_q   <= 1'b0;
      wr_oor_gnt_q  <= 1'b0;
      rd_oor_gnt_q  <= 1'b0;
      we_slot_q     <= 1'b0;
      idle_slot_q   <= 1'b0;
      rd_gnt_hist_q <= '0;
      read_in_d_q   <= 1'b0;
    end else begin
      wr_access_q   <= wr_slot & wr_gnt & wr_in_range;
      rd_access_q   <= rd_slot & rd_gnt & rd_in_range;
      wr_oor_gnt_q  <= wr_gnt & ~wr_in_range;
      rd_oor_gnt_q  <= rd_gnt & ~rd_in_range;
      we_slot_q     <= (phase_q == PHASE_WRITE) || (phase_q == PHASE_WRITEBACK);
      idle_slot_q   <= (phase_q >= PHASE_IDLE_FIRST);
      rd_gnt_hist_q <= {rd_gnt_hist_q[READ_LAT-2:0], rd_gnt};
      read_in_d_q   <= memp_pipe_token_m.valid;
    end
  end

  // Every property ignores time 0: with random initial values the simulator
  // can see a clock edge there before any reset has reached the flops.

  // Client protocol: a raised request holds, with its address and data,
  // until it is granted. A drop is a client bug that must be flagged.
  a_wr_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_req && !wr_gnt |=> wr_req && $stable(
      wr_addr
  ) && $stable(
      wr_data
  ) && $stable(
      wr_inject
  ))
  else $error("ns_top_chk: wr_req, wr_addr, wr_data or wr_inject changed before wr_gnt");

  a_rd_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rd_req && !rd_gnt |=> rd_req && $stable(
      rd_addr
  ))
  else $error("ns_top_chk: rd_req or rd_addr changed before rd_gnt");

  // Grants: only in their own slot, only with a request, and at the first
  // slot of their kind.
  a_wr_gnt_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_gnt |-> wr_req && wr_slot)
  else $error("ns_top_chk: wr_gnt outside the write slot or without wr_req");

  a_rd_gnt_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rd_gnt |-> rd_req && rd_slot)
  else $error("ns_top_chk: rd_gnt outside the read slot or without rd_req");

  a_wr_gnt_given :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_req && wr_slot |-> wr_gnt)
  else $error("ns_top_chk: wr_req not granted in the write slot");

  a_rd_gnt_given :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rd_req && rd_slot |-> rd_gnt)
  else $error("ns_top_chk: rd_req not granted in the read slot");

  // Fixed latency: rd_valid exactly READ_LAT cycles after every rd_gnt, and
  // at no other time.
  a_rd_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rd_valid == rd_gnt_hist_q[READ_LAT-1])
  else $error("ns_top_chk: rd_valid not exactly READ_LAT cycles after rd_gnt");

  a_wr_addr_err_timing :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_addr_err == wr_oor_gnt_q)
  else $error("ns_top_chk: wr_addr_err not exactly one cycle after an out-of-range wr_gnt");

  // Memory pins.
  a_mem_we_slot :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mem_we |-> mem_en && we_slot_q)
  else $error("ns_top_chk: mem_we outside the cycle after a write or write-back slot");

  a_mem_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) idle_slot_q |-> !mem_en)
  else $error("ns_top_chk: mem_en in the cycle after an idle slot");

  a_mem_no_oor_access :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_oor_gnt_q || rd_oor_gnt_q |-> !mem_en)
  else $error("ns_top_chk: memory accessed for an out-of-range grant");

  a_mem_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mem_en |-> ({1'b0, mem_addr} < (ADDR_W + 1)'(
      DEPTH)))
  else $error("ns_top_chk: memory accessed at an address at or above DEPTH");

  a_mem_client_write :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_access_q |-> mem_en && mem_we)
  else $error("ns_top_chk: granted in-range write did not reach the memory pins");

  a_mem_client_read :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rd_access_q |-> mem_en && !mem_we)
  else $error("ns_top_chk: granted in-range read did not reach the memory pins");

  // Slot order: a write snoop never meets a read token in stage M or D. The
  // correction pipeline compares the snoop with stages C and S only, so a
  // slot order that put a read in D in the snoop cycle would let a scrub
  // write-back overwrite the client's newer data.
  a_snoop_no_read_in_m_or_d :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      wrp_all_snoop_m.valid |-> !memp_pipe_token_m.valid && !read_in_d_q)
  else $error("ns_top_chk: a write snoop met a read token in stage M or D");

  // A client read granted while init_busy is high never has its correction
  // written back: its token leaves the memory port with wb_ok low. The read
  // of the last read slot before B has its result leave stage S after
  // init_busy has fallen, where nothing else would stop its write-back.
  a_init_read_wb_ok_low :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      memp_pipe_token_m.valid && !memp_pipe_token_m.src_scrub && init_busy_d1_q
      |-> !memp_pipe_token_m.wb_ok)
  else $error("ns_top_chk: a client read granted while init_busy was high has wb_ok high");

  // The same rule from the pins and reports alone, without the token's wb_ok,
  // which a_init_read_wb_ok_low and the scrub checker's shadow queue trust: a
  // write-back of an address on the pins needs a correction of it that
  // entered the queue since init_busy was last high. A read is followed from
  // its access on the pins to its report REPORT_LAT cycles later. It counts
  // only if its command issued with init_busy low, and a client write of its
  // address in its D, C or S cycle cancels it, as the snoop clears its wb_ok.
  // Its report counts only without wb_drop and with init_busy low in its S
  // cycle, since the queue takes nothing while init_busy is high. Tests that
  // upset the report registers run without the checkers.
  logic                              wr_slot_q;
  logic                              read_counted;
  logic                              client_write_pins;
  logic                              writeback_pins;
  logic                              corr_enqueued;
  logic [REPORT_LAT-1:0]             read_hist_valid_q;
  logic [REPORT_LAT-1:0][ADDR_W-1:0] read_hist_addr_q;
  // One flag per word: a correction of it is in the queue or was written back
  // since init_busy was last high, and no client write came after it.
  logic [     DEPTH-1:0]             wb_allowed_q;

  // The initialization's write-back slots carry its writes, not write-backs.
  always_comb begin
    read_counted = mem_en && !mem_we && !init_busy_d1_q;
    client_write_pins = mem_en && mem_we && wr_slot_q;
    writeback_pins = mem_en && mem_we && wb_slot_q && !init_write_due_q;
    corr_enqueued     = corr_pulse && !wb_drop && !init_busy_d1_q
        && read_hist_valid_q[REPORT_LAT-1] && (read_hist_addr_q[REPORT_LAT-1] == corr_addr);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot_q         <= 1'b0;
      read_hist_valid_q <= '0;
      read_hist_addr_q  <= '0;
    end else begin
      wr_slot_q <= (phase_q == PHASE_WRITE);
      read_hist_valid_q[0] <= read_counted;
      read_hist_addr_q[0] <= mem_addr;
      for (int i = 1; i < int'(REPORT_LAT); i++) begin
        read_hist_valid_q[i] <= read_hist_valid_q[i-1]
            && !(client_write_pins && (mem_addr == read_hist_addr_q[i-1]));
        read_hist_addr_q[i] <= read_hist_addr_q[i-1];
      end
    end
  end

  // Reset empties the queue; an initialization flushes it in its first cycle
  // and keeps it empty; a client write kills its address's entries, also one
  // enqueued in the same cycle, so the clear comes last.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_allowed_q <= '0;
    end else if (init_busy) begin
      wb_allowed_q <= '0;
    end else begin
      if (corr_enqueued) begin
        wb_allowed_q[corr_addr] <= 1'b1;
      end
      if (client_write_pins) begin
        wb_allowed_q[mem_addr] <= 1'b0;
      end
    end
  end

  a_init_read_no_writeback :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      writeback_pins |-> wb_allowed_q[mem_addr])
  else
    $error(
        "ns_top_chk: a write-back of an address with no correction of it queued since init_busy was last high"
    );

  // Read response flags.
  a_rd_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $onehot0(
      {rd_corrected, rd_uncorrectable, rd_addr_err}
  ))
  else $error("ns_top_chk: more than one of rd_corrected, rd_uncorrectable, rd_addr_err");

  a_rd_flags_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      rd_corrected || rd_uncorrectable || rd_addr_err |-> rd_valid)
  else $error("ns_top_chk: a read response flag without rd_valid");

  // Initialization sweep.
  a_init_busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !init_busy && init_req |=> init_busy)
  else $error("ns_top_chk: init_busy did not rise in the cycle after init_req");

  a_init_busy_no_rise :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !init_busy && !init_req |=> !init_busy)
  else $error("ns_top_chk: init_busy rose without init_req");

  a_init_busy_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) init_busy && !init_last_slot |=> init_busy)
  else $error("ns_top_chk: init_busy fell before the write of DEPTH-1");

  a_init_busy_falls :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) init_last_slot |=> !init_busy)
  else $error("ns_top_chk: init_busy still high after the write of DEPTH-1");

  a_init_write :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      init_write_due_q |-> mem_en && mem_we && (int'(mem_addr) == init_write_addr_q) &&
      (mem_wdata[DATA_W-1:0] == INIT_DATA) && (syndrome_of(
      mem_wdata
  ) == '0))
  else
    $error(
        "ns_top_chk: write-back slot of an initialization did not write INIT_DATA to the next address"
    );

  a_init_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      init_busy_d1_q && mem_we |-> wr_access_q || wb_slot_q)
  else
    $error(
        "ns_top_chk: a write during an initialization outside the cycle after a write-back slot"
    );

  a_init_no_scrub_read :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) busy_scrub_slot_q |-> !mem_en)
  else $error("ns_top_chk: memory access after a scrub slot during an initialization");

  a_init_done_timing :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      init_done == (init_busy_d2_q && !init_busy_d1_q))
  else $error("ns_top_chk: init_done not exactly two cycles after the last cycle of init_busy");

  // Reset: no memory access and no grant while rst_n is low.
  a_reset_mem_quiet :
  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |-> !mem_en && !mem_we)
  else $error("ns_top_chk: mem_en or mem_we high during reset");

  a_reset_no_grant :
  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |-> !wr_gnt && !rd_gnt)
  else $error("ns_top_chk: a grant during reset");

  // Cover points: both client grants, every client-visible response of the
  // errors table, each protocol violation, an upset in the write snoop and
  // the initialization cases.
  //
  // A dropped or changed request is covered at the falling edge of the cycle
  // in which it happens, from the request as it stood at the last rising
  // edge. At the rising edge that ends that cycle a_wr_req_held or
  // a_rd_req_held fails and stops the simulation, and the simulator may run
  // that assertion's action before a cover property of the same edge.
  logic [ADDR_W-1:0] rd_addr_prev_q;
  logic              wr_waiting_q;
  logic              rd_waiting_q;

  always_ff @(posedge clk) begin
    rd_addr_prev_q <= rd_addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_waiting_q <= 1'b0;
      rd_waiting_q <= 1'b0;
    end else begin
      wr_waiting_q <= wr_req && !wr_gnt;
      rd_waiting_q <= rd_req && !rd_gnt;
    end
  end

  c_wr_gnt :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_gnt);

  c_rd_gnt :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) rd_gnt);

  c_read_clean :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      rd_valid && !rd_corrected && !rd_uncorrectable && !rd_addr_err);

  c_read_corrected :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) rd_valid && rd_corrected);

  c_read_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) rd_valid && rd_uncorrectable);

  c_read_addr_err :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) rd_valid && rd_addr_err);

  c_write_addr_err :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_addr_err);

  c_wr_req_dropped :
  cover property (@(negedge clk) disable iff (!rst_n || $time == 0) wr_waiting_q && !wr_req);

  c_rd_req_dropped :
  cover property (@(negedge clk) disable iff (!rst_n || $time == 0) rd_waiting_q && !rd_req);

  c_rd_addr_changed :
  cover property (@(negedge clk) disable iff (!rst_n || $time == 0)
      rd_waiting_q && rd_req && (rd_addr != rd_addr_prev_q));

  c_upset_snoop :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) wrp_rep_tmr_err_m);

  // Initialization: started, aborted by reset, done, a request while busy,
  // client accesses while busy, and a request in the cycle after the last
  // cycle of init_busy, which starts the next one at once.
  c_init_start :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) !init_busy && init_req);

  c_init_abort :
  cover property (@(posedge clk) disable iff ($time == 0) rst_n && init_busy ##1 !rst_n);

  c_init_done :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) init_done);

  c_init_req_ignored :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) init_busy && init_req);

  c_init_client_write :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) init_busy && wr_gnt);

  c_init_client_read :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) init_busy && rd_gnt);

  // The read granted in the last read slot before B: its result leaves S
  // after init_busy has fallen, and it was a correction.
  c_init_last_read_corrected :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      init_busy && rd_gnt ##4 !init_busy ##1 rd_valid && rd_corrected);

  c_init_restart_at_end :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      init_busy_d1_q && !init_busy && init_req);

endmodule

bind nibble_scrub ns_top_chk #(
    .DATA_W   (DATA_W),
    .DEPTH    (DEPTH),
    .ADDR_W   (ADDR_W),
    .FRAME_LEN(FRAME_LEN),
    .INIT_DATA(INIT_DATA)
) u_ns_top_chk (.*);
