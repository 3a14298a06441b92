// Bound checker for ns_ecc_pipe: fixed three-cycle token transit from stage M
// to the result, order kept, one-hot status, syndrome and flipped-bit index
// consistent with H and the codeword, and wb_ok only ever cleared.
// Simulation only: its reset-seen flag is the one initialised variable here.
module ns_pipe_chk
  import ns_pkg::*;
#(
    parameter int unsigned DATA_W = 32,
    parameter int unsigned ADDR_W = 12
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input ns_types#(DATA_W, ADDR_W)::token_t                                memp_pipe_token_m,
    input ns_types#(DATA_W, ADDR_W)::snoop_t                                wrp_all_snoop_m,
    input ns_types#(DATA_W, ADDR_W)::ecc_result_t                           pipe_all_result_s,
    input ns_types#(DATA_W, ADDR_W)::token_t                                token_d,
    input ns_types#(DATA_W, ADDR_W)::token_t                                token_c,
    input ns_types#(DATA_W, ADDR_W)::token_t                                token_s,
    // Decoder view of stage S and replica disagreement of the stage tokens,
    // for the cover points.
    input logic                                   [ code_width(DATA_W)-1:0] flip_s,
    input logic                                   [check_width(DATA_W)-1:0] syndrome_s,
    input logic                                                             token_d_mismatch,
    input logic                                                             token_c_mismatch,
    input logic                                                             token_s_mismatch
);

  typedef ns_types#(DATA_W, ADDR_W)::token_t token_t;

  // Stage M to the result is D, C, S: three register stages.
  localparam int unsigned PIPE_DEPTH = 3;
  localparam int unsigned CHECK_W = check_width(DATA_W);
  localparam int unsigned CODE_W = code_width(DATA_W);
  localparam hsiao_matrix_t H_COLUMNS = hsiao_columns(DATA_W);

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

  // The column of H that a flipped-bit index names, or zero if none.
  function automatic logic [CHECK_W-1:0] column_of(input int unsigned index);
    if (index >= CODE_W) begin
      return '0;
    end
    return H_COLUMNS[index][CHECK_W-1:0];
  endfunction

  // Before the first reset the pipe holds random state and nothing can be
  // checked; this simulation-only flag is the one value known from time zero.
  /* verilator lint_off PROCASSINIT */  // flag must be known before any reset
  bit                      reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  // Reference history kept by the checker itself: entry i is the stage-M
  // token of i+1 cycles ago. Reset clears it as it clears the pipe.
  token_t [PIPE_DEPTH-1:0] token_m_past;
  token_t                  token_m_expected;
  token_t                  token_result;
  logic                    wb_ok_d_past;
  logic                    wb_ok_c_past;
  logic                    result_is_token_s;
  logic                    stage_d_in_step;
  logic                    stage_c_in_step;
  logic                    stage_s_in_step;

  // Two tokens are the same read if all but wb_ok agree.
  /* verilator lint_off UNUSEDSIGNAL */  // wb_ok may legally differ: the snoop clears it
  function automatic logic same_read(input token_t token_a, input token_t token_b);
    return (token_a.valid == token_b.valid) && (token_a.src_scrub == token_b.src_scrub)
        && (token_a.addr_err == token_b.addr_err) && (token_a.addr == token_b.addr);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
  logic snoop_hit_c;
  logic snoop_hit_s;
  logic snoop_hit_c_past;
  logic result_matches_expected;
  logic result_in_range;
  logic result_out_of_range;
  logic result_empty;
  logic status_is_one_hot;
  logic result_clean;
  logic result_corrected;
  logic result_uncorrectable;
  logic corrected_consistent;
  logic clean_consistent;
  logic uncorrectable_consistent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_m_past     <= '0;
      wb_ok_d_past     <= 1'b0;
      wb_ok_c_past     <= 1'b0;
      snoop_hit_c_past <= 1'b0;
    end else begin
      token_m_past     <= {token_m_past[PIPE_DEPTH-2:0], memp_pipe_token_m};
      wb_ok_d_past     <= token_d.wb_ok;
      wb_ok_c_past     <= token_c.wb_ok;
      snoop_hit_c_past <= token_c.valid && snoop_hit_c;
    end
  end

  always_comb begin
    snoop_hit_c = wrp_all_snoop_m.valid && (wrp_all_snoop_m.addr == token_c.addr);
    snoop_hit_s = wrp_all_snoop_m.valid && (wrp_all_snoop_m.addr == token_s.addr);
    token_m_expected = token_m_past[PIPE_DEPTH-1];
    token_result = pipe_all_result_s.token;
    result_matches_expected = token_result.valid
        && (token_result.addr == token_m_expected.addr)
        && (token_result.src_scrub == token_m_expected.src_scrub)
        && (token_result.addr_err == token_m_expected.addr_err);
    stage_d_in_step = same_read(token_d, token_m_past[0]);
    stage_c_in_step = same_read(token_c, token_m_past[1]);
    stage_s_in_step = same_read(token_s, token_m_past[2]);
    result_is_token_s = same_read(token_result, token_s);
    result_in_range = token_result.valid && !token_result.addr_err;
    result_out_of_range = token_result.valid && token_result.addr_err;
    result_empty = (pipe_all_result_s.status == '0) && (pipe_all_result_s.data == '0)
        && (pipe_all_result_s.codeword == '0) && (pipe_all_result_s.syndrome == '0)
        && (pipe_all_result_s.corr_bit == '0);
    status_is_one_hot = $onehot(pipe_all_result_s.status);
    result_clean = result_in_range && pipe_all_result_s.status.clean;
    result_corrected = result_in_range && pipe_all_result_s.status.corrected;
    result_uncorrectable = result_in_range && pipe_all_result_s.status.uncorrectable;
    // A corrected result: the index names a codeword bit whose column is the
    // syndrome, and the corrected codeword has a zero syndrome.
    corrected_consistent = (int'(pipe_all_result_s.corr_bit) < int'(CODE_W)) &&
        (column_of(int'(pipe_all_result_s.corr_bit)) == pipe_all_result_s.syndrome) &&
        (syndrome_of(pipe_all_result_s.codeword) == '0);
    clean_consistent = (pipe_all_result_s.syndrome == '0) && (pipe_all_result_s.corr_bit == '0)
        && (syndrome_of(pipe_all_result_s.codeword) == '0);
    // An uncorrectable codeword leaves raw, so its syndrome is recomputable.
    uncorrectable_consistent = (pipe_all_result_s.syndrome != '0)
        && (pipe_all_result_s.corr_bit == '0)
        && (syndrome_of(pipe_all_result_s.codeword) == pipe_all_result_s.syndrome);
  end

  token_delivered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    token_m_expected.valid |-> result_matches_expected)
  else $error("ns_pipe_chk: a stage-M token did not reach the result three cycles later intact");

  // Every result is the stage-M token of exactly three cycles before, so no
  // token is created, lost, duplicated or overtaken.
  token_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    token_result.valid |-> (token_m_expected.valid && result_matches_expected))
  else $error("ns_pipe_chk: a result token is not the stage-M token of three cycles before");

  // Each stage holds the stage-M token of one, two and three cycles before.
  stages_in_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    stage_d_in_step && stage_c_in_step && stage_s_in_step)
  else $error("ns_pipe_chk: a stage token is not the stage-M token of its age");

  result_from_stage_s :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) result_is_token_s)
  else $error("ns_pipe_chk: the result token is not the stage-S token");

  status_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) result_in_range |-> status_is_one_hot)
  else $error("ns_pipe_chk: status of an in-range result is not one-hot");

  addr_err_result_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) result_out_of_range |-> result_empty)
  else $error("ns_pipe_chk: an address-error result carries status or data");

  corrected_bit_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    result_corrected |-> corrected_consistent)
  else $error("ns_pipe_chk: corrected result whose bit index does not match its syndrome");

  clean_syndrome_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    result_clean |-> clean_consistent)
  else $error("ns_pipe_chk: clean result with a nonzero syndrome or bit index");

  uncorrectable_syndrome_raw :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    result_uncorrectable |-> uncorrectable_consistent)
  else $error("ns_pipe_chk: uncorrectable result whose syndrome is not that of its raw codeword");

  wb_ok_never_set_d :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (token_d.valid && token_d.wb_ok) |-> token_m_past[0].wb_ok)
  else $error("ns_pipe_chk: wb_ok set again between stages M and D");

  wb_ok_never_set_c :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (token_c.valid && token_c.wb_ok) |-> wb_ok_d_past)
  else $error("ns_pipe_chk: wb_ok set again between stages D and C");

  wb_ok_never_set_s :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (token_s.valid && token_s.wb_ok) |-> wb_ok_c_past)
  else $error("ns_pipe_chk: wb_ok set again between stages C and S");

  wb_ok_never_set_result :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (token_result.valid && token_result.wb_ok) |-> token_s.wb_ok)
  else $error("ns_pipe_chk: wb_ok set again between stage S and the result");

  wb_ok_never_set_end_to_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (token_result.valid && token_result.wb_ok) |-> token_m_expected.wb_ok)
  else $error("ns_pipe_chk: wb_ok of a result set although its stage-M token had it clear");

  // A client write cancels the write-back of every in-flight read of its
  // address in stages C and S, including the result leaving S in that same
  // cycle. Stage D never holds a read in the snoop cycle (ns_top_chk asserts
  // the slot order), so its token passes to C with its wb_ok unchanged.
  snoop_skips_d :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    token_c.valid |-> token_c.wb_ok == wb_ok_d_past)
  else $error("ns_pipe_chk: wb_ok changed between stages D and C");

  snoop_clears_c :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) snoop_hit_c_past |-> !token_s.wb_ok)
  else $error("ns_pipe_chk: write snoop did not clear wb_ok of the stage-C token");

  snoop_clears_s :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (token_s.valid && snoop_hit_s) |-> !token_result.wb_ok)
  else $error("ns_pipe_chk: write snoop did not clear wb_ok of the result");

  // Cover points: every decoder outcome of the errors table, the write-back
  // of a correction cancelled by a client write in each of stages C and S,
  // and an upset in each stage token.
  logic live_read_c;
  logic live_read_s;
  logic flip_in_data;
  logic flip_in_check;

  always_comb begin
    live_read_c   = token_c.valid && !token_c.addr_err && token_c.wb_ok;
    live_read_s   = token_s.valid && !token_s.addr_err && token_s.wb_ok;
    flip_in_data  = flip_s[DATA_W-1:0] != '0;
    flip_in_check = (flip_s >> DATA_W) != '0;
  end

  c_result_clean :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    result_in_range && pipe_all_result_s.status.clean);

  c_corrected_data_bit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    result_corrected && flip_in_data);

  c_corrected_check_bit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    result_corrected && flip_in_check);

  // A double error has an even-weight syndrome; an odd one that matches no
  // column (three or more errors) is the errors table's other uncorrectable row.
  c_uncorrectable_double :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    result_uncorrectable && !(^syndrome_s));

  c_uncorrectable_no_column :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    result_uncorrectable && (^syndrome_s));

  c_result_addr_err :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) result_out_of_range);

  c_wb_cancelled_in_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    live_read_c && snoop_hit_c ##1 result_corrected);

  c_wb_cancelled_in_s :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    live_read_s && snoop_hit_s && result_corrected);

  c_upset_token_d :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) token_d_mismatch);

  c_upset_token_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) token_c_mismatch);

  c_upset_token_s :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) token_s_mismatch);

endmodule

bind ns_ecc_pipe ns_pipe_chk #(
    .DATA_W(DATA_W),
    .ADDR_W(ADDR_W)
) u_ns_pipe_chk (.*);
