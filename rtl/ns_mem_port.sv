// Memory command register (stage M): picks the one source the slot strobe
// allows, registers its command and read token, and drives every SRAM pin
// from flops. Enable, write enable, address and token are triplicated; the
// address and write data have no reset, so they hold when rst_n falls.
module ns_mem_port
  import ns_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter  int unsigned DATA_W   = 32,
    parameter  int unsigned ADDR_W   = 12,
    parameter  int unsigned TMR_CTRL = 1,
    localparam int unsigned CHECK_W  = check_width(DATA_W),
    localparam int unsigned CODE_W   = DATA_W + CHECK_W
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  slot_t                                            sched_all_slot_g,
    input  ns_types#(DATA_W, ADDR_W)::mem_cmd_t              wrp_memp_cmd_g,
    input  ns_types#(DATA_W, ADDR_W)::mem_cmd_t              rdp_memp_cmd_g,
    input  ns_types#(DATA_W, ADDR_W)::mem_cmd_t              scrub_memp_rdcmd_g,
    input  ns_types#(DATA_W, ADDR_W)::mem_cmd_t              scrub_memp_wbcmd_g,
    input  ns_types#(DATA_W, ADDR_W)::mem_cmd_t              scrub_memp_initcmd_g,
    input  ns_types#(DATA_W, ADDR_W)::token_t                rdp_memp_token_g,
    input  ns_types#(DATA_W, ADDR_W)::token_t                scrub_memp_token_g,
    output logic                                             mem_en,
    output logic                                             mem_we,
    output logic                                [ADDR_W-1:0] mem_addr,
    output logic                                [CODE_W-1:0] mem_wdata,
    output ns_types#(DATA_W, ADDR_W)::token_t                memp_pipe_token_m,
    output logic                                             memp_rep_tmr_err_m
);

  typedef ns_types#(DATA_W, ADDR_W)::mem_cmd_t mem_cmd_t;
  typedef ns_types#(DATA_W, ADDR_W)::token_t token_t;

  // Protected part of the command that reset clears: enable and write enable.
  typedef struct packed {
    logic en;
    logic we;
  } cmd_ctrl_t;

  localparam int unsigned NUM_REP = num_replicas(TMR_CTRL);

  if (DATA_W < MIN_DATA_W || DATA_W > MAX_DATA_W) begin : gen_data_w_check
    $fatal(1, "ns_mem_port: DATA_W must be 8 to 64");
  end
  if (ADDR_W < 1 || ADDR_W > 32) begin : gen_addr_w_check
    $fatal(1, "ns_mem_port: ADDR_W must be 1 to 32");
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "ns_mem_port: TMR_CTRL must be 0 or 1");
  end

  mem_cmd_t                            sel_cmd_g;
  token_t                              sel_token_g;
  logic                                sel_en_g;
  logic                                sel_we_g;
  logic      [ ADDR_W-1:0]             sel_addr_g;
  logic      [NUM_REP-1:0]             cmd_en_rep;
  cmd_ctrl_t [NUM_REP-1:0]             cmd_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // one next state serves all replicas, so only voter 0 is read
  cmd_ctrl_t [NUM_REP-1:0]             cmd_q_rep;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                ctrl_mismatch;
  logic      [NUM_REP-1:0]             addr_en_rep;
  logic      [NUM_REP-1:0][ADDR_W-1:0] addr_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // as above
  logic      [NUM_REP-1:0][ADDR_W-1:0] addr_q_rep;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                addr_mismatch;
  logic                                cmd_mismatch;
  logic      [NUM_REP-1:0]             token_en_rep;
  token_t    [NUM_REP-1:0]             token_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // as above
  token_t    [NUM_REP-1:0]             token_q_rep;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                token_mismatch;

  // Only the slot strobe selects: a source's command is never looked at
  // outside its own slot, so no source can steal another's access. The
  // write-back slot serves the initialization while it runs, and the queue,
  // which issues nothing then, otherwise.
  always_comb begin
    sel_cmd_g   = '0;
    sel_token_g = '0;
    if (sched_all_slot_g.write) begin
      sel_cmd_g = wrp_memp_cmd_g;
    end else if (sched_all_slot_g.read) begin
      sel_cmd_g   = rdp_memp_cmd_g;
      sel_token_g = rdp_memp_token_g;
    end else if (sched_all_slot_g.scrub) begin
      sel_cmd_g   = scrub_memp_rdcmd_g;
      sel_token_g = scrub_memp_token_g;
    end else if (sched_all_slot_g.writeback) begin
      if (scrub_memp_initcmd_g.en) begin
        sel_cmd_g = scrub_memp_initcmd_g;
      end else begin
        sel_cmd_g = scrub_memp_wbcmd_g;
      end
    end
    sel_en_g   = sel_cmd_g.en;
    sel_we_g   = sel_cmd_g.en & sel_cmd_g.we;
    // A source without a request still drives its address (a client's
    // address lines, the sweep pointer with scrub_en low): it must not
    // reach the pins.
    sel_addr_g = sel_cmd_g.en ? sel_cmd_g.addr : '0;
  end

  // The whole command loads every cycle: in a cycle with nothing to issue
  // mem_en and mem_we fall and the address returns to zero.
  always_comb begin
    for (int i = 0; i < int'(NUM_REP); i++) begin
      cmd_en_rep[i]  = 1'b1;
      cmd_d_rep[i]   = '{en: sel_en_g, we: sel_we_g};
      addr_en_rep[i] = 1'b1;
      addr_d_rep[i]  = sel_addr_g;
    end
  end

  ns_tmr_reg #(
      .WIDTH      ($bits(cmd_ctrl_t)),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_cmd_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (cmd_en_rep),
      .d_rep   (cmd_d_rep),
      .q_rep   (cmd_q_rep),
      .mismatch(ctrl_mismatch)
  );

  // No reset: an asynchronous clear would move the address under a write
  // that the SRAM is about to sample, and store its codeword at another word.
  // Loading every cycle, it is zero from the first edge in reset.
  ns_tmr_reg #(
      .WIDTH      (ADDR_W),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0),
      .ASYNC_RESET(1'b0)
  ) u_addr_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (addr_en_rep),
      .d_rep   (addr_d_rep),
      .q_rep   (addr_q_rep),
      .mismatch(addr_mismatch)
  );

  always_comb begin
    cmd_mismatch = ctrl_mismatch | addr_mismatch;
  end

  // Write data is covered by the code itself and needs no replicas or reset:
  // nothing reads it before a write loads it.
  always_ff @(posedge clk) begin
    if (sel_we_g) begin
      mem_wdata <= sel_cmd_g.wdata;
    end
  end

  // The token loads every cycle too; outside an issued read it is all zero.
  always_comb begin
    token_en_rep = '1;
    token_d_rep  = {NUM_REP{sel_token_g.valid ? sel_token_g : '0}};
  end

  ns_tmr_reg #(
      .WIDTH      ($bits(token_t)),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_token_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (token_en_rep),
      .d_rep   (token_d_rep),
      .q_rep   (token_q_rep),
      .mismatch(token_mismatch)
  );

  always_comb begin
    mem_en             = cmd_q_rep[0].en;
    mem_we             = cmd_q_rep[0].we;
    mem_addr           = addr_q_rep[0];
    memp_pipe_token_m  = token_q_rep[0];
    memp_rep_tmr_err_m = cmd_mismatch | token_mismatch;
  end

endmodule
