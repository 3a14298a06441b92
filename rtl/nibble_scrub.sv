// nibble-scrub top level: SEC-DED (Hsiao) error correction, background
// scrubbing and memory initialization in front of a single-port SRAM, with
// every access in a fixed slot of a fixed frame, and error counters. Wiring only.
module nibble_scrub
  import ns_pkg::*;
#(
    parameter  int unsigned              DATA_W     = 32,
    parameter  int unsigned              DEPTH      = 4096,
    parameter  int unsigned              ADDR_W     = 12,
    parameter  int unsigned              FRAME_LEN  = 4,
    parameter  int unsigned              TMR_CTRL   = 1,
    parameter  int unsigned              COUNT_W    = 16,
    parameter  logic        [DATA_W-1:0] INIT_DATA  = '0,
    localparam int unsigned              CHECK_W    = check_width(DATA_W),
    localparam int unsigned              CODE_W     = DATA_W + CHECK_W,
    localparam int unsigned              CORR_BIT_W = corr_bit_width(DATA_W)
) (
    input  logic                  clk,
    /* verilator lint_off SYNCASYNCNET */  // bound checkers sample rst_n to disable assertions
    input  logic                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  wr_req,
    input  logic [    ADDR_W-1:0] wr_addr,
    input  logic [    DATA_W-1:0] wr_data,
    input  logic [    CODE_W-1:0] wr_inject,
    output logic                  wr_gnt,
    output logic                  wr_addr_err,
    input  logic                  rd_req,
    input  logic [    ADDR_W-1:0] rd_addr,
    output logic                  rd_gnt,
    output logic [    DATA_W-1:0] rd_data,
    output logic                  rd_valid,
    output logic                  rd_corrected,
    output logic                  rd_uncorrectable,
    output logic                  rd_addr_err,
    output logic                  mem_en,
    output logic                  mem_we,
    output logic [    ADDR_W-1:0] mem_addr,
    output logic [    CODE_W-1:0] mem_wdata,
    input  logic [    CODE_W-1:0] mem_rdata,
    input  logic                  scrub_en,
    output logic                  corr_pulse,
    output logic [    ADDR_W-1:0] corr_addr,
    output logic                  uncorr_pulse,
    output logic [    ADDR_W-1:0] uncorr_addr,
    output logic                  err_from_scrub,
    output logic                  sweep_done,
    output logic                  tmr_err,
    output logic                  wb_drop,
    input  logic                  init_req,
    output logic                  init_busy,
    output logic                  init_done,
    output logic [CORR_BIT_W-1:0] corr_bit,
    output logic [   CHECK_W-1:0] uncorr_syndrome,
    output logic [   COUNT_W-1:0] corr_count,
    output logic [   COUNT_W-1:0] uncorr_count,
    output logic [   COUNT_W-1:0] upset_count,
    input  logic                  count_clr
);

  typedef ns_types#(DATA_W, ADDR_W)::mem_cmd_t mem_cmd_t;
  typedef ns_types#(DATA_W, ADDR_W)::token_t token_t;
  typedef ns_types#(DATA_W, ADDR_W)::snoop_t snoop_t;
  typedef ns_types#(DATA_W, ADDR_W)::ecc_result_t ecc_result_t;

  // Units that report a replica disagreement: scheduler, write port, memory
  // port, correction pipeline and scrub controller.
  localparam int unsigned TMR_SOURCES = 5;

  if (DATA_W < MIN_DATA_W || DATA_W > MAX_DATA_W) begin : gen_data_w_check
    $fatal(1, "nibble_scrub: DATA_W must be 8 to 64");
  end
  if (ADDR_W < 1 || ADDR_W > 32) begin : gen_addr_w_check
    $fatal(1, "nibble_scrub: ADDR_W must be 1 to 32");
  end
  if (DEPTH < 2 || longint'(DEPTH) > (longint'(1) << ADDR_W)) begin : gen_depth_check
    $fatal(1, "nibble_scrub: DEPTH must be 2 to 2**ADDR_W");
  end
  if (FRAME_LEN < MIN_FRAME_LEN) begin : gen_frame_len_check
    $fatal(1, "nibble_scrub: FRAME_LEN must be at least 4");
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "nibble_scrub: TMR_CTRL must be 0 or 1");
  end
  if (COUNT_W < 1 || COUNT_W > 32) begin : gen_count_w_check
    $fatal(1, "nibble_scrub: COUNT_W must be 1 to 32");
  end

  slot_t                         sched_all_slot_g;
  logic        [     ADDR_W-1:0] sched_scrub_ptr_g;
  logic                          sched_all_init_busy_q;
  logic                          sched_rep_init_last_g;
  logic                          sched_rep_tmr_err_g;
  mem_cmd_t                      wrp_memp_cmd_g;
  snoop_t                        wrp_all_snoop_m;
  logic                          wrp_rep_tmr_err_m;
  mem_cmd_t                      rdp_memp_cmd_g;
  token_t                        rdp_memp_token_g;
  mem_cmd_t                      scrub_memp_rdcmd_g;
  token_t                        scrub_memp_token_g;
  mem_cmd_t                      scrub_memp_wbcmd_g;
  mem_cmd_t                      scrub_memp_initcmd_g;
  logic                          scrub_rep_sweep_done_s;
  logic                          scrub_rep_wb_drop_s;
  logic                          scrub_rep_tmr_err_q;
  token_t                        memp_pipe_token_m;
  logic                          memp_rep_tmr_err_m;
  ecc_result_t                   pipe_all_result_s;
  logic                          pipe_rep_tmr_err_s;
  logic        [TMR_SOURCES-1:0] all_rep_tmr_err;

  ns_slot_sched #(
      .FRAME_LEN(FRAME_LEN),
      .DEPTH    (DEPTH),
      .ADDR_W   (ADDR_W),
      .TMR_CTRL (TMR_CTRL)
  ) u_sched (
      .clk                  (clk),
      .rst_n                (rst_n),
      .scrub_en             (scrub_en),
      .init_req             (init_req),
      .sched_all_slot_g     (sched_all_slot_g),
      .sched_scrub_ptr_g    (sched_scrub_ptr_g),
      .sched_all_init_busy_q(sched_all_init_busy_q),
      .sched_rep_init_last_g(sched_rep_init_last_g),
      .sched_rep_tmr_err_g  (sched_rep_tmr_err_g)
  );

  always_comb begin
    init_busy = sched_all_init_busy_q;
  end

  ns_wr_port #(
      .DATA_W  (DATA_W),
      .DEPTH   (DEPTH),
      .ADDR_W  (ADDR_W),
      .TMR_CTRL(TMR_CTRL)
  ) u_wr_port (
      .clk              (clk),
      .rst_n            (rst_n),
      .sched_all_slot_g (sched_all_slot_g),
      .wr_req           (wr_req),
      .wr_addr          (wr_addr),
      .wr_data          (wr_data),
      .wr_inject        (wr_inject),
      .wr_gnt           (wr_gnt),
      .wr_addr_err      (wr_addr_err),
      .wrp_memp_cmd_g   (wrp_memp_cmd_g),
      .wrp_all_snoop_m  (wrp_all_snoop_m),
      .wrp_rep_tmr_err_m(wrp_rep_tmr_err_m)
  );

  ns_rd_port #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_rd_port (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_all_slot_g     (sched_all_slot_g),
      .sched_all_init_busy_q(sched_all_init_busy_q),
      .rd_req               (rd_req),
      .rd_addr              (rd_addr),
      .rd_gnt               (rd_gnt),
      .rdp_memp_cmd_g       (rdp_memp_cmd_g),
      .rdp_memp_token_g     (rdp_memp_token_g),
      .pipe_all_result_s    (pipe_all_result_s),
      .rd_data              (rd_data),
      .rd_valid             (rd_valid),
      .rd_corrected         (rd_corrected),
      .rd_uncorrectable     (rd_uncorrectable),
      .rd_addr_err          (rd_addr_err)
  );

  ns_mem_port #(
      .DATA_W  (DATA_W),
      .ADDR_W  (ADDR_W),
      .TMR_CTRL(TMR_CTRL)
  ) u_mem_port (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sched_all_slot_g    (sched_all_slot_g),
      .wrp_memp_cmd_g      (wrp_memp_cmd_g),
      .rdp_memp_cmd_g      (rdp_memp_cmd_g),
      .scrub_memp_rdcmd_g  (scrub_memp_rdcmd_g),
      .scrub_memp_wbcmd_g  (scrub_memp_wbcmd_g),
      .scrub_memp_initcmd_g(scrub_memp_initcmd_g),
      .rdp_memp_token_g    (rdp_memp_token_g),
      .scrub_memp_token_g  (scrub_memp_token_g),
      .mem_en              (mem_en),
      .mem_we              (mem_we),
      .mem_addr            (mem_addr),
      .mem_wdata           (mem_wdata),
      .memp_pipe_token_m   (memp_pipe_token_m),
      .memp_rep_tmr_err_m  (memp_rep_tmr_err_m)
  );

  ns_ecc_pipe #(
      .DATA_W  (DATA_W),
      .ADDR_W  (ADDR_W),
      .TMR_CTRL(TMR_CTRL)
  ) u_ecc_pipe (
      .clk               (clk),
      .rst_n             (rst_n),
      .memp_pipe_token_m (memp_pipe_token_m),
      .mem_rdata         (mem_rdata),
      .wrp_all_snoop_m   (wrp_all_snoop_m),
      .pipe_all_result_s (pipe_all_result_s),
      .pipe_rep_tmr_err_s(pipe_rep_tmr_err_s)
  );

  ns_scrub_ctrl #(
      .DATA_W   (DATA_W),
      .DEPTH    (DEPTH),
      .ADDR_W   (ADDR_W),
      .TMR_CTRL (TMR_CTRL),
      .INIT_DATA(INIT_DATA)
  ) u_scrub_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_all_slot_g      (sched_all_slot_g),
      .sched_scrub_ptr_g     (sched_scrub_ptr_g),
      .scrub_en              (scrub_en),
      .sched_all_init_busy_q (sched_all_init_busy_q),
      .pipe_all_result_s     (pipe_all_result_s),
      .wrp_all_snoop_m       (wrp_all_snoop_m),
      .scrub_memp_rdcmd_g    (scrub_memp_rdcmd_g),
      .scrub_memp_token_g    (scrub_memp_token_g),
      .scrub_memp_wbcmd_g    (scrub_memp_wbcmd_g),
      .scrub_memp_initcmd_g  (scrub_memp_initcmd_g),
      .scrub_rep_sweep_done_s(scrub_rep_sweep_done_s),
      .scrub_rep_wb_drop_s   (scrub_rep_wb_drop_s),
      .scrub_rep_tmr_err_q   (scrub_rep_tmr_err_q)
  );

  always_comb begin
    all_rep_tmr_err = {
      scrub_rep_tmr_err_q,
      pipe_rep_tmr_err_s,
      memp_rep_tmr_err_m,
      wrp_rep_tmr_err_m,
      sched_rep_tmr_err_g
    };
  end

  ns_err_report #(
      .DATA_W     (DATA_W),
      .ADDR_W     (ADDR_W),
      .TMR_SOURCES(TMR_SOURCES),
      .COUNT_W    (COUNT_W)
  ) u_err_report (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pipe_all_result_s     (pipe_all_result_s),
      .scrub_rep_sweep_done_s(scrub_rep_sweep_done_s),
      .scrub_rep_wb_drop_s   (scrub_rep_wb_drop_s),
      .sched_rep_init_last_g (sched_rep_init_last_g),
      .all_rep_tmr_err       (all_rep_tmr_err),
      .count_clr             (count_clr),
      .corr_pulse            (corr_pulse),
      .corr_addr             (corr_addr),
      .corr_bit              (corr_bit),
      .uncorr_pulse          (uncorr_pulse),
      .uncorr_addr           (uncorr_addr),
      .uncorr_syndrome       (uncorr_syndrome),
      .err_from_scrub        (err_from_scrub),
      .sweep_done            (sweep_done),
      .tmr_err               (tmr_err),
      .wb_drop               (wb_drop),
      .init_done             (init_done),
      .corr_count            (corr_count),
      .uncorr_count          (uncorr_count),
      .upset_count           (upset_count)
  );

endmodule
