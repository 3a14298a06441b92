// Bound checker for the memory port: at most one source asks for a memory
// access in any cycle, and each source only in its own slot.
module ns_memp_chk
  import ns_pkg::*;
#(
    parameter int unsigned DATA_W = 32,
    parameter int unsigned ADDR_W = 12
) (
    input logic                                clk,
    input logic                                rst_n,
    input slot_t                               sched_all_slot_g,
    /* verilator lint_off UNUSEDSIGNAL */  // only enables and write enables matter here
    input ns_types#(DATA_W, ADDR_W)::mem_cmd_t wrp_memp_cmd_g,
    input ns_types#(DATA_W, ADDR_W)::mem_cmd_t rdp_memp_cmd_g,
    input ns_types#(DATA_W, ADDR_W)::mem_cmd_t scrub_memp_rdcmd_g,
    input ns_types#(DATA_W, ADDR_W)::mem_cmd_t scrub_memp_wbcmd_g,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                mem_en,
    input logic                                mem_we
);

  logic wr_ask_g;
  logic rd_ask_g;
  logic scrub_ask_g;
  logic wb_ask_g;

  always_comb begin
    wr_ask_g    = wrp_memp_cmd_g.en;
    rd_ask_g    = rdp_memp_cmd_g.en;
    scrub_ask_g = scrub_memp_rdcmd_g.en;
    wb_ask_g    = scrub_memp_wbcmd_g.en;
  end

  // Every property ignores time 0: with random initial values the simulator
  // can see a clock edge there before any reset has reached the flops.
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $onehot0(
      {wr_ask_g, rd_ask_g, scrub_ask_g, wb_ask_g}
  ))
  else $error("ns_memp_chk: more than one source asks for the memory in one cycle");

  a_write_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_ask_g |-> sched_all_slot_g.write)
  else $error("ns_memp_chk: write command enabled outside the write slot");

  a_read_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rd_ask_g |-> sched_all_slot_g.read)
  else $error("ns_memp_chk: client read command enabled outside the read slot");

  a_scrub_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) scrub_ask_g |-> sched_all_slot_g.scrub)
  else $error("ns_memp_chk: scrub read command enabled outside the scrub slot");

  a_writeback_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) wb_ask_g |-> sched_all_slot_g.writeback)
  else $error("ns_memp_chk: write-back command enabled outside the write-back slot");

  a_write_is_write :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_ask_g |-> wrp_memp_cmd_g.we)
  else $error("ns_memp_chk: client write command without write enable");

  a_read_is_read :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rd_ask_g |-> !rdp_memp_cmd_g.we)
  else $error("ns_memp_chk: client read command with write enable");

  a_scrub_is_read :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) scrub_ask_g |-> !scrub_memp_rdcmd_g.we)
  else $error("ns_memp_chk: scrub read command with write enable");

  a_writeback_is_write :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) wb_ask_g |-> scrub_memp_wbcmd_g.we)
  else $error("ns_memp_chk: write-back command without write enable");

  a_we_with_en :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mem_we |-> mem_en)
  else $error("ns_memp_chk: mem_we high without mem_en");

endmodule

bind ns_mem_port ns_memp_chk #(
    .DATA_W(DATA_W),
    .ADDR_W(ADDR_W)
) u_ns_memp_chk (.*);
