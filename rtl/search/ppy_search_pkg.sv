// Search widths, the decoded ACQ and the handoff to the channel manager
package ppy_search_pkg;
  import ppy_pkg::*;

  localparam int QUEUE_DEPTH = 4;
  localparam int TABLE_DEPTH = 4;
  localparam int NUM_PEAKS = 4;
  localparam int MAX_FOLD = 4;
  localparam int NUM_SEGMENTS = 16;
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

  // What TRK takes from an ACQ result
  typedef struct packed {
    sample_time_t           ref_time;
    logic [CODE_SLOT_W-1:0] code_slot;
    logic [CHIP_W-1:0]      code_len;
    logic [DESC_W-1:0]      desc_index;
    logic [CHIP_W-1:0]      chip;
    logic [CODE_FRAC_W-1:0] frac;
    logic [FREQ_W-1:0]      doppler;
  } acq_handoff_t;

  // One held peak
  typedef struct packed {
    logic                       valid;
    logic [BIN_W-1:0]           bin;
    logic [PHASE_SAMPLES_W-1:0] phase;
    logic [NONCOHERENT_W-1:0]   value;
    logic [CHIP_W-1:0]          chip;
    logic [CODE_FRAC_W-1:0]     frac;
  } peak_t;

endpackage
