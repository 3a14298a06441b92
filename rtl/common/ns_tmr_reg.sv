// Triplicated register with one majority voter per replica, voter refresh and a
// disagreement flag. With TMR_CTRL = 0 it is a single plain register; with
// ASYNC_RESET = 0 its replicas have no reset (an SRAM address that must hold).
module ns_tmr_reg
  import ns_tmr_pkg::*;
#(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned TMR_CTRL = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    parameter bit ASYNC_RESET = 1'b1,
    localparam int unsigned NUM_REP = num_replicas(TMR_CTRL)
) (
    input  logic                          clk,
    /* verilator lint_off UNUSEDSIGNAL */  // not read when ASYNC_RESET is 0
    input  logic                          rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [NUM_REP-1:0]            en_rep,
    input  logic [NUM_REP-1:0][WIDTH-1:0] d_rep,
    output logic [NUM_REP-1:0][WIDTH-1:0] q_rep,
    output logic                          mismatch
);

  if (WIDTH < 1) begin : gen_width_check
    $fatal(1, "ns_tmr_reg: WIDTH must be at least 1");
  end
  if (TMR_CTRL > 1) begin : gen_tmr_check
    $fatal(1, "ns_tmr_reg: TMR_CTRL must be 0 or 1");
  end

  // Kept, like each replica's process below, so that synthesis cannot fold
  // the replicas into one register. Writable from the simulator so that
  // tests can upset a single replica.
  (* keep *) logic [NUM_REP-1:0][WIDTH-1:0] replica_q  /* verilator public_flat_rw */;

  // Each replica reloads from its own voter when not enabled, so an upset
  // is healed in the next cycle and upsets in different cycles never add up.
  // Without a reset the replicas keep their value at the assertion of rst_n
  // and until the next edge; RESET_VALUE is then unused.
  for (genvar i = 0; i < NUM_REP; i++) begin : gen_replica
    if (ASYNC_RESET) begin : gen_reset
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          replica_q[i] <= RESET_VALUE;
        end else if (en_rep[i]) begin
          replica_q[i] <= d_rep[i];
        end else begin
          replica_q[i] <= q_rep[i];
        end
      end
    end else begin : gen_no_reset
      (* keep *)
      always_ff @(posedge clk) begin
        if (en_rep[i]) begin
          replica_q[i] <= d_rep[i];
        end else begin
          replica_q[i] <= q_rep[i];
        end
      end
    end
  end

  if (NUM_REP == 3) begin : gen_tmr
    for (genvar i = 0; i < NUM_REP; i++) begin : gen_voter
      (* keep *) ns_majority #(
          .WIDTH(WIDTH)
      ) u_voter (
          .replica_a(replica_q[0]),
          .replica_b(replica_q[1]),
          .replica_c(replica_q[2]),
          .voted    (q_rep[i])
      );
    end

    always_comb begin
      mismatch = (replica_q[0] != replica_q[1]) || (replica_q[1] != replica_q[2]);
    end
  end else begin : gen_single
    always_comb begin
      q_rep    = replica_q;
      mismatch = 1'b0;
    end
  end

endmodule
