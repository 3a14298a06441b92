// CRC-16/CCITT-FALSE over the frame, one byte per cycle: the register
// starts at 0xFFFF in the start cycle and takes one byte when enabled.
module hk_crc16
  import hk_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              fr_crc_init_c,
    input  logic              fr_crc_en_c,
    input  byte_t             fr_all_byte_c,
    output logic  [CRC_W-1:0] crc_fr_value_q
);

  logic [CRC_W-1:0] crc_q;
  logic [CRC_W-1:0] crc_next;

  // Eight MSB-first steps of the polynomial division, unrolled.
  always_comb begin
    crc_next = crc_q ^ {fr_all_byte_c, 8'h00};
    for (int step = 0; step < BYTE_W; step++) begin
      if (crc_next[CRC_W-1]) begin
        crc_next = (crc_next << 1) ^ CRC_POLY;
      end else begin
        crc_next = crc_next << 1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CRC_INIT;
    end else if (fr_crc_init_c) begin
      crc_q <= CRC_INIT;
    end else if (fr_crc_en_c) begin
      crc_q <= crc_next;
    end
  end

  always_comb begin
    crc_fr_value_q = crc_q;
  end

endmodule
