// Channel manager internal types
package ppy_chan_mgr_pkg;

  import ppy_pkg::*;

  typedef enum logic [1:0] {
    CHAN_IDLE     = 2'd0,
    CHAN_TRACKING = 2'd1,
    CHAN_SYNCING  = 2'd2
  } chan_state_e;

  // A secondary code longer than one pool region needs the sync unit's spare regions
  localparam int SYNC_REGION_ENTRIES = 128;

  // Secondary sync progress of one channel
  typedef enum logic [2:0] {
    SYNC_NONE    = 3'd0,
    SYNC_RESTART = 3'd1,
    SYNC_JOB     = 3'd2,
    SYNC_RUN     = 3'd3,
    SYNC_RESULT  = 3'd4,
    SYNC_WIPE    = 3'd5
  } sync_phase_e;

  // Secondary code settings, kept in flops for the active and the shadow side
  typedef struct packed {
    logic                  polarity;
    logic                  wipe;
    logic [SEC_LEN_W-1:0]  len;
    logic [SEC_SLOT_W-1:0] slot;
  } sec_cfg_t;

  // Fields a RECFG replaces, the rest of the shadow is the active settings
  typedef struct packed {
    logic [SPACING_W-1:0] very_early_spacing;
    logic [SPACING_W-1:0] early_spacing;
    loop_cfg_t            loop;
  } shadow_fields_t;

  // Accepted TRK waiting for its start block
  typedef struct packed {
    channel_t               channel;
    logic                   was_running;
    block_index_t           start_block;
    block_index_t           start_block_previous;
    chan_settings_t         settings;
    logic [SPC_IN_W-1:0]    samples_per_chip;
    logic [FREQ_W-1:0]      carrier_freq;
    logic [FREQ_W-1:0]      code_rate;
    logic [CHIP_W-1:0]      chip;
    logic [CODE_FRAC_W-1:0] frac;
    logic [MASK33_W-1:0]    mask_index;
    generation_t            generation;
    task_t                  task_id;
  } start_entry_t;

  // Settings and start state written once per task, when its TRK lands
  typedef struct packed {
    logic [FREQ_W-1:0]      carrier_ratio;
    code_cfg_t              code;
    logic [CHIP_W-1:0]      init_chip;
    logic [CODE_FRAC_W-1:0] init_frac;
    logic [MASK33_W-1:0]    init_mask;
  } task_entry_t;

  typedef struct packed {
    logic [FREQ_W-1:0] code_rate;
    logic [FREQ_W-1:0] carrier_freq;
  } nco_words_t;

  // What the executor sees of the channel a command names
  typedef struct packed {
    chan_state_e         state;
    sync_phase_e         sync_phase;
    logic [CHIP_W-1:0]   code_len;
    logic [TCOH_W-1:0]   tcoh_periods;
    logic                sec_wipe;
    logic [SPC_IN_W-1:0] samples_per_chip;
    logic                boc;
    logic                tmboc;
    logic                shadow_pending;
    generation_t         generation;
    task_t               task_id;
  } chan_view_t;

  // Channel writes decided by the executor
  typedef struct packed {
    logic           recfg;
    logic           stop;
    logic           start;
    logic           sync;
    channel_t       channel;
    logic           at_sec_epoch;
    shadow_fields_t shadow;
    sec_cfg_t       sync_sec;
    logic [2:0]     sync_k;
  } cmd_write_t;

  // Wipe shadow written once a sync result is in and the shadow is free
  typedef struct packed {
    channel_t  channel;
    logic      polarity;
    loop_cfg_t loop;
  } wipe_write_t;

endpackage
