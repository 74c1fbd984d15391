// Serial power unit and noncoherent sum banks
//
// One captured lane a clock is scaled, squared and added to the lane's
// noncoherent sum. Each pass in flight owns one bank, a 1R1W RAM of
// NUM_LANES sums, so the peak scanner can read the finished bank of the
// previous pass while this unit fills the other one.
module ppy_search_power
  import ppy_pkg::*;
  import ppy_search_pkg::*;
#(
    parameter  int NUM_LANES = 512,
    localparam int LANE_W    = $clog2(NUM_LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [SHIFT_W-1:0] power_shift,

    input logic                         unload_valid,
    input logic        [    LANE_W-1:0] unload_lane,
    input logic                         unload_bank,
    input logic                         unload_first_interval,
    input logic                         unload_last_interval,
    input logic signed [COHERENT_W-1:0] unload_i,
    input logic signed [COHERENT_W-1:0] unload_q,

    // A bank is complete after the last lane of a pass's last interval
    output logic bank_done,
    output logic bank_done_index,

    // Finished sums of a pass's last interval, in lane order
    output logic                     final_valid,
    output logic [       LANE_W-1:0] final_lane,
    output logic [NONCOHERENT_W-1:0] final_sum,

    // Scanner read port
    input  logic                     scan_read,
    input  logic                     scan_bank,
    input  logic [       LANE_W-1:0] scan_lane,
    output logic [NONCOHERENT_W-1:0] scan_data
);

  localparam int BANKS = 2;
  localparam int SQUARE_W = 2 * POWER_IN_W;

  typedef struct packed {
    logic              valid;
    logic [LANE_W-1:0] lane;
    logic              bank;
    logic              first;
    logic              last;
  } power_tag_t;

  typedef struct packed {
    logic              valid;
    logic [LANE_W-1:0] lane;
    logic              bank;
    logic              last;
  } write_tag_t;

  power_tag_t tag1_q;
  power_tag_t tag2_q;
  write_tag_t tag3_q;
  logic signed [POWER_IN_W-1:0] scaled_i_q;
  logic signed [POWER_IN_W-1:0] scaled_q_q;
  logic [SQUARE_W-1:0] square_i_q;
  logic [SQUARE_W-1:0] square_q_q;
  logic [NONCOHERENT_W-1:0] power_q;
  logic [NONCOHERENT_W-1:0] old_sum_q;
  logic [NONCOHERENT_W-1:0] old_sum_2q;
  logic [NONCOHERENT_W:0] new_sum;

  logic [BANKS-1:0] bank_write;
  logic [BANKS-1:0] bank_read;
  logic [LANE_W-1:0] bank_read_lane[BANKS];
  logic [NONCOHERENT_W-1:0] bank_data[BANKS];
  logic power_read_bank_q;
  logic scan_bank_q;

  function automatic logic signed [POWER_IN_W-1:0] saturate(logic signed [COHERENT_W-1:0] value);
    if (value > COHERENT_W'(32767)) return 16'sd32767;
    if (value < -COHERENT_W'(32768)) return -16'sd32768;
    return POWER_IN_W'(value);
  endfunction

  // Stage 1, scale and read the old sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag1_q <= '0;
      tag2_q <= '0;
      tag3_q <= '0;
    end else begin
      tag1_q <= '{
          valid: unload_valid && !flush,
          lane: unload_lane,
          bank: unload_bank,
          first: unload_first_interval,
          last: unload_last_interval
      };
      tag2_q <= flush ? '0 : tag1_q;
      tag3_q <= '{
          valid: tag2_q.valid && !flush,
          lane: tag2_q.lane,
          bank: tag2_q.bank,
          last: tag2_q.last
      };
    end
  end

  always_ff @(posedge clk) begin
    scaled_i_q <= saturate(unload_i >>> power_shift);
    scaled_q_q <= saturate(unload_q >>> power_shift);
  end

  // Stage 2, squares
  logic signed [SQUARE_W-1:0] wide_i;
  logic signed [SQUARE_W-1:0] wide_q;
  assign wide_i = SQUARE_W'(scaled_i_q);
  assign wide_q = SQUARE_W'(scaled_q_q);

  always_ff @(posedge clk) begin
    square_i_q <= wide_i * wide_i;
    square_q_q <= wide_q * wide_q;
    old_sum_q  <= bank_data[power_read_bank_q];
  end

  // Stage 3, power
  always_ff @(posedge clk) begin
    power_q <= NONCOHERENT_W'(({1'b0, square_i_q} + {1'b0, square_q_q}) >> POWER_DROP);
    old_sum_2q <= tag2_q.first ? '0 : old_sum_q;
  end

  // Stage 4, saturating add and write back
  assign new_sum = {1'b0, old_sum_2q} + {1'b0, power_q};

  logic [NONCOHERENT_W-1:0] write_data;
  assign write_data = new_sum[NONCOHERENT_W] ? '1 : new_sum[NONCOHERENT_W-1:0];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_write[bank] = tag3_q.valid && (tag3_q.bank == 1'(bank));
    assign bank_read[bank] = (unload_valid && !unload_first_interval && unload_bank == 1'(bank)) ||
        (scan_read && scan_bank == 1'(bank));
    assign bank_read_lane[bank] = (unload_valid && unload_bank == 1'(bank)) ? unload_lane : scan_lane;

    // A bank goes into a macro even at small lane counts, because its flops
    // and read multiplexer cost more cells than the macro
    ppy_ram_1r1w #(
        .DEPTH       (NUM_LANES),
        .WIDTH       (NONCOHERENT_W),
        .SMALL_MACROS(1'b1)
    ) u_sums (
        .clk       (clk),
        .write_en  (bank_write[bank]),
        .write_addr(tag3_q.lane),
        .write_data(write_data),
        .read_en   (bank_read[bank]),
        .read_addr (bank_read_lane[bank]),
        .read_data (bank_data[bank])
    );
  end

  always_ff @(posedge clk) begin
    power_read_bank_q <= unload_bank;
    scan_bank_q <= scan_bank;
  end

  assign scan_data = bank_data[scan_bank_q];
  assign bank_done = tag3_q.valid && tag3_q.last && (tag3_q.lane == LANE_W'(NUM_LANES - 1));
  assign bank_done_index = tag3_q.bank;
  assign final_valid = tag3_q.valid && tag3_q.last;
  assign final_lane = tag3_q.lane;
  assign final_sum = write_data;

endmodule
