// Readout-read client port: request/grant handshake in the read slot, range
// check, the read command and client token for the memory port, and the rd_*
// output registers loaded from the correction pipeline's client results.
module ns_rd_port
  import ns_pkg::*;
#(
    parameter int unsigned DATA_W = 32,
    parameter int unsigned DEPTH  = 4096,
    parameter int unsigned ADDR_W = 12
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the read strobe concerns this port
    input  slot_t                                               sched_all_slot_g,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                sched_all_init_busy_q,
    input  logic                                                rd_req,
    input  logic                                   [ADDR_W-1:0] rd_addr,
    output logic                                                rd_gnt,
    output ns_types#(DATA_W, ADDR_W)::mem_cmd_t                 rdp_memp_cmd_g,
    output ns_types#(DATA_W, ADDR_W)::token_t                   rdp_memp_token_g,
    /* verilator lint_off UNUSEDSIGNAL */  // the codeword and write-back fields serve the scrubber
    input  ns_types#(DATA_W, ADDR_W)::ecc_result_t              pipe_all_result_s,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   [DATA_W-1:0] rd_data,
    output logic                                                rd_valid,
    output logic                                                rd_corrected,
    output logic                                                rd_uncorrectable,
    output logic                                                rd_addr_err
);

  if (DATA_W < MIN_DATA_W || DATA_W > MAX_DATA_W) begin : gen_data_w_check
    $fatal(1, "ns_rd_port: DATA_W must be 8 to 64");
  end
  if (ADDR_W < 1 || ADDR_W > 32) begin : gen_addr_w_check
    $fatal(1, "ns_rd_port: ADDR_W must be 1 to 32");
  end
  if (DEPTH < 2 || longint'(DEPTH) > (longint'(1) << ADDR_W)) begin : gen_depth_check
    $fatal(1, "ns_rd_port: DEPTH must be 2 to 2**ADDR_W");
  end

  logic              rd_in_range_g;
  logic              rd_client_s;
  logic              rd_addr_err_s;
  logic              rd_uncorrectable_s;
  logic              rd_corrected_s;
  logic [DATA_W-1:0] rd_data_s;
  logic              rd_flags_en_s;

  // One gate from request to grant: the slot strobe is a registered decode.
  always_comb begin
    rd_gnt = rd_req & sched_all_slot_g.read;
  end

  // Compared one bit wider so that DEPTH = 2**ADDR_W needs no special case.
  always_comb begin
    rd_in_range_g = ({1'b0, rd_addr} < (ADDR_W + 1)'(DEPTH));
  end

  // An out-of-range read still takes a token through the pipeline, so its
  // error response comes back at the same latency as any other read.
  always_comb begin
    rdp_memp_cmd_g.en          = rd_gnt & rd_in_range_g;
    rdp_memp_cmd_g.we          = 1'b0;
    rdp_memp_cmd_g.addr        = rd_addr;
    rdp_memp_cmd_g.wdata       = '0;
    rdp_memp_token_g.valid     = rd_gnt;
    rdp_memp_token_g.src_scrub = 1'b0;
    rdp_memp_token_g.addr_err  = ~rd_in_range_g;
    // The initialization will rewrite the word, perhaps before this read's
    // result leaves stage S after init_busy has fallen: no write-back.
    rdp_memp_token_g.wb_ok     = ~sched_all_init_busy_q;
    rdp_memp_token_g.addr      = rd_addr;
  end

  // The three response flags are made exclusive here, so no malformed status
  // can ever raise two of them.
  always_comb begin
    rd_client_s        = pipe_all_result_s.token.valid & ~pipe_all_result_s.token.src_scrub;
    rd_addr_err_s      = pipe_all_result_s.token.addr_err;
    rd_uncorrectable_s = pipe_all_result_s.status.uncorrectable & ~rd_addr_err_s;
    rd_corrected_s     = pipe_all_result_s.status.corrected & ~rd_addr_err_s & ~rd_uncorrectable_s;
    rd_data_s          = rd_addr_err_s ? '0 : pipe_all_result_s.data;
    // Flags load with a client result and clear in the cycle after it, so
    // they are high only with rd_valid.
    rd_flags_en_s      = rd_client_s | rd_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
    end else begin
      rd_valid <= rd_client_s;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data <= '0;
    end else if (rd_client_s) begin
      rd_data <= rd_data_s;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_corrected     <= 1'b0;
      rd_uncorrectable <= 1'b0;
      rd_addr_err      <= 1'b0;
    end else if (rd_flags_en_s) begin
      rd_corrected     <= rd_client_s & rd_corrected_s;
      rd_uncorrectable <= rd_client_s & rd_uncorrectable_s;
      rd_addr_err      <= rd_client_s & rd_addr_err_s;
    end
  end

endmodule
