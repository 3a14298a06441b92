// Formal harness of the correction pipeline: every stage-M token, whatever
// the token and snoop streams, leaves stage S exactly three cycles later,
// with wb_ok cleared exactly when a client write to its address came in its
// C or S cycle (the top level puts no read in D in a snoop cycle). Formal
// only: its own registers start from known values.
module ns_formal_pipe
  import ns_pkg::*;
#(
    parameter  int unsigned DATA_W   = 32,
    parameter  int unsigned ADDR_W   = 12,
    parameter  int unsigned TMR_CTRL = 1,
    localparam int unsigned CHECK_W  = check_width(DATA_W),
    localparam int unsigned CODE_W   = DATA_W + CHECK_W
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input ns_types#(DATA_W, ADDR_W)::token_t              memp_pipe_token_m,
    input logic                              [CODE_W-1:0] mem_rdata,
    input ns_types#(DATA_W, ADDR_W)::snoop_t              wrp_all_snoop_m
);

  typedef ns_types#(DATA_W, ADDR_W)::token_t token_t;
  typedef ns_types#(DATA_W, ADDR_W)::snoop_t snoop_t;
  typedef ns_types#(DATA_W, ADDR_W)::ecc_result_t ecc_result_t;

  // Stage M to the result: D, C and S.
  localparam int unsigned PIPE_DEPTH = 3;
  localparam int unsigned AGE_W = $clog2(PIPE_DEPTH + 1);

  ecc_result_t pipe_all_result_s;
  logic        pipe_rep_tmr_err_s;

  ns_ecc_pipe #(
      .DATA_W  (DATA_W),
      .ADDR_W  (ADDR_W),
      .TMR_CTRL(TMR_CTRL)
  ) dut (
      .*
  );

  // The harness's own record of the last three stage-M tokens and the last
  // write snoop; reset clears the tokens as it clears the pipeline.
  // Until three cycles have passed the pipeline still holds the unknown
  // starting state, so nothing is checked.
  logic   [     AGE_W-1:0] age_q = '0;
  token_t [PIPE_DEPTH-1:0] token_m_past_q;
  snoop_t                  snoop_c_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= AGE_W'(PIPE_DEPTH);
    end else if (age_q < AGE_W'(PIPE_DEPTH)) begin
      age_q <= age_q + AGE_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_m_past_q <= '0;
    end else begin
      token_m_past_q <= {token_m_past_q[PIPE_DEPTH-2:0], memp_pipe_token_m};
    end
  end

  always_ff @(posedge clk) begin
    snoop_c_q <= wrp_all_snoop_m;
  end

  token_t expected;
  token_t result;
  logic   overtaken;

  // A client write in the token's C or S cycle (the last cycle's snoop or
  // this one's) came after its access.
  always_comb begin
    expected = token_m_past_q[PIPE_DEPTH-1];
    result = pipe_all_result_s.token;
    overtaken = (wrp_all_snoop_m.valid && (wrp_all_snoop_m.addr == expected.addr))
        || (snoop_c_q.valid && (snoop_c_q.addr == expected.addr));
    expected.wb_ok = expected.wb_ok && !overtaken;
  end

  a_token_transit :
  assert property (@(posedge clk) (age_q < AGE_W'(PIPE_DEPTH)) || (result == expected));

endmodule
