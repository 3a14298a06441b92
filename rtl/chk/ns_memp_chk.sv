// Bound checker for the memory port: at most one source asks for a memory
// access in any cycle, each source only in its own slot (the initialization
// writes in the write-back slot), and the pins and the stage-M token carry
// exactly what was asked one cycle earlier, the address and token zero when
// nothing was. The address register has no reset: it holds when rst_n falls
// and is zero from the first edge in reset.
module ns_memp_chk
  import ns_pkg::*;
#(
    parameter int unsigned DATA_W = 32,
    parameter int unsigned ADDR_W = 12
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input slot_t                                                        sched_all_slot_g,
    input ns_types#(DATA_W, ADDR_W)::mem_cmd_t                          wrp_memp_cmd_g,
    input ns_types#(DATA_W, ADDR_W)::mem_cmd_t                          rdp_memp_cmd_g,
    input ns_types#(DATA_W, ADDR_W)::mem_cmd_t                          scrub_memp_rdcmd_g,
    input ns_types#(DATA_W, ADDR_W)::mem_cmd_t                          scrub_memp_wbcmd_g,
    input ns_types#(DATA_W, ADDR_W)::mem_cmd_t                          scrub_memp_initcmd_g,
    input ns_types#(DATA_W, ADDR_W)::token_t                            rdp_memp_token_g,
    input ns_types#(DATA_W, ADDR_W)::token_t                            scrub_memp_token_g,
    input logic                                                         mem_en,
    input logic                                                         mem_we,
    input logic                                [            ADDR_W-1:0] mem_addr,
    input logic                                [code_width(DATA_W)-1:0] mem_wdata,
    input ns_types#(DATA_W, ADDR_W)::token_t                            memp_pipe_token_m,
    // Replica disagreement of the command, address and token registers, for the
    // cover points.
    input logic                                                         cmd_mismatch,
    input logic                                                         addr_mismatch,
    input logic                                                         token_mismatch
);

  typedef ns_types#(DATA_W, ADDR_W)::mem_cmd_t mem_cmd_t;
  typedef ns_types#(DATA_W, ADDR_W)::token_t token_t;

  logic wr_ask_g;
  logic rd_ask_g;
  logic scrub_ask_g;
  logic wb_ask_g;
  logic init_ask_g;

  mem_cmd_t asked_g;
  mem_cmd_t asked_m;
  token_t token_asked_g;
  token_t token_asked_m;
  logic [ADDR_W-1:0] asked_addr_m;

  always_comb begin
    wr_ask_g    = wrp_memp_cmd_g.en;
    rd_ask_g    = rdp_memp_cmd_g.en;
    scrub_ask_g = scrub_memp_rdcmd_g.en;
    wb_ask_g    = scrub_memp_wbcmd_g.en;
    init_ask_g  = scrub_memp_initcmd_g.en;
  end

  // What the sources asked for, worked out from their own enables and token
  // valid bits rather than from the slot strobe the design selects with.
  always_comb begin
    asked_g = '0;
    if (wr_ask_g) begin
      asked_g = wrp_memp_cmd_g;
    end
    if (rd_ask_g) begin
      asked_g = rdp_memp_cmd_g;
    end
    if (scrub_ask_g) begin
      asked_g = scrub_memp_rdcmd_g;
    end
    if (wb_ask_g) begin
      asked_g = scrub_memp_wbcmd_g;
    end
    if (init_ask_g) begin
      asked_g = scrub_memp_initcmd_g;
    end
    token_asked_g = '0;
    if (rdp_memp_token_g.valid) begin
      token_asked_g = rdp_memp_token_g;
    end
    if (scrub_memp_token_g.valid) begin
      token_asked_g = scrub_memp_token_g;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_m       <= '0;
      token_asked_m <= '0;
    end else begin
      asked_m       <= asked_g;
      token_asked_m <= token_asked_g;
    end
  end

  // The address asked for, a cycle later and without reset: what the address
  // register holds when rst_n falls.
  always_ff @(posedge clk) begin
    asked_addr_m <= asked_g.addr;
  end

  // Every property ignores time 0: with random initial values the simulator
  // can see a clock edge there before any reset has reached the flops.
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) $onehot0(
      {wr_ask_g, rd_ask_g, scrub_ask_g, wb_ask_g, init_ask_g}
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

  a_init_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) init_ask_g |-> sched_all_slot_g.writeback)
  else $error("ns_memp_chk: initialization write enabled outside the write-back slot");

  a_init_is_write :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) init_ask_g |-> scrub_memp_initcmd_g.we)
  else $error("ns_memp_chk: initialization command without write enable");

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

  a_pins_en :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mem_en == asked_m.en)
  else $error("ns_memp_chk: mem_en differs from the command asked for in the cycle before");

  a_pins_we :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      mem_we == (asked_m.en && asked_m.we))
  else $error("ns_memp_chk: mem_we differs from the command asked for in the cycle before");

  a_pins_addr :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !mem_en || (mem_addr == asked_m.addr))
  else $error("ns_memp_chk: mem_addr differs from the address asked for in the cycle before");

  a_pins_wdata :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !mem_we || (mem_wdata == asked_m.wdata))
  else $error("ns_memp_chk: mem_wdata differs from the codeword asked for in the cycle before");

  a_token_m :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !(memp_pipe_token_m.valid || token_asked_m.valid) || (memp_pipe_token_m == token_asked_m))
  else $error("ns_memp_chk: stage-M token differs from the token issued in the cycle before");

  // Nothing asked: the address and the stage-M token are all zero, whatever a
  // source without a request drives (a client's address lines, the sweep
  // pointer with scrub_en low, an address at or above DEPTH).
  a_addr_zero_idle :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !asked_m.en |-> mem_addr == '0)
  else $error("ns_memp_chk: mem_addr nonzero in a cycle after nothing was asked");

  a_token_zero_idle :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !token_asked_m.valid |-> memp_pipe_token_m == '0)
  else $error("ns_memp_chk: stage-M token not all zero in a cycle after no read was issued");

  // Reset: when rst_n falls the address keeps what the edge before loaded
  // until the next edge (sampled there, it is still that value); every edge
  // in reset loads zero, since nothing is asked then. The sequence form reads
  // rst_n high at a real edge, so neither value is a start-up one.
  a_addr_held_at_reset :
  assert property (@(posedge clk) disable iff ($time == 0) rst_n ##1 !rst_n |-> mem_addr == asked_addr_m)
  else $error("ns_memp_chk: mem_addr did not hold from the assertion of rst_n to the next edge");

  a_addr_zero_in_reset :
  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |=> mem_addr == '0)
  else $error("ns_memp_chk: mem_addr nonzero after an edge in reset");

  a_we_with_en :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) mem_we |-> mem_en)
  else $error("ns_memp_chk: mem_we high without mem_en");

  // Cover points: every slot kind used for a memory access, each kind of slot
  // that issues nothing while its source drives a nonzero address, a read at
  // or above DEPTH (a token without an access), reset asserted with each kind
  // of write on the pins and its address held to the next edge, and an upset
  // in each protected register of the memory port.
  c_write_slot_used :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) wr_ask_g);

  c_read_slot_used :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) rd_ask_g);

  c_scrub_slot_used :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) scrub_ask_g);

  c_writeback_slot_used :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) wb_ask_g);

  c_idle_write_addr :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      sched_all_slot_g.write && !wr_ask_g && (wrp_memp_cmd_g.addr != '0));

  c_idle_read_addr :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      sched_all_slot_g.read && !rdp_memp_token_g.valid && (rdp_memp_cmd_g.addr != '0));

  c_idle_scrub_addr :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      sched_all_slot_g.scrub && !scrub_ask_g && (scrub_memp_rdcmd_g.addr != '0));

  c_read_token_no_access :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      rdp_memp_token_g.valid && rdp_memp_token_g.addr_err);

  c_reset_cuts_client_write :
  cover property (@(posedge clk) disable iff ($time == 0)
      rst_n && wr_ask_g ##1 !rst_n && (mem_addr != '0));

  c_reset_cuts_writeback :
  cover property (@(posedge clk) disable iff ($time == 0)
      rst_n && wb_ask_g ##1 !rst_n && (mem_addr != '0));

  c_reset_cuts_init_write :
  cover property (@(posedge clk) disable iff ($time == 0)
      rst_n && init_ask_g ##1 !rst_n && (mem_addr != '0));

  c_upset_mem_addr :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) addr_mismatch);

  c_upset_mem_cmd :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) cmd_mismatch);

  c_upset_token_m :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) token_mismatch);

endmodule

bind ns_mem_port ns_memp_chk #(
    .DATA_W(DATA_W),
    .ADDR_W(ADDR_W)
) u_ns_memp_chk (.*);
