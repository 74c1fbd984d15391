// Types shared by the ingress modules
package ppy_ingress_pkg;

  import ppy_pkg::*;

  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_ADDR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_PTR_W = FIFO_ADDR_W + 1;
  localparam int SAMPLE_INDEX_W = $clog2(SAMPLES_PER_BLOCK);
  localparam int WIPED_W = 12;
  localparam int SNAP_SUM_W = WIPED_W + DECIMATION_W;

  // One complex sample as the front end delivered it, with its gap mark
  typedef struct packed {
    logic                     gap;
    logic [SAMPLE_CODE_W-1:0] q;
    logic [SAMPLE_CODE_W-1:0] i;
  } fe_sample_t;

  // Sample in 4-bit sign-magnitude codes, the block buffer byte layout
  typedef struct packed {
    logic [SAMPLE_CODE_W-1:0] q;
    logic [SAMPLE_CODE_W-1:0] i;
  } sample_code_t;

  // Core-side sample stream seen by the snapshot writer
  typedef struct packed {
    sample_time_t time_stamp;
    logic         block_start;
    logic         gap;
    sample_code_t code;
  } sample_tap_t;

endpackage
