// Bin mapping: an accepted event's value to its bin, (value - bin_offset) >>
// bin_shift, with underflow below the offset and overflow at or above
// NUM_BINS; registered as the token of stage M with the accumulating bank.
module sh_bin_map
  import sh_pkg::*;
#(
    parameter  int unsigned VALUE_W     = 16,
    parameter  int unsigned NUM_BINS    = 1024,
    parameter  int unsigned BIN_COUNT_W = 24,
    localparam int unsigned SHIFT_W     = shift_width(VALUE_W)
) (
    input  logic                                                   clk,
    /* verilator lint_off SYNCASYNCNET */  // bound checkers sample rst_n to disable assertions
    input  logic                                                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                   in_valid,
    input  logic                                     [VALUE_W-1:0] in_value,
    input  logic                                     [VALUE_W-1:0] bin_offset,
    input  logic                                     [SHIFT_W-1:0] bin_shift,
    input  logic                                                   ctrl_map_ready_q,
    input  logic                                                   ctrl_all_bank_q,
    output sh_types#(NUM_BINS, BIN_COUNT_W)::token_t               map_all_token_m
);

  typedef sh_types#(NUM_BINS, BIN_COUNT_W)::token_t token_t;

  localparam int unsigned BIN_W = bin_width(NUM_BINS);
  // The scaled value is compared one bit wider than either operand so that
  // NUM_BINS = 2**VALUE_W or more needs no special case.
  localparam int unsigned CMP_W = ((VALUE_W > BIN_W) ? VALUE_W : BIN_W) + 1;
  localparam logic [CMP_W-1:0] NUM_BINS_WIDE = CMP_W'(NUM_BINS);

  if (VALUE_W < MIN_VALUE_W || VALUE_W > MAX_VALUE_W) begin : gen_value_w_check
    $fatal(1, "sh_bin_map: VALUE_W must be %0d to %0d", MIN_VALUE_W, MAX_VALUE_W);
  end
  if (NUM_BINS < MIN_NUM_BINS || NUM_BINS > MAX_NUM_BINS) begin : gen_num_bins_check
    $fatal(1, "sh_bin_map: NUM_BINS must be %0d to %0d", MIN_NUM_BINS, MAX_NUM_BINS);
  end

  logic                    accepted;
  logic      [VALUE_W-1:0] difference;
  logic      [VALUE_W-1:0] scaled;
  logic      [  CMP_W-1:0] scaled_wide;
  bin_kind_e               kind_next;
  logic                    valid_m;
  logic                    bank_m;
  bin_kind_e               kind_m;
  logic      [  BIN_W-1:0] bin_m;

  always_comb begin
    accepted    = in_valid && ctrl_map_ready_q;
    difference  = in_value - bin_offset;
    // A shift of VALUE_W or more (possible when VALUE_W is not a power of
    // two) shifts every bit out, as the specification's logical shift does.
    scaled      = difference >> bin_shift;
    scaled_wide = CMP_W'(scaled);
  end

  always_comb begin
    if (in_value < bin_offset) begin
      kind_next = KIND_UNDERFLOW;
    end else if (scaled_wide >= NUM_BINS_WIDE) begin
      kind_next = KIND_OVERFLOW;
    end else begin
      kind_next = KIND_IN_RANGE;
    end
  end

  // Only the valid bit is reset; the fields are loaded with every accepted
  // event and read only with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m <= 1'b0;
    end else begin
      valid_m <= accepted;
    end
  end

  always_ff @(posedge clk) begin
    if (accepted) begin
      bank_m <= ctrl_all_bank_q;
      kind_m <= kind_next;
      bin_m  <= scaled_wide[BIN_W-1:0];
    end
  end

  always_comb begin
    map_all_token_m.valid = valid_m;
    map_all_token_m.bank  = bank_m;
    map_all_token_m.kind  = kind_m;
    map_all_token_m.bin   = bin_m;
  end

endmodule
