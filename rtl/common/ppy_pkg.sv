// Shared widths, formats and unit interface structs
package ppy_pkg;

  // Block and sample framing
  localparam int SAMPLES_PER_BLOCK = 1024;
  localparam int SAMPLES_PER_WORD = 8;
  localparam int BLOCK_WORDS = SAMPLES_PER_BLOCK / SAMPLES_PER_WORD;
  localparam int BLOCK_WORD_ADDR_W = 7;
  localparam int WORD_W = 64;
  localparam int SAMPLE_CODE_W = 4;
  localparam int SAMPLE_W = 2 * SAMPLE_CODE_W;
  localparam int TIME_W = 48;
  localparam int BLOCK_INDEX_W = TIME_W - 10;
  localparam int BLOCK_CLOCKS = 10240;
  localparam int BLOCK_BUDGET_CLOCKS = 7000;

  // Correlator slot schedule
  localparam int SLOT_CLOCKS = 136;
  localparam int SLOT_DATA_CLOCKS = 128;
  localparam int MAX_CHANNELS = 64;
  localparam int CHAN_W = 6;
  localparam int NUM_TAPS = 5;
  localparam int TAP_VE = 0;
  localparam int TAP_E = 1;
  localparam int TAP_P = 2;
  localparam int TAP_L = 3;
  localparam int TAP_VL = 4;
  localparam int SPACING_W = 5;
  localparam int MAX_SPACING = 31;
  localparam int ACC_W = 32;
  localparam int TRIG_W = 6;
  localparam int TRIG_INDEX_W = 5;
  localparam int SAMPLE_LEVEL_W = 5;

  // NCOs
  localparam int PHASE_W = 32;
  localparam int CYCLE_W = 32;
  localparam int FREQ_W = 32;
  localparam int CODE_FRAC_W = 32;
  localparam int CHIP_W = 14;
  localparam int MAX_CODE_LEN = 16383;
  localparam int MASK33_W = 6;
  localparam int FRAC_TAP_W = 8;

  // Code memory
  localparam int PRIMARY_WORDS = 8192;
  localparam int PRIMARY_ADDR_W = 13;
  localparam int PRIMARY_SLOT_CHIPS = 2048;
  localparam int CODE_SLOT_W = 8;
  localparam int SECONDARY_WORDS = 1536;
  localparam int SECONDARY_ADDR_W = 11;
  localparam int SECONDARY_SLOT_BITS = 128;
  localparam int SEC_SLOT_W = 10;
  localparam int NUM_SEC_SLOTS = 768;
  localparam int SEC_LEN_W = 11;
  localparam int MAX_SEC_LEN = 1800;
  localparam int BOC_MASK_W = 33;
  localparam int CODE_LATENCY = 3;
  localparam int PRIME_LEAD_CLOCKS = 8;

  // Channel settings
  localparam int TCOH_W = 8;
  localparam int TCOH_SAMPLES_W = 23;
  localparam int MAX_TCOH_SAMPLES = 4092000;
  localparam int BW_W = 8;
  localparam int GEN_W = 16;
  localparam int TASK_W = 8;
  localparam int SHADOW_VERSION_W = 4;
  localparam int NUM_DESCRIPTORS = 8;
  localparam int DESC_W = 3;
  localparam int SPC_IN_W = 6;

  // Host
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 64;
  localparam int AXI_ID_W = 4;
  localparam int BURST_BEATS = 8;
  localparam int NUM_ARGS = 6;
  localparam int ARG_W = 32;
  localparam int CMD_ID_W = 16;
  localparam int CMD_QUEUE_DEPTH = 16;
  localparam int RECORD_FIFO_DEPTH = 64;
  localparam int RECORD_W = 512;
  localparam int PAYLOAD_W = 384;
  localparam int SEQ_W = 32;
  localparam int ACQ_TAG_W = 16;

  // Snapshot
  localparam int SNAP_SAMPLES_W = 19;
  localparam int MAX_SNAP_SAMPLES = 262144;
  localparam int SNAP_WORD_SAMPLES = 16;
  localparam int DECIMATION_W = 6;
  localparam int THRESHOLD_W = 16;

  typedef logic [CHAN_W-1:0] channel_t;
  typedef logic [TIME_W-1:0] sample_time_t;
  typedef logic [BLOCK_INDEX_W-1:0] block_index_t;
  typedef logic [GEN_W-1:0] generation_t;
  typedef logic [TASK_W-1:0] task_t;

  typedef enum logic [1:0] {
    MOD_BPSK  = 2'd0,
    MOD_BOC11 = 2'd1,
    MOD_TMBOC = 2'd2
  } modulation_e;

  typedef enum logic [7:0] {
    OP_NOP   = 8'h00,
    OP_ACQ   = 8'h01,
    OP_ABORT = 8'h02,
    OP_TRK   = 8'h03,
    OP_SYNC  = 8'h04,
    OP_RECFG = 8'h05,
    OP_STOP  = 8'h06,
    OP_LATCH = 8'h07
  } opcode_e;

  typedef enum logic [7:0] {
    REC_ACK      = 8'h01,
    REC_DUMP     = 8'h02,
    REC_UPDATE   = 8'h03,
    REC_SWAP     = 8'h04,
    REC_LATCH    = 8'h05,
    REC_OVERFLOW = 8'h06,
    REC_ACQ      = 8'h07,
    REC_SYNC     = 8'h08
  } record_type_e;

  typedef enum logic [7:0] {
    ACK_OK             = 8'h00,
    ACK_OK_REPLACED    = 8'h01,
    ACK_BAD_OPCODE     = 8'h10,
    ACK_BAD_CHANNEL    = 8'h11,
    ACK_BAD_DESCRIPTOR = 8'h12,
    ACK_BAD_CODE       = 8'h13,
    ACK_BAD_TCOH       = 8'h14,
    ACK_BAD_BANDWIDTH  = 8'h15,
    ACK_BAD_SPACING    = 8'h16,
    ACK_BAD_REF_TIME   = 8'h17,
    ACK_BAD_STATE      = 8'h18,
    ACK_NOT_WIPED      = 8'h19,
    ACK_TAG_NOT_FOUND  = 8'h1a,
    ACK_BUSY           = 8'h1b,
    ACK_SYNC_TCOH      = 8'h1c,
    ACK_BAD_RATE       = 8'h1d,
    ACK_ABORTED        = 8'h1e,
    ACK_CAPTURE_ERROR  = 8'h1f,
    ACK_UNSUPPORTED    = 8'h20,
    ACK_BAD_SEARCH     = 8'h21
  } ack_status_e;

  // Record flag bits (header beat 1, bits 63:48)
  localparam int FLAG_FIRST_OF_GEN = 0;
  localparam int FLAG_TRUNCATED = 1;
  localparam int FLAG_GAP = 2;
  localparam int FLAG_WIPED = 3;
  localparam int FLAG_FIRST_OF_TASK = 4;
  localparam int FLAG_LOOP_SKIPPED = 5;
  localparam int FLAGS_W = 16;

  // Signal descriptor, one of NUM_DESCRIPTORS host registers
  typedef struct packed {
    logic [FREQ_W-1:0]   subcarrier_word;
    logic [FREQ_W-1:0]   carrier_ratio;
    logic [FREQ_W-1:0]   if_word;
    logic [FREQ_W-1:0]   chip_rate_word;
    logic                pilot;
    modulation_e         modulation;
    logic [SPC_IN_W-1:0] samples_per_chip;
  } descriptor_t;

  // Code generation settings of one channel
  typedef struct packed {
    logic                   sec_polarity;
    logic                   sec_wipe;
    logic [SEC_LEN_W-1:0]   sec_len;
    logic [SEC_SLOT_W-1:0]  sec_slot;
    modulation_e            modulation;
    logic [CHIP_W-1:0]      code_len;
    logic [CODE_SLOT_W-1:0] code_slot;
  } code_cfg_t;

  // Loop and integration settings of one channel
  typedef struct packed {
    logic [TCOH_SAMPLES_W-1:0] tcoh_samples;
    logic [TCOH_W-1:0]         tcoh_periods;
    logic [BW_W-1:0]           dll_bw;
    logic [BW_W-1:0]           fll_bw;
    logic [BW_W-1:0]           pll_bw;
  } loop_cfg_t;

  // Settings that swap as a whole at an epoch
  typedef struct packed {
    logic [FREQ_W-1:0]    carrier_ratio;
    logic [SPACING_W-1:0] very_early_spacing;
    logic [SPACING_W-1:0] early_spacing;
    loop_cfg_t            loop;
    code_cfg_t            code;
  } chan_settings_t;

  // Channel manager to correlator, read once per slot
  typedef struct packed {
    logic                        latch_pending;
    block_index_t                latch_block;
    logic [FREQ_W-1:0]           code_rate;
    logic [FREQ_W-1:0]           carrier_freq;
    chan_settings_t              shadow;
    logic                        shadow_sec_restart;
    logic [SEC_LEN_W-1:0]        shadow_sec_advance;
    logic [SHADOW_VERSION_W-1:0] shadow_version;
    logic                        shadow_at_sec_epoch;
    logic                        shadow_pending;
    chan_settings_t              active;
    logic [MASK33_W-1:0]         init_mask_index;
    logic [CODE_FRAC_W-1:0]      init_code_frac;
    logic [CHIP_W-1:0]           init_chip;
    generation_t                 init_generation;
    block_index_t                init_block;
    logic                        init_pending;
    task_t                       task_id;
    logic                        enabled;
  } chan_slot_t;

  // Correlator to channel manager when a shadow is applied
  typedef struct packed {
    logic [SHADOW_VERSION_W-1:0] shadow_version;
    sample_time_t                epoch_time;
    generation_t                 generation;
    channel_t                    channel;
  } swap_report_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] q;
    logic signed [ACC_W-1:0] i;
  } complex_sum_t;

  // Correlator to loops, one per coherent interval
  typedef struct packed {
    complex_sum_t [NUM_TAPS-1:0] sums;
    logic [FREQ_W-1:0]           code_rate;
    logic [FREQ_W-1:0]           carrier_freq;
    logic [TCOH_SAMPLES_W-1:0]   next_tcoh_samples;
    logic [SPACING_W-1:0]        early_spacing;
    loop_cfg_t                   loop;
    logic [FREQ_W-1:0]           carrier_ratio;
    logic [CHIP_W-1:0]           code_len;
    modulation_e                 modulation;
    logic [FLAGS_W-1:0]          flags;
    sample_time_t                epoch_time;
    generation_t                 generation;
    task_t                       task_id;
    channel_t                    channel;
  } dump_t;

  // Loops to channel manager
  typedef struct packed {
    logic [FREQ_W-1:0] code_rate;
    logic [FREQ_W-1:0] carrier_freq;
    block_index_t      dump_block;
    task_t             task_id;
    channel_t          channel;
  } nco_update_t;

  // Correlator to secondary sync, prompt I at every code epoch of a syncing channel
  typedef struct packed {
    logic signed [ACC_W-1:0] prompt_i;
    sample_time_t            epoch_time;
    generation_t             generation;
    task_t                   task_id;
    channel_t                channel;
  } epoch_prompt_t;

  // Channel manager to secondary sync
  typedef struct packed {
    logic [2:0]            k_periods;
    logic [SEC_LEN_W-1:0]  sec_len;
    logic [SEC_SLOT_W-1:0] sec_slot;
    generation_t           generation;
    task_t                 task_id;
    channel_t              channel;
    logic                  cancel;
  } sync_job_t;

  // Secondary sync to channel manager
  typedef struct packed {
    logic [31:0]          second_peak;
    logic [31:0]          peak;
    logic                 polarity;
    logic [SEC_LEN_W-1:0] delay;
    task_t                task_id;
    channel_t             channel;
  } sync_result_t;

  // Host to destinations
  typedef struct packed {
    descriptor_t                    desc;
    logic [NUM_ARGS-1:0][ARG_W-1:0] args;
    opcode_e                        opcode;
    logic [CMD_ID_W-1:0]            cmd_id;
  } cmd_t;

  // Destinations to host, exactly one per command
  typedef struct packed {
    block_index_t        start_block;
    logic [15:0]         detail;
    generation_t         generation;
    channel_t            channel;
    ack_status_e         status;
    opcode_e             opcode;
    logic [CMD_ID_W-1:0] cmd_id;
  } ack_t;

  // Record as written to the ring, beat n is bits 64n+63:64n; the host fills seq
  typedef struct packed {
    logic [PAYLOAD_W-1:0] payload;
    logic [FLAGS_W-1:0]   flags;
    sample_time_t         sample_time;
    logic [SEQ_W-1:0]     seq;
    generation_t          generation;
    logic [7:0]           channel;
    record_type_e         rtype;
  } record_t;

  // Correlator to code memory, one group of eight samples a clock
  typedef struct packed {
    logic                                        sec_polarity;
    logic                                        sec_wipe;
    logic [SAMPLES_PER_WORD-1:0]                 wrap_mask;
    logic [SEC_LEN_W-1:0]                        sec_index_next;
    logic [SEC_LEN_W-1:0]                        sec_index;
    logic [SAMPLES_PER_WORD-1:0][FRAC_TAP_W-1:0] frac;
    logic [SAMPLES_PER_WORD-1:0][MASK33_W-1:0]   mask_index;
    logic [SAMPLES_PER_WORD-1:0][CHIP_W-1:0]     chip;
  } code_group_t;

  // Correlator to code memory, loads the idle streamer set before a slot
  typedef struct packed {
    logic [SEC_LEN_W-1:0] sec_index;
    logic [CHIP_W-1:0]    chip;
    code_cfg_t            cfg;
  } code_prime_t;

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

  // Host to code memory table writes
  typedef struct packed {
    logic [WORD_W-1:0]         data;
    logic [PRIMARY_ADDR_W-1:0] addr;
    logic                      secondary;
  } code_write_t;

  // Ingress to correlator
  typedef struct packed {
    logic         gap;
    logic         buffer;
    block_index_t index;
  } block_info_t;

  // Search to ingress snapshot writer
  typedef struct packed {
    logic [THRESHOLD_W-1:0]    threshold;
    logic [FREQ_W-1:0]         if_word;
    logic [DECIMATION_W-1:0]   decimation;
    logic [SNAP_SAMPLES_W-1:0] samples;
  } capture_cfg_t;

  // Host configuration seen by the units
  typedef struct packed {
    logic                   update_records;
    logic                   two_bit_samples;
    logic [BOC_MASK_W-1:0]  boc_mask;
    logic [THRESHOLD_W-1:0] snapshot_threshold;
  } host_cfg_t;

  // Sign-magnitude sample code to its level (1 - 2s)(2m + 1)
  function automatic logic signed [SAMPLE_LEVEL_W-1:0] sample_level(logic [SAMPLE_CODE_W-1:0] code);
    logic [SAMPLE_LEVEL_W-1:0] magnitude;
    magnitude = SAMPLE_LEVEL_W'({code[SAMPLE_CODE_W-2:0], 1'b1});
    return code[SAMPLE_CODE_W-1] ? -$signed(magnitude) : $signed(magnitude);
  endfunction

  // Carrier wipe-off table, round(16 cos(2 pi (i + 0.5) / 32))
  function automatic logic signed [TRIG_W-1:0] carrier_cos(logic [TRIG_INDEX_W-1:0] index);
    case (index)
      5'd0, 5'd31: return 6'sd16;
      5'd1, 5'd30: return 6'sd15;
      5'd2, 5'd29: return 6'sd14;
      5'd3, 5'd28: return 6'sd12;
      5'd4, 5'd27: return 6'sd10;
      5'd5, 5'd26: return 6'sd8;
      5'd6, 5'd25: return 6'sd5;
      5'd7, 5'd24: return 6'sd2;
      5'd8, 5'd23: return -6'sd2;
      5'd9, 5'd22: return -6'sd5;
      5'd10, 5'd21: return -6'sd8;
      5'd11, 5'd20: return -6'sd10;
      5'd12, 5'd19: return -6'sd12;
      5'd13, 5'd18: return -6'sd14;
      5'd14, 5'd17: return -6'sd15;
      default: return -6'sd16;
    endcase
  endfunction

  // sin(x) = cos(x - 8 entries) on the 32-entry circle
  function automatic logic signed [TRIG_W-1:0] carrier_sin(logic [TRIG_INDEX_W-1:0] index);
    return carrier_cos(index - 5'd8);
  endfunction

endpackage
