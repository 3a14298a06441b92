// Fixed-depth read correction pipeline: stage D (read data on the pins),
// C (captured codeword), S (raw codeword and syndrome), with the result
// decoded combinationally from S, with the index of the flipped bit. Every read
// token takes the same three cycles; the write snoop clears wb_ok of the C and
// S tokens of the written address.
module ns_ecc_pipe
  import ns_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter  int unsigned DATA_W   = 32,
    parameter  int unsigned ADDR_W   = 12,
    parameter  int unsigned TMR_CTRL = 1,
    localparam int unsigned CHECK_W  = check_width(DATA_W),
    localparam int unsigned CODE_W   = DATA_W + CHECK_W
) (
    input  logic                                                clk,
    /* verilator lint_off SYNCASYNCNET */  // the bound checker samples rst_n in disable iff
    input  logic                                                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  ns_types#(DATA_W, ADDR_W)::token_t                   memp_pipe_token_m,
    input  logic                                   [CODE_W-1:0] mem_rdata,
    input  ns_types#(DATA_W, ADDR_W)::snoop_t                   wrp_all_snoop_m,
    output ns_types#(DATA_W, ADDR_W)::ecc_result_t              pipe_all_result_s,
    output logic                                                pipe_rep_tmr_err_s
);

  typedef ns_types#(DATA_W, ADDR_W)::token_t token_t;
  typedef ns_types#(DATA_W, ADDR_W)::codeword_t codeword_t;
  typedef ns_types#(DATA_W, ADDR_W)::syndrome_t syndrome_t;
  typedef ns_types#(DATA_W, ADDR_W)::corr_bit_t corr_bit_t;

  localparam int unsigned NUM_REP = num_replicas(TMR_CTRL);
  localparam int unsigned CORR_BIT_W = corr_bit_width(DATA_W);

  if (DATA_W < MIN_DATA_W || DATA_W > MAX_DATA_W) begin : gen_data_w_check
    $fatal(1, "ns_ecc_pipe: DATA_W must be 8 to 64");
  end
  if (ADDR_W < 1 || ADDR_W > 32) begin : gen_addr_w_check
    $fatal(1, "ns_ecc_pipe: ADDR_W must be 1 to 32");
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "ns_ecc_pipe: TMR_CTRL must be 0 or 1");
  end

  // Tokens advance every cycle: nothing in the pipeline ever stalls.
  localparam logic [NUM_REP-1:0] TOKEN_ADVANCE = '1;

  token_t                    token_d;
  token_t                    token_c;
  token_t                    token_s;
  token_t                    token_d_next;
  token_t                    token_c_next;
  token_t                    token_s_next;
  token_t                    token_result;
  logic                      snoop_hit_c;
  logic                      snoop_hit_s;
  logic                      codeword_c_en;
  logic                      codeword_s_en;
  codeword_t                 codeword_c;
  codeword_t                 codeword_s;
  syndrome_t                 syndrome_c;
  syndrome_t                 syndrome_s;
  syndrome_t                 check_recomputed_c;
  codeword_t                 codeword_corrected_s;
  codeword_t                 flip_s;
  corr_bit_t                 corr_bit_s;
  ecc_status_t               status_s;
  /* verilator lint_off UNUSEDSIGNAL */  // voted replicas 1 and 2 equal replica 0, which alone is read
  token_t      [NUM_REP-1:0] token_d_rep;
  token_t      [NUM_REP-1:0] token_c_rep;
  token_t      [NUM_REP-1:0] token_s_rep;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      token_d_mismatch;
  logic                      token_c_mismatch;
  logic                      token_s_mismatch;

  // Write snoop: a client write at its memory access cancels the write-back
  // of any older read of the same address still in flight.
  always_comb begin
    snoop_hit_c = wrp_all_snoop_m.valid && (wrp_all_snoop_m.addr == token_c.addr);
    snoop_hit_s = wrp_all_snoop_m.valid && (wrp_all_snoop_m.addr == token_s.addr);
  end

  // Neither a stage-M nor a stage-D token meets a snoop: in the snoop cycle
  // the access on the pins is the write, and the one before it issued in the
  // write-back or an idle slot, never a read (ns_top_chk asserts both).
  always_comb begin
    token_d_next = memp_pipe_token_m;
    token_c_next = token_d;
    token_s_next = token_c;
    token_s_next.wb_ok = token_c.wb_ok && !snoop_hit_c;
    token_result = token_s;
    token_result.wb_ok = token_s.wb_ok && !snoop_hit_s;
  end

  ns_tmr_reg #(
      .WIDTH      ($bits(token_t)),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_token_d_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (TOKEN_ADVANCE),
      .d_rep   ({NUM_REP{token_d_next}}),
      .q_rep   (token_d_rep),
      .mismatch(token_d_mismatch)
  );

  ns_tmr_reg #(
      .WIDTH      ($bits(token_t)),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_token_c_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (TOKEN_ADVANCE),
      .d_rep   ({NUM_REP{token_c_next}}),
      .q_rep   (token_c_rep),
      .mismatch(token_c_mismatch)
  );

  ns_tmr_reg #(
      .WIDTH      ($bits(token_t)),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_token_s_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (TOKEN_ADVANCE),
      .d_rep   ({NUM_REP{token_s_next}}),
      .q_rep   (token_s_rep),
      .mismatch(token_s_mismatch)
  );

  // Every replica's output is voted, so replica 0 alone feeds the next stage.
  always_comb begin
    token_d = token_d_rep[0];
    token_c = token_c_rep[0];
    token_s = token_s_rep[0];
  end

  always_comb begin
    pipe_rep_tmr_err_s = token_d_mismatch || token_c_mismatch || token_s_mismatch;
  end

  // Codeword and syndrome registers are data: protected by the code, not
  // reset, and loaded only for a read that actually accessed memory.
  always_comb begin
    codeword_c_en = token_d.valid && !token_d.addr_err;
    codeword_s_en = token_c.valid && !token_c.addr_err;
  end

  always_ff @(posedge clk) begin
    if (codeword_c_en) begin
      codeword_c <= mem_rdata;
    end
  end

  ns_hsiao_enc #(
      .DATA_W(DATA_W)
  ) u_syndrome_enc (
      .data_in  (codeword_c[DATA_W-1:0]),
      .check_out(check_recomputed_c)
  );

  always_comb begin
    syndrome_c = check_recomputed_c ^ codeword_c[CODE_W-1:DATA_W];
  end

  always_ff @(posedge clk) begin
    if (codeword_s_en) begin
      codeword_s <= codeword_c;
      syndrome_s <= syndrome_c;
    end
  end

  ns_hsiao_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .codeword_in (codeword_s),
      .syndrome_in (syndrome_s),
      .flip_out    (flip_s),
      .codeword_out(codeword_corrected_s),
      .status_out  (status_s)
  );

  // Index of the flipped bit: the flip vector is one-hot or zero, so ORing
  // the indices of its set bits gives the index, or 0 when nothing flipped.
  always_comb begin
    corr_bit_s = '0;
    for (int c = 0; c < int'(CODE_W); c++) begin
      if (flip_s[c]) begin
        corr_bit_s = corr_bit_s | CORR_BIT_W'(c);
      end
    end
  end

  // An out-of-range read made no access: its result carries no data.
  always_comb begin
    pipe_all_result_s.token = token_result;
    if (token_s.addr_err) begin
      pipe_all_result_s.status   = '0;
      pipe_all_result_s.syndrome = '0;
      pipe_all_result_s.corr_bit = '0;
      pipe_all_result_s.data     = '0;
      pipe_all_result_s.codeword = '0;
    end else begin
      pipe_all_result_s.status   = status_s;
      pipe_all_result_s.syndrome = syndrome_s;
      pipe_all_result_s.corr_bit = corr_bit_s;
      pipe_all_result_s.data     = codeword_corrected_s[DATA_W-1:0];
      pipe_all_result_s.codeword = codeword_corrected_s;
    end
  end

endmodule
