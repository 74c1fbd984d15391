// Channel manager internal types
package ppy_chan_mgr_pkg;

  import ppy_pkg::*;

  typedef enum logic [1:0] {
    CHAN_IDLE     = 2'd0,
    CHAN_TRACKING = 2'd1,
    CHAN_SYNCING  = 2'd2
  } chan_state_e;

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
    chan_state_e                 state;
    logic [CHIP_W-1:0]           code_len;
    logic [TCOH_W-1:0]           tcoh_periods;
    logic                        sec_wipe;
    logic [SPC_IN_W-1:0]         samples_per_chip;
    logic                        shadow_pending;
    logic [SHADOW_VERSION_W-1:0] shadow_version;
    generation_t                 generation;
    task_t                       task_id;
  } chan_view_t;

  // Channel writes decided by the executor
  typedef struct packed {
    logic           recfg;
    logic           stop;
    logic           start;
    channel_t       channel;
    logic           at_sec_epoch;
    shadow_fields_t shadow;
  } cmd_write_t;

endpackage
