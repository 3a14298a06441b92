// Pin multiplexer of the two banks: each bank's read port goes to the
// accumulation read of that bank or else the readout read, its write port to
// the clear after reset, else the accumulation write, else the readout's
// clear write. Address and data pins are zero while their enable is low.
module sh_mem_port
  import sh_pkg::*;
#(
    parameter  int unsigned NUM_BINS    = 1024,
    parameter  int unsigned BIN_COUNT_W = 24,
    localparam int unsigned BIN_W       = bin_width(NUM_BINS),
    localparam int unsigned CODE_W      = BIN_COUNT_W + ns_pkg::check_width(BIN_COUNT_W)
) (
    input  sh_types#(NUM_BINS, BIN_COUNT_W)::rd_cmd_t                 acc_mem_rd_m,
    input  sh_types#(NUM_BINS, BIN_COUNT_W)::rd_cmd_t                 ro_mem_rd_r,
    input  sh_types#(NUM_BINS, BIN_COUNT_W)::wr_cmd_t                 acc_mem_wr_w,
    /* verilator lint_off UNUSEDSIGNAL */  // the readout's clear write always carries the zero codeword
    input  sh_types#(NUM_BINS, BIN_COUNT_W)::wr_cmd_t                 ro_mem_wr_x,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sh_types#(NUM_BINS, BIN_COUNT_W)::clear_cmd_t              ctrl_mem_clear_q,
    output logic                                                      mem0_rd_en,
    output logic                                         [ BIN_W-1:0] mem0_rd_addr,
    output logic                                                      mem0_wr_en,
    output logic                                         [ BIN_W-1:0] mem0_wr_addr,
    output logic                                         [CODE_W-1:0] mem0_wr_data,
    output logic                                                      mem1_rd_en,
    output logic                                         [ BIN_W-1:0] mem1_rd_addr,
    output logic                                                      mem1_wr_en,
    output logic                                         [ BIN_W-1:0] mem1_wr_addr,
    output logic                                         [CODE_W-1:0] mem1_wr_data
);

  localparam int unsigned NUM_BANKS = 2;

  logic [NUM_BANKS-1:0]             rd_en;
  logic [NUM_BANKS-1:0][ BIN_W-1:0] rd_addr;
  logic [NUM_BANKS-1:0]             wr_en;
  logic [NUM_BANKS-1:0][ BIN_W-1:0] wr_addr;
  logic [NUM_BANKS-1:0][CODE_W-1:0] wr_data;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    logic acc_rd_here;
    logic ro_rd_here;
    logic acc_wr_here;
    logic ro_wr_here;

    always_comb begin
      acc_rd_here = acc_mem_rd_m.en && (acc_mem_rd_m.bank == 1'(bank));
      ro_rd_here  = ro_mem_rd_r.en && (ro_mem_rd_r.bank == 1'(bank));
      acc_wr_here = acc_mem_wr_w.en && (acc_mem_wr_w.bank == 1'(bank));
      ro_wr_here  = ro_mem_wr_x.en && (ro_mem_wr_x.bank == 1'(bank));
    end

    // Two sources meet on a port only when an illegal bank-control state
    // restarts the clear with tokens still in flight; the clear wins.
    always_comb begin
      rd_en[bank]   = acc_rd_here || ro_rd_here;
      rd_addr[bank] = '0;
      if (acc_rd_here) begin
        rd_addr[bank] = acc_mem_rd_m.addr;
      end else if (ro_rd_here) begin
        rd_addr[bank] = ro_mem_rd_r.addr;
      end
    end

    always_comb begin
      wr_en[bank]   = ctrl_mem_clear_q.en || acc_wr_here || ro_wr_here;
      wr_addr[bank] = '0;
      wr_data[bank] = '0;
      if (ctrl_mem_clear_q.en) begin
        wr_addr[bank] = ctrl_mem_clear_q.addr;
      end else if (acc_wr_here) begin
        wr_addr[bank] = acc_mem_wr_w.addr;
        wr_data[bank] = acc_mem_wr_w.codeword;
      end else if (ro_wr_here) begin
        wr_addr[bank] = ro_mem_wr_x.addr;
      end
    end
  end

  always_comb begin
    mem0_rd_en   = rd_en[0];
    mem0_rd_addr = rd_addr[0];
    mem0_wr_en   = wr_en[0];
    mem0_wr_addr = wr_addr[0];
    mem0_wr_data = wr_data[0];
    mem1_rd_en   = rd_en[1];
    mem1_rd_addr = rd_addr[1];
    mem1_wr_en   = wr_en[1];
    mem1_wr_addr = wr_addr[1];
    mem1_wr_data = wr_data[1];
  end

endmodule
