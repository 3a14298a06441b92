// Event FIFO: pointers with a wrap bit (full versus empty) and the
// high-water mark in TMR; the oldest word is always on the head output.
module eb_fifo
  import eb_pkg::*;
  import ns_tmr_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH = 32,
    parameter  int unsigned TMR_CTRL   = 1,
    localparam int unsigned COUNT_W    = count_width(FIFO_DEPTH)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                pack_fifo_push_p,
    input  word_t               pack_fifo_word_p,
    input  logic                ring_fifo_pop_w,
    output logic                fifo_pack_full_f,
    output word_t               fifo_ring_head_f,
    output logic  [COUNT_W-1:0] fifo_ring_count_f,
    output logic  [COUNT_W-1:0] fifo_hwm,
    output logic                fifo_ring_tmr_err_q
);

  localparam int unsigned NUM_REP = num_replicas(TMR_CTRL);
  localparam int unsigned INDEX_W = $clog2(FIFO_DEPTH);
  // A pointer of COUNT_W bits counts modulo 2 * FIFO_DEPTH.
  localparam logic [COUNT_W-1:0] DEPTH_COUNT = COUNT_W'(FIFO_DEPTH);

  if (FIFO_DEPTH < MIN_FIFO_DEPTH || FIFO_DEPTH > MAX_FIFO_DEPTH ||
      (FIFO_DEPTH & (FIFO_DEPTH - 1)) != 0) begin : gen_depth_check
    $fatal(1, "eb_fifo: FIFO_DEPTH must be a power of two, 2 to 256");
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "eb_fifo: TMR_CTRL must be 0 or 1");
  end

  typedef struct packed {
    logic [COUNT_W-1:0] wr;
    logic [COUNT_W-1:0] rd;
  } fifo_ptr_t;

  fifo_ptr_t                            ptr_q;
  fifo_ptr_t                            ptr_next;
  logic                                 write;
  logic                                 read;
  logic      [COUNT_W-1:0]              count;
  logic      [COUNT_W-1:0]              hwm_q;

  logic      [NUM_REP-1:0]              ptr_en_rep;
  fifo_ptr_t [NUM_REP-1:0]              ptr_d_rep;
  /* verilator lint_off UNUSEDSIGNAL */  // one next state serves all replicas, so only voter 0 is read
  fifo_ptr_t [NUM_REP-1:0]              ptr_q_rep;
  logic      [NUM_REP-1:0][COUNT_W-1:0] hwm_q_rep;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [NUM_REP-1:0]              hwm_en_rep;
  logic      [NUM_REP-1:0][COUNT_W-1:0] hwm_d_rep;
  logic                                 ptr_mismatch;
  logic                                 hwm_mismatch;

  always_comb begin
    ptr_q = ptr_q_rep[0];
    hwm_q = hwm_q_rep[0];
  end

  // Full and empty from the pointers at the start of the cycle: a push into
  // a full FIFO waits even if a word leaves in the same cycle. The packer's
  // push depends on the full flag, so the flag has a process of its own.
  always_comb begin
    count            = ptr_q.wr - ptr_q.rd;
    fifo_pack_full_f = (count >= DEPTH_COUNT);
  end

  // The guards keep an illegal request from corrupting the pointers.
  always_comb begin
    write       = pack_fifo_push_p && !fifo_pack_full_f;
    read        = ring_fifo_pop_w && (count != '0);
    ptr_next.wr = write ? ptr_q.wr + COUNT_W'(1) : ptr_q.wr;
    ptr_next.rd = read ? ptr_q.rd + COUNT_W'(1) : ptr_q.rd;
  end

  eb_fifo_mem #(
      .WIDTH(WORD_W),
      .DEPTH(FIFO_DEPTH)
  ) u_mem (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(ptr_q.wr[INDEX_W-1:0]),
      .wr_data(pack_fifo_word_p),
      .rd_addr(ptr_q.rd[INDEX_W-1:0]),
      .rd_data(fifo_ring_head_f)
  );

  always_comb begin
    ptr_en_rep = {NUM_REP{write || read}};
    ptr_d_rep  = {NUM_REP{ptr_next}};
    hwm_en_rep = {NUM_REP{count > hwm_q}};
    hwm_d_rep  = {NUM_REP{count}};
  end

  ns_tmr_reg #(
      .WIDTH      ($bits(fifo_ptr_t)),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_ptr_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (ptr_en_rep),
      .d_rep   (ptr_d_rep),
      .q_rep   (ptr_q_rep),
      .mismatch(ptr_mismatch)
  );

  ns_tmr_reg #(
      .WIDTH      (COUNT_W),
      .TMR_CTRL   (TMR_CTRL),
      .RESET_VALUE('0)
  ) u_hwm_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .en_rep  (hwm_en_rep),
      .d_rep   (hwm_d_rep),
      .q_rep   (hwm_q_rep),
      .mismatch(hwm_mismatch)
  );

  always_comb begin
    fifo_ring_count_f   = count;
    fifo_hwm            = hwm_q;
    fifo_ring_tmr_err_q = ptr_mismatch || hwm_mismatch;
  end

endmodule
