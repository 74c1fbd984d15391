// Channel manager per-channel state and slot server.
//
// Control state sits in flops and the wide settings in three RAMs: the task
// entry written when a TRK lands, two banks of RECFG fields and the NCO words.
// A swap only flips the channel's bank select, except after a sync restart,
// whose shadow is the active bank with new secondary code settings. Those
// settings are small and live in flops for both sides. Because the
// correlator reads the channels in order, the next channel's entry is
// prefetched after each slot read and kept current by write-through, and the
// slot is answered from that buffer one clock after the read.
module ppy_chan_mgr_store
  import ppy_pkg::*;
  import ppy_chan_mgr_pkg::*;
#(
    parameter int NUM_CHANNELS = 48
) (
    input logic core_clk,
    input logic core_rst_n,

    // Slot read
    input  logic         corr_mgr_slot_read,
    input  channel_t     corr_mgr_slot_channel,
    output chan_slot_t   mgr_corr_slot,
    input  block_index_t block_now,

    // Writes
    input logic                            swap_write,
    // Only a few fields of these structs are used
    /* verilator lint_off UNUSEDSIGNAL */
    input swap_report_t                    swap,
    input start_entry_t                    stage,
    input nco_update_t                     update,
    input cmd_write_t                      cmd_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            land_enable,
    input logic                            update_write,
    input logic         [NUM_CHANNELS-1:0] latch_write_mask,
    input block_index_t                    latch_block,
    input logic                            wipe_write_valid,
    input wipe_write_t                     wipe_write,
    input sync_phase_e                     sync_phase      [NUM_CHANNELS],
    input logic         [   SEC_LEN_W-1:0] sync_advance    [NUM_CHANNELS],

    // Lookups
    input  channel_t                       cmd_channel,
    output chan_view_t                     cmd_view,
    output logic        [NUM_CHANNELS-1:0] running_at_latch,
    output logic                           swap_at_sec_epoch,
    output task_t                          task_id          [NUM_CHANNELS],
    output generation_t                    generation       [NUM_CHANNELS],
    output sec_cfg_t                       sec_active       [NUM_CHANNELS],

    // Read by the bound checker only
    output logic         [    NUM_CHANNELS-1:0] shadow_pending,
    output logic         [SHADOW_VERSION_W-1:0] shadow_version[NUM_CHANNELS],
    output logic         [    NUM_CHANNELS-1:0] init_pending,
    output block_index_t                        init_block    [NUM_CHANNELS]
);

  localparam int INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int BANK_DEPTH = 2 * NUM_CHANNELS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);

  typedef enum logic [1:0] {
    FETCH_FIRST,
    FETCH_SECOND,
    FETCH_DONE
  } fetch_step_e;

  // Control state
  chan_state_e                           state_q               [NUM_CHANNELS];
  logic           [SHADOW_VERSION_W-1:0] shadow_version_q      [NUM_CHANNELS];
  logic           [    NUM_CHANNELS-1:0] shadow_at_sec_q;
  logic           [    NUM_CHANNELS-1:0] shadow_pending_q;
  logic           [    NUM_CHANNELS-1:0] bank_select_q;
  generation_t                           generation_q          [NUM_CHANNELS];
  task_t                                 task_q                [NUM_CHANNELS];
  logic           [    NUM_CHANNELS-1:0] init_pending_q;
  block_index_t                          init_block_q          [NUM_CHANNELS];
  logic           [    NUM_CHANNELS-1:0] latch_pending_q;
  block_index_t                          latch_block_q         [NUM_CHANNELS];
  logic           [    NUM_CHANNELS-1:0] shadow_restart_q;
  sec_cfg_t                              sec_active_q          [NUM_CHANNELS];
  sec_cfg_t                              sec_shadow_q          [NUM_CHANNELS];

  // Copies of the settings fields that commands check
  logic           [        SPC_IN_W-1:0] spc_q                 [NUM_CHANNELS];
  logic           [    NUM_CHANNELS-1:0] boc_q;
  logic           [    NUM_CHANNELS-1:0] tmboc_q;
  logic           [          CHIP_W-1:0] code_len_q            [NUM_CHANNELS];
  logic           [          TCOH_W-1:0] tcoh_q                [NUM_CHANNELS];
  logic           [       SPACING_W-1:0] early_spacing_q       [NUM_CHANNELS];
  logic           [       SPACING_W-1:0] very_early_spacing_q  [NUM_CHANNELS];

  logic                                  read_in_range;
  logic           [         INDEX_W-1:0] read_index;
  logic                                  previous_read_valid;
  channel_t                              previous_read_channel;
  logic                                  clear_init;
  logic                                  clear_latch;
  logic           [         INDEX_W-1:0] cmd_index;
  logic           [         INDEX_W-1:0] update_index;
  logic           [         INDEX_W-1:0] swap_index;

  // RAM ports
  logic                                  task_write_en;
  task_entry_t                           task_write_data;
  logic                                  task_read_en;
  task_entry_t                           task_read_data;
  logic                                  bank_write_en;
  logic           [     BANK_ADDR_W-1:0] bank_write_addr;
  shadow_fields_t                        bank_write_data;
  logic                                  bank_read_en;
  logic           [     BANK_ADDR_W-1:0] bank_read_addr;
  shadow_fields_t                        bank_read_data;
  logic                                  nco_write_en;
  logic           [         INDEX_W-1:0] nco_write_addr;
  nco_words_t                            nco_write_data;
  logic                                  nco_read_en;
  nco_words_t                            nco_read_data;
  logic           [         INDEX_W-1:0] land_index;
  logic           [         INDEX_W-1:0] recfg_index;
  logic           [         INDEX_W-1:0] wipe_index;

  // Prefetch of the next channel's entry
  logic           [         INDEX_W-1:0] next_index;
  fetch_step_e                           fetch_step;
  logic                                  first_load;
  logic                                  second_load;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  fetch_ready;
  logic           [    NUM_CHANNELS-1:0] running_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  task_hits_next;
  logic                                  nco_hits_next;
  logic           [                 1:0] bank_hits_next;
  task_entry_t                           next_task;
  nco_words_t                            next_nco;
  shadow_fields_t                        next_bank             [           2];
  logic                                  next_select;

  // Full settings from the task entry, one bank of RECFG fields and the
  // secondary code settings
  function automatic chan_settings_t bank_settings(
      input logic [FREQ_W-1:0] carrier_ratio, input code_cfg_t code, input shadow_fields_t fields,
      input sec_cfg_t sec);
    chan_settings_t settings;
    settings.carrier_ratio = carrier_ratio;
    settings.very_early_spacing = fields.very_early_spacing;
    settings.early_spacing = fields.early_spacing;
    settings.loop = fields.loop;
    settings.code = code;
    settings.code.sec_polarity = sec.polarity;
    settings.code.sec_wipe = sec.wipe;
    settings.code.sec_len = sec.len;
    settings.code.sec_slot = sec.slot;
    return settings;
  endfunction

  // Lookups
  assign cmd_index = (cmd_channel < CHAN_W'(NUM_CHANNELS)) ? INDEX_W'(cmd_channel) : '0;
  assign update_index = (update.channel < CHAN_W'(NUM_CHANNELS)) ? INDEX_W'(update.channel) : '0;
  assign swap_index = (swap.channel < CHAN_W'(NUM_CHANNELS)) ? INDEX_W'(swap.channel) : '0;
  assign land_index = INDEX_W'(stage.channel);
  assign recfg_index = INDEX_W'(cmd_write.channel);
  assign wipe_index = INDEX_W'(wipe_write.channel);

  assign cmd_view = '{
          state: state_q[cmd_index],
          sync_phase: sync_phase[cmd_index],
          code_len: code_len_q[cmd_index],
          tcoh_periods: tcoh_q[cmd_index],
          sec_wipe: sec_active_q[cmd_index].wipe,
          samples_per_chip: spc_q[cmd_index],
          boc: boc_q[cmd_index],
          tmboc: tmboc_q[cmd_index],
          shadow_pending: shadow_pending_q[cmd_index],
          generation: generation_q[cmd_index],
          task_id: task_q[cmd_index]
      };
  assign swap_at_sec_epoch = shadow_at_sec_q[swap_index];

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      running_mask[c] = state_q[c] != CHAN_IDLE;
      running_at_latch[c] = (state_q[c] != CHAN_IDLE)
          && !(init_pending_q[c] && (init_block_q[c] > latch_block));
    end
  end

  assign shadow_pending = shadow_pending_q;
  assign shadow_version = shadow_version_q;
  assign init_pending = init_pending_q;
  assign init_block = init_block_q;
  assign task_id = task_q;
  assign generation = generation_q;
  assign sec_active = sec_active_q;

  // Task entries
  assign task_write_en = land_enable;
  assign task_write_data = '{
          carrier_ratio: stage.settings.carrier_ratio,
          code: stage.settings.code,
          init_chip: stage.chip,
          init_frac: stage.frac,
          init_mask: stage.mask_index
      };

  ppy_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(task_entry_t)),
      .SMALL_MACROS(1'b1)
  ) u_task_ram (
      .clk       (core_clk),
      .write_en  (task_write_en),
      .write_addr(land_index),
      .write_data(task_write_data),
      .read_en   (task_read_en),
      .read_addr (next_index),
      .read_data (task_read_data)
  );

  // RECFG field banks, a landing TRK writes bank 0 and makes it active. The
  // executor holds a RECFG commit while a TRK lands, and the sync side writes
  // a wipe shadow only in a clock that neither takes, so the three never meet.
  // The wipe keeps the active spacings from their flop copies.
  always_comb begin
    bank_write_en = land_enable || cmd_write.recfg || wipe_write_valid;
    if (land_enable) begin
      bank_write_addr = BANK_ADDR_W'({land_index, 1'b0});
      bank_write_data = '{
          very_early_spacing: stage.settings.very_early_spacing,
          early_spacing: stage.settings.early_spacing,
          loop: stage.settings.loop
      };
    end else if (cmd_write.recfg) begin
      bank_write_addr = BANK_ADDR_W'({recfg_index, !bank_select_q[recfg_index]});
      bank_write_data = cmd_write.shadow;
    end else begin
      bank_write_addr = BANK_ADDR_W'({wipe_index, !bank_select_q[wipe_index]});
      bank_write_data = '{
          very_early_spacing: very_early_spacing_q[wipe_index],
          early_spacing: early_spacing_q[wipe_index],
          loop: wipe_write.loop
      };
    end
  end

  ppy_ram_1r1w #(
      .DEPTH(BANK_DEPTH),
      .WIDTH($bits(shadow_fields_t)),
      .SMALL_MACROS(1'b1)
  ) u_bank_ram (
      .clk       (core_clk),
      .write_en  (bank_write_en),
      .write_addr(bank_write_addr),
      .write_data(bank_write_data),
      .read_en   (bank_read_en),
      .read_addr (bank_read_addr),
      .read_data (bank_read_data)
  );

  // NCO words, loop updates are held off while a TRK lands
  always_comb begin
    nco_write_en = land_enable || update_write;
    if (land_enable) begin
      nco_write_addr = land_index;
      nco_write_data = '{code_rate: stage.code_rate, carrier_freq: stage.carrier_freq};
    end else begin
      nco_write_addr = update_index;
      nco_write_data = '{code_rate: update.code_rate, carrier_freq: update.carrier_freq};
    end
  end

  ppy_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(nco_words_t)),
      .SMALL_MACROS(1'b1)
  ) u_nco_ram (
      .clk       (core_clk),
      .write_en  (nco_write_en),
      .write_addr(nco_write_addr),
      .write_data(nco_write_data),
      .read_en   (nco_read_en),
      .read_addr (next_index),
      .read_data (nco_read_data)
  );

  // Writes that reach the prefetched channel
  assign task_hits_next = task_write_en && (land_index == next_index);
  assign nco_hits_next = nco_write_en && (nco_write_addr == next_index);
  assign bank_hits_next[0] = bank_write_en && (bank_write_addr == BANK_ADDR_W'({next_index, 1'b0}));
  assign bank_hits_next[1] = bank_write_en && (bank_write_addr == BANK_ADDR_W'({next_index, 1'b1}));

  // Prefetch reads. A read in the clock of a write to the same word returns
  // no defined word, so the read waits for a clock without one.
  assign task_read_en = (fetch_step == FETCH_FIRST)
      && !(task_hits_next || nco_hits_next || bank_hits_next[0]);
  assign nco_read_en = task_read_en;
  assign bank_read_en = task_read_en || ((fetch_step == FETCH_SECOND) && !bank_hits_next[1]);
  assign bank_read_addr = BANK_ADDR_W'({next_index, fetch_step == FETCH_SECOND});
  assign fetch_ready = (fetch_step == FETCH_DONE) && !second_load;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      next_index  <= '0;
      fetch_step  <= FETCH_FIRST;
      first_load  <= 1'b0;
      second_load <= 1'b0;
    end else begin
      first_load  <= task_read_en;
      second_load <= bank_read_en && (fetch_step == FETCH_SECOND);
      if (corr_mgr_slot_read && read_in_range) begin
        next_index <= (read_index == INDEX_W'(NUM_CHANNELS - 1)) ? '0 : read_index + 1'b1;
        fetch_step <= FETCH_FIRST;
      end else if (task_read_en) begin
        fetch_step <= FETCH_SECOND;
      end else if (bank_read_en) begin
        fetch_step <= FETCH_DONE;
      end
    end
  end

  // Prefetch buffer, a write in the clock of a load lands on top of it
  always_ff @(posedge core_clk) begin
    if (first_load) begin
      next_task <= task_read_data;
      next_nco <= nco_read_data;
      next_bank[0] <= bank_read_data;
    end
    if (second_load) next_bank[1] <= bank_read_data;

    if (task_hits_next) next_task <= task_write_data;
    if (nco_hits_next) next_nco <= nco_write_data;
    if (bank_hits_next[0]) next_bank[0] <= bank_write_data;
    if (bank_hits_next[1]) next_bank[1] <= bank_write_data;
  end

  // Slot read
  assign read_in_range = corr_mgr_slot_channel < CHAN_W'(NUM_CHANNELS);
  assign read_index = read_in_range ? INDEX_W'(corr_mgr_slot_channel) : '0;
  assign next_select = bank_select_q[read_index];

  always_ff @(posedge core_clk) begin
    if (corr_mgr_slot_read) begin
      mgr_corr_slot <= '0;
      if (read_in_range) begin
        mgr_corr_slot.enabled <= (state_q[read_index] != CHAN_IDLE)
            && !(init_pending_q[read_index]
                 && (init_block_q[read_index] != block_now));
        mgr_corr_slot.task_id <= task_q[read_index];
        mgr_corr_slot.init_pending <= init_pending_q[read_index];
        mgr_corr_slot.init_block <= init_block_q[read_index];
        mgr_corr_slot.init_generation <= generation_q[read_index];
        mgr_corr_slot.init_chip <= next_task.init_chip;
        mgr_corr_slot.init_code_frac <= next_task.init_frac;
        mgr_corr_slot.init_mask_index <= next_task.init_mask;
        mgr_corr_slot.active <= bank_settings(
            next_task.carrier_ratio,
            next_task.code,
            next_bank[next_select],
            sec_active_q[read_index]
        );
        mgr_corr_slot.shadow_pending <= shadow_pending_q[read_index];
        mgr_corr_slot.shadow_at_sec_epoch <= shadow_at_sec_q[read_index];
        mgr_corr_slot.shadow_version <= shadow_version_q[read_index];
        // A restart shadow is the active settings with a new secondary code
        mgr_corr_slot.shadow <= bank_settings(
            next_task.carrier_ratio,
            next_task.code,
            next_bank[next_select^!shadow_restart_q[read_index]],
            sec_shadow_q[read_index]
        );
        mgr_corr_slot.shadow_sec_restart <= shadow_restart_q[read_index];
        if (sync_phase[read_index] == SYNC_WIPE)
          mgr_corr_slot.shadow_sec_advance <= sync_advance[read_index];
        mgr_corr_slot.carrier_freq <= next_nco.carrier_freq;
        mgr_corr_slot.code_rate <= next_nco.code_rate;
        mgr_corr_slot.latch_pending <= latch_pending_q[read_index];
        mgr_corr_slot.latch_block <= latch_block_q[read_index];
      end
    end
  end

  // Init and latch clear after the read of their block
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      previous_read_valid <= 1'b0;
      previous_read_channel <= '0;
      clear_init <= 1'b0;
      clear_latch <= 1'b0;
    end else begin
      previous_read_valid <= corr_mgr_slot_read && read_in_range;
      previous_read_channel <= corr_mgr_slot_channel;
      clear_init <= 1'b0;
      clear_latch <= 1'b0;
      if (corr_mgr_slot_read && read_in_range) begin
        clear_init  <= init_pending_q[read_index] && (init_block_q[read_index] == block_now);
        clear_latch <= latch_pending_q[read_index] && (latch_block_q[read_index] <= block_now);
      end
    end
  end

  // Per-channel control state
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        state_q[c] <= CHAN_IDLE;
        generation_q[c] <= '0;
        task_q[c] <= '0;
        shadow_version_q[c] <= '0;
      end
      shadow_pending_q <= '0;
      shadow_at_sec_q  <= '0;
      shadow_restart_q <= '0;
      bank_select_q    <= '0;
      init_pending_q   <= '0;
      latch_pending_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        // Swap, a restart keeps the active bank
        if (swap_write && swap.channel == CHAN_W'(c)) begin
          shadow_pending_q[c] <= 1'b0;
          shadow_restart_q[c] <= 1'b0;
          if (!shadow_restart_q[c]) bank_select_q[c] <= !bank_select_q[c];
          generation_q[c] <= swap.generation;
          if (sync_phase[c] == SYNC_WIPE) state_q[c] <= CHAN_TRACKING;
        end

        // RECFG
        if (cmd_write.recfg && cmd_write.channel == CHAN_W'(c)) begin
          shadow_pending_q[c] <= 1'b1;
          shadow_at_sec_q[c]  <= cmd_write.at_sec_epoch;
          shadow_version_q[c] <= shadow_version_q[c] + 1'b1;
        end

        // SYNC restart
        if (cmd_write.sync && cmd_write.channel == CHAN_W'(c)) begin
          state_q[c] <= CHAN_SYNCING;
          shadow_pending_q[c] <= 1'b1;
          shadow_at_sec_q[c] <= 1'b0;
          shadow_restart_q[c] <= 1'b1;
        end

        // Wipe after the sync result
        if (wipe_write_valid && wipe_write.channel == CHAN_W'(c)) begin
          shadow_pending_q[c] <= 1'b1;
          shadow_at_sec_q[c]  <= 1'b1;
        end

        // STOP
        if (cmd_write.stop && cmd_write.channel == CHAN_W'(c)) begin
          state_q[c] <= CHAN_IDLE;
          generation_q[c] <= generation_q[c] + 1'b1;
          task_q[c] <= task_q[c] + 1'b1;
          shadow_pending_q[c] <= 1'b0;
          shadow_restart_q[c] <= 1'b0;
          init_pending_q[c] <= 1'b0;
          latch_pending_q[c] <= 1'b0;
        end

        // TRK accepted, its pending RECFG or sync step is cancelled at once
        if (cmd_write.start && cmd_write.channel == CHAN_W'(c)) begin
          shadow_pending_q[c] <= 1'b0;
          shadow_restart_q[c] <= 1'b0;
          if (state_q[c] == CHAN_SYNCING) state_q[c] <= CHAN_TRACKING;
        end

        // TRK lands
        if (land_enable && stage.channel == CHAN_W'(c)) begin
          state_q[c] <= CHAN_TRACKING;
          generation_q[c] <= stage.generation;
          task_q[c] <= stage.task_id;
          shadow_pending_q[c] <= 1'b0;
          shadow_restart_q[c] <= 1'b0;
          bank_select_q[c] <= 1'b0;
          init_pending_q[c] <= 1'b1;
        end

        // LATCH, a latch still waiting for its block is left as it is
        if (latch_write_mask[c]) latch_pending_q[c] <= 1'b1;

        // Correlator has read the start or latch block
        if (previous_read_valid && previous_read_channel == CHAN_W'(c)) begin
          if (clear_init) init_pending_q[c] <= 1'b0;
          if (clear_latch) latch_pending_q[c] <= 1'b0;
        end
      end
    end
  end

  // A swap comes inside its channel's busy window, while the slot register
  // still holds that channel's shadow, so the new tcoh and spacings are taken
  // from there.
  always_ff @(posedge core_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (swap_write && swap.channel == CHAN_W'(c)) begin
        tcoh_q[c] <= mgr_corr_slot.shadow.loop.tcoh_periods;
        early_spacing_q[c] <= mgr_corr_slot.shadow.early_spacing;
        very_early_spacing_q[c] <= mgr_corr_slot.shadow.very_early_spacing;
        sec_active_q[c] <= sec_shadow_q[c];
      end

      if (cmd_write.recfg && cmd_write.channel == CHAN_W'(c)) sec_shadow_q[c] <= sec_active_q[c];

      if (cmd_write.sync && cmd_write.channel == CHAN_W'(c)) sec_shadow_q[c] <= cmd_write.sync_sec;

      if (wipe_write_valid && wipe_write.channel == CHAN_W'(c)) begin
        sec_shadow_q[c] <= '{
            polarity: wipe_write.polarity,
            wipe: 1'b1,
            len: sec_active_q[c].len,
            slot: sec_active_q[c].slot
        };
      end

      if (land_enable && stage.channel == CHAN_W'(c)) begin
        spc_q[c] <= stage.samples_per_chip;
        boc_q[c] <= stage.settings.code.modulation inside {MOD_BOC11, MOD_TMBOC};
        tmboc_q[c] <= stage.settings.code.modulation == MOD_TMBOC;
        code_len_q[c] <= stage.settings.code.code_len;
        tcoh_q[c] <= stage.settings.loop.tcoh_periods;
        early_spacing_q[c] <= stage.settings.early_spacing;
        very_early_spacing_q[c] <= stage.settings.very_early_spacing;
        sec_active_q[c] <= '0;
        sec_shadow_q[c] <= '0;
        init_block_q[c] <= stage.start_block;
      end

      if (latch_write_mask[c] && !latch_pending_q[c]) latch_block_q[c] <= latch_block;
    end
  end

endmodule
