// Search widths, the decoded ACQ and the handoff to the channel manager
package ppy_search_pkg;
  import ppy_pkg::*;

  localparam int QUEUE_DEPTH = 4;
  localparam int TABLE_DEPTH = 4;
  localparam int NUM_PEAKS = 4;
  localparam int MAX_FOLD = 4;
  localparam int NUM_STREAMS = 4;
  localparam int NUM_OFFSETS = 4;
  localparam int OFFSET_W = 4;
  localparam int CODE_REFINE_W = 3;
  localparam int MUL_PRODUCT_W = 66;
  localparam int NUM_SEGMENTS = 16;
  localparam int SEGMENT_W = 4;
  localparam int ACK_FIFO_DEPTH = 8;

  localparam int SNAP_LEVEL_W = 3;
  localparam int WIPED_W = 8;
  localparam int REPLICA_W = 4;
  localparam int COHERENT_W = 28;
  localparam int POWER_IN_W = 16;
  localparam int NONCOHERENT_W = 32;
  localparam int NOISE_W = 40;
  localparam int CELL_COUNT_W = 24;
  localparam int PASS_COUNT_W = 18;
  localparam int CYCLE_COUNT_W = 36;
  localparam int PHASE_SAMPLES_W = 16;
  localparam int BIN_W = 8;
  localparam int RATE_W = 34;
  localparam int COHERENT_SAMPLES_W = 24;
  localparam int SNAP_ADDR_W = 14;
  localparam int SNAP_WORDS = 16384;
  localparam int SHIFT_W = 4;
  localparam int POWER_DROP = 7;
  localparam int VALUE_MANTISSA_W = 11;
  localparam int VALUE_EXPONENT_W = 5;

  // ACQ argument fields
  typedef struct packed {
    logic [CMD_ID_W-1:0]    cmd_id;
    logic [ACQ_TAG_W-1:0]   tag;
    descriptor_t            desc;
    logic [DESC_W-1:0]      desc_index;
    logic [CODE_SLOT_W-1:0] code_slot;
    logic [1:0]             spc_log;
    logic [1:0]             fold_log;
    logic [CHIP_W-1:0]      code_len;
    logic [7:0]             nnc;
    logic [7:0]             tcoh;
    logic [FREQ_W-1:0]      first_doppler;
    logic [FREQ_W-1:0]      step_doppler;
    logic [BIN_W-1:0]       bin_count;
    logic                   sideband;
    logic                   reuse;
    logic                   window;
    logic [CHIP_W-1:0]      window_start;
    logic [CHIP_W-1:0]      window_length;
  } acq_fields_t;

  // A checked ACQ with the values derived from it
  typedef struct packed {
    acq_fields_t                   fields;
    logic [DECIMATION_W-1:0]       decimation;
    logic [COHERENT_SAMPLES_W-1:0] coherent_samples;
    logic [SNAP_SAMPLES_W-1:0]     snap_samples;
    logic [PHASE_SAMPLES_W-1:0]    folded_phases;
    logic [PHASE_SAMPLES_W-1:0]    first_phase;
    logic [PHASE_SAMPLES_W-1:0]    searched_phases;
    logic [SHIFT_W-1:0]            power_shift;
  } acq_job_t;

  // One held peak. Its lane index is the folded phase, plus the folded phase
  // count when wrapped is set.
  typedef struct packed {
    logic                       valid;
    logic [BIN_W-1:0]           bin;
    logic [PHASE_SAMPLES_W-1:0] phase;
    logic                       wrapped;
    logic [NONCOHERENT_W-1:0]   value;
    logic [CHIP_W-1:0]          chip;
    logic [CODE_FRAC_W-1:0]     frac;
  } peak_t;

  // Lane array split, segments per replica chain and per replica stream as log2
  typedef struct packed {
    logic [2:0] chain_log;
    logic [2:0] stream_log;
  } lane_split_t;

  // Main-pass stream start, half a lane past the chip edge. A lane then
  // samples the code at the centre of each snapshot sample, so a code rate a
  // little off nominal cannot move the chip it picks by a whole lane.
  function automatic logic [CODE_FRAC_W-1:0] main_start_frac(logic [1:0] spc_log);
    return CODE_FRAC_W'(33'h0_8000_0000 >> spc_log);
  endfunction

  // Chip moved on by 0, 1 or 2 modulo len. Both sums and their wraps are
  // formed side by side, so the step is one short add and a select. A carry
  // of 3 cannot occur, because the ACQ rate check keeps every rate below 2^33.
  function automatic logic [CHIP_W-1:0] step_chip(logic [CHIP_W-1:0] chip, logic [1:0] increment,
                                                  logic [CHIP_W-1:0] len);
    logic [  CHIP_W:0] plus_one;
    logic [  CHIP_W:0] plus_two;
    logic [CHIP_W+1:0] over_two;
    plus_one = {1'b0, chip} + 1'b1;
    plus_two = {1'b0, chip} + (CHIP_W + 1)'(2);
    over_two = {1'b0, plus_two} - {2'b0, len};
    case (increment)
      2'd0: return chip;
      2'd1: return (plus_one == {1'b0, len}) ? '0 : CHIP_W'(plus_one);
      default: begin
        if (len == CHIP_W'(1)) return '0;
        return over_two[CHIP_W+1] ? CHIP_W'(plus_two) : CHIP_W'(over_two);
      end
    endcase
  endfunction

endpackage
