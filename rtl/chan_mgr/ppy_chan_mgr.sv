// Channel manager: executes TRK, RECFG, STOP and LATCH and keeps every
// channel's state, settings, generation, task number and NCO words.
//
// Commands run one at a time and each ends in exactly one acknowledgment. A
// channel's shadow, NCO words, init and latch fields are never written while
// the correlator holds its slot, so a write aimed at that channel waits for
// the busy window to end. An accepted TRK is parked in a one-entry start stage
// and lands once the correlator has read the channel for the last block of the
// old task, which keeps a re-tasked channel running until its start block.
module ppy_chan_mgr
  import ppy_pkg::*;
#(
    parameter int NUM_CHANNELS = 48
) (
    input logic core_clk,
    input logic core_rst_n,

    // Commands and acknowledgments
    input  logic host_mgr_cmd_valid,
    output logic mgr_host_cmd_ready,
    input  cmd_t host_mgr_cmd,
    output logic mgr_host_ack_valid,
    input  logic host_mgr_ack_ready,
    output ack_t mgr_host_ack,

    // SWAP records
    output logic    mgr_host_record_valid,
    input  logic    host_mgr_record_ready,
    output record_t mgr_host_record,

    // Correlator
    input  logic         corr_mgr_slot_read,
    input  channel_t     corr_mgr_slot_channel,
    output chan_slot_t   mgr_corr_slot,
    input  logic         corr_mgr_slot_busy,
    input  channel_t     corr_mgr_slot_busy_channel,
    input  logic         corr_mgr_block_valid,
    input  block_index_t corr_mgr_block,
    input  logic         corr_mgr_swap_valid,
    input  swap_report_t corr_mgr_swap,

    // Loop updates
    input  logic        loops_mgr_update_valid,
    output logic        mgr_loops_update_ready,
    input  nco_update_t loops_mgr_update
);

  localparam int INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int CHECK_STAGES = 4;
  localparam int SWAP_FIFO_DEPTH = 4;
  localparam int SWAP_FIFO_PTR_W = 2;
  localparam int DROP_COUNT_W = 16;
  localparam int CODE_SPACE_CHIPS = PRIMARY_WORDS * WORD_W;
  localparam int CODE_SPACE_W = PRIMARY_ADDR_W + 7;
  localparam int LEN_SPC_W = CHIP_W + SPC_IN_W;
  localparam int TCOH_PRODUCT_W = LEN_SPC_W + TCOH_W;
  localparam int BW_PRODUCT_W = BW_W + TCOH_SAMPLES_W;
  localparam int MAX_BW_PRODUCT = 163_680_000;

  typedef enum logic [1:0] {
    CHAN_IDLE     = 2'd0,
    CHAN_TRACKING = 2'd1,
    CHAN_SYNCING  = 2'd2
  } chan_state_e;

  typedef enum logic [2:0] {
    EX_IDLE,
    EX_DECODE,
    EX_CHECK,
    EX_TRK,
    EX_COMMIT,
    EX_LATCH
  } exec_state_e;

  // Fields a RECFG replaces, the rest of the shadow is the active settings
  typedef struct packed {
    logic [SPACING_W-1:0] very_early_spacing;
    logic [SPACING_W-1:0] early_spacing;
    loop_cfg_t            loop;
  } shadow_fields_t;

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

  typedef struct packed {
    logic [SHADOW_VERSION_W-1:0] shadow_version;
    logic                        at_sec_epoch;
    sample_time_t                epoch_time;
    generation_t                 generation;
    channel_t                    channel;
  } swap_entry_t;

  // Per-channel state
  chan_state_e                                 state_q                [   NUM_CHANNELS];
  chan_settings_t                              active_q               [   NUM_CHANNELS];
  shadow_fields_t                              shadow_q               [   NUM_CHANNELS];
  logic           [      SHADOW_VERSION_W-1:0] shadow_version_q       [   NUM_CHANNELS];
  logic           [          NUM_CHANNELS-1:0] shadow_at_sec_q;
  logic           [          NUM_CHANNELS-1:0] shadow_pending_q;
  generation_t                                 generation_q           [   NUM_CHANNELS];
  task_t                                       task_q                 [   NUM_CHANNELS];
  logic           [                FREQ_W-1:0] carrier_freq_q         [   NUM_CHANNELS];
  logic           [                FREQ_W-1:0] code_rate_q            [   NUM_CHANNELS];
  logic           [          NUM_CHANNELS-1:0] init_pending_q;
  block_index_t                                init_block_q           [   NUM_CHANNELS];
  logic           [                CHIP_W-1:0] init_chip_q            [   NUM_CHANNELS];
  logic           [           CODE_FRAC_W-1:0] init_frac_q            [   NUM_CHANNELS];
  logic           [              MASK33_W-1:0] init_mask_q            [   NUM_CHANNELS];
  logic           [          NUM_CHANNELS-1:0] latch_pending_q;
  block_index_t                                latch_block_q          [   NUM_CHANNELS];
  logic           [              SPC_IN_W-1:0] spc_q                  [   NUM_CHANNELS];

  logic                                        core_ready;

  // Array indices, valid where the channel is in range
  logic           [               INDEX_W-1:0] read_index;
  logic           [               INDEX_W-1:0] cmd_index;
  logic           [               INDEX_W-1:0] update_index;
  logic           [               INDEX_W-1:0] swap_index;
  logic           [               INDEX_W-1:0] stage_index;

  // Block tracking and slot protection
  block_index_t                                block_now;
  block_index_t                                block_next;
  logic           [          NUM_CHANNELS-1:0] read_this_block;
  logic           [          NUM_CHANNELS-1:0] read_mask;
  logic           [          NUM_CHANNELS-1:0] previous_read_mask;
  logic           [          NUM_CHANNELS-1:0] busy_mask;
  logic           [          NUM_CHANNELS-1:0] swap_mask;
  logic           [          NUM_CHANNELS-1:0] protected_mask;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [          NUM_CHANNELS-1:0] guarded_write_mask;
  block_index_t                                update_dump_block;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot read
  logic                                        read_in_range;
  logic                                        previous_read_valid;
  channel_t                                    previous_read_channel;
  logic                                        clear_init;
  logic                                        clear_latch;

  // Executor
  exec_state_e                                 exec_state;
  cmd_t                                        cmd_q;
  logic           [                 ARG_W-1:0] arg0;
  // Only the TRK, RECFG and STOP fields of the argument words are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [                 ARG_W-1:0] arg1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [                 ARG_W-1:0] arg2;
  logic           [                 ARG_W-1:0] arg5;
  channel_t                                    cmd_channel;
  logic                                        cmd_in_range;
  logic                                        channel_command;
  logic                                        cmd_channel_staged;
  logic                                        cmd_protected;
  ack_status_e                                 status_q;
  block_index_t                                start_block_q;
  block_index_t                                latch_block;
  logic           [          NUM_CHANNELS-1:0] latch_residual;
  logic           [          NUM_CHANNELS-1:0] latch_running;
  logic           [          NUM_CHANNELS-1:0] latch_write_mask;
  logic                                        commit_fire;
  logic                                        recfg_write;
  logic                                        stop_write;
  logic                                        start_enter;
  ack_status_e                                 recfg_status;
  ack_status_e                                 trk_precheck_status;
  logic                                        cmd_from_acq;
  logic           [                CHIP_W-1:0] cmd_len;
  logic           [           CODE_SLOT_W-1:0] cmd_code_slot;
  logic           [                CHIP_W-1:0] cmd_ref_chip;
  logic           [             SPACING_W-1:0] cmd_early_spacing;
  logic           [             SPACING_W-1:0] cmd_very_early_spacing;
  logic           [                TCOH_W-1:0] cmd_tcoh;
  logic           [                  BW_W-1:0] cmd_pll_bw;
  logic           [                  BW_W-1:0] cmd_fll_bw;
  logic           [                  BW_W-1:0] cmd_dll_bw;
  logic           [          CODE_SPACE_W-1:0] cmd_code_end;
  logic                                        code_bad;
  logic                                        spacing_bad;
  loop_cfg_t                                   cmd_loop;
  chan_settings_t                              cmd_settings;
  logic           [                CHIP_W-1:0] channel_len;
  logic           [                TCOH_W-1:0] channel_tcoh;
  logic                                        channel_sec_wipe;

  // Loop settings check pipeline
  logic           [$clog2(CHECK_STAGES+1)-1:0] check_count;
  logic           [                CHIP_W-1:0] check_len;
  logic           [              SPC_IN_W-1:0] check_spc;
  logic           [             LEN_SPC_W-1:0] check_len_spc;
  logic           [        TCOH_PRODUCT_W-1:0] check_tcoh_samples;
  logic           [          BW_PRODUCT_W-1:0] check_pll_product;
  logic           [          BW_PRODUCT_W-1:0] check_fll_product;
  logic           [          BW_PRODUCT_W-1:0] check_dll_product;
  logic                                        tcoh_bad;
  logic                                        bandwidth_bad;
  logic           [        TCOH_SAMPLES_W-1:0] tcoh_samples;

  // TRK arithmetic
  logic                                        trk_start;
  logic                                        trk_done;
  logic                                        trk_rate_bad;
  logic                                        trk_ref_time_bad;
  logic           [                FREQ_W-1:0] trk_carrier_freq;
  logic           [                FREQ_W-1:0] trk_code_rate;
  logic           [                CHIP_W-1:0] trk_chip;
  logic           [           CODE_FRAC_W-1:0] trk_frac;
  logic           [              MASK33_W-1:0] trk_mask_index;

  // Start stage
  logic                                        stage_valid;
  start_entry_t                                stage;
  logic                                        land_ready;
  logic                                        land_enable;

  // Loop updates
  channel_t                                    update_channel;
  logic                                        update_in_range;
  logic                                        update_accept;
  logic                                        update_match;
  logic                                        update_write;
  logic           [          DROP_COUNT_W-1:0] update_drop_count;

  // Swaps and SWAP records
  channel_t                                    swap_channel;
  logic                                        swap_in_range;
  logic                                        swap_write;
  swap_entry_t                                 swap_fifo              [SWAP_FIFO_DEPTH];
  logic           [       SWAP_FIFO_PTR_W-1:0] swap_write_ptr;
  logic           [       SWAP_FIFO_PTR_W-1:0] swap_read_ptr;
  logic           [         SWAP_FIFO_PTR_W:0] swap_count;
  logic                                        swap_push;
  logic                                        swap_pop;
  logic                                        swap_fifo_full;
  swap_entry_t                                 swap_head;

  // Ready after reset
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) core_ready <= 1'b0;
    else core_ready <= 1'b1;
  end

  // Block tracking
  assign block_next = corr_mgr_block_valid ? corr_mgr_block : block_now;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      block_now <= '0;
      read_this_block <= '0;
    end else begin
      if (corr_mgr_block_valid) begin
        block_now <= corr_mgr_block;
        read_this_block <= read_mask;
      end else begin
        read_this_block <= read_this_block | read_mask;
      end
    end
  end

  // Slot protection
  always_comb begin
    read_mask = '0;
    busy_mask = '0;
    swap_mask = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      read_mask[c] = corr_mgr_slot_read && (corr_mgr_slot_channel == CHAN_W'(c));
      busy_mask[c] = corr_mgr_slot_busy && (corr_mgr_slot_busy_channel == CHAN_W'(c));
      swap_mask[c] = corr_mgr_swap_valid && (corr_mgr_swap.channel == CHAN_W'(c));
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) previous_read_mask <= '0;
    else previous_read_mask <= read_mask;
  end

  // The channel read in the previous clock stays protected, so busy may rise
  // up to two clocks after the read.
  assign protected_mask = read_mask | previous_read_mask | busy_mask | swap_mask;

  // Slot read
  assign read_in_range = corr_mgr_slot_channel < CHAN_W'(NUM_CHANNELS);
  assign read_index = read_in_range ? INDEX_W'(corr_mgr_slot_channel) : '0;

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
        mgr_corr_slot.init_chip <= init_chip_q[read_index];
        mgr_corr_slot.init_code_frac <= init_frac_q[read_index];
        mgr_corr_slot.init_mask_index <= init_mask_q[read_index];
        mgr_corr_slot.active <= active_q[read_index];
        mgr_corr_slot.shadow_pending <= shadow_pending_q[read_index];
        mgr_corr_slot.shadow_at_sec_epoch <= shadow_at_sec_q[read_index];
        mgr_corr_slot.shadow_version <= shadow_version_q[read_index];
        mgr_corr_slot.shadow <= shadow_settings(active_q[read_index], shadow_q[read_index]);
        mgr_corr_slot.carrier_freq <= carrier_freq_q[read_index];
        mgr_corr_slot.code_rate <= code_rate_q[read_index];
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

  function automatic chan_settings_t shadow_settings(input chan_settings_t active,
                                                     input shadow_fields_t fields);
    chan_settings_t settings;
    settings = active;
    settings.very_early_spacing = fields.very_early_spacing;
    settings.early_spacing = fields.early_spacing;
    settings.loop = fields.loop;
    return settings;
  endfunction

  // Command fields
  assign arg0 = cmd_q.args[0];
  assign arg1 = cmd_q.args[1];
  assign arg2 = cmd_q.args[2];
  assign arg5 = cmd_q.args[5];
  assign cmd_channel = arg0[CHAN_W-1:0];
  assign cmd_in_range = cmd_channel < CHAN_W'(NUM_CHANNELS);
  assign cmd_index = cmd_in_range ? INDEX_W'(cmd_channel) : '0;
  assign cmd_from_acq = arg0[11];
  assign cmd_code_slot = arg0[23:16];
  assign cmd_len = arg1[CHIP_W-1:0];
  assign cmd_early_spacing = arg1[20:16];
  assign cmd_very_early_spacing = arg1[28:24];
  assign cmd_ref_chip = arg2[31:18];
  assign cmd_tcoh = arg5[7:0];
  assign cmd_pll_bw = arg5[15:8];
  assign cmd_fll_bw = arg5[23:16];
  assign cmd_dll_bw = arg5[31:24];
  assign cmd_channel_staged = stage_valid && (stage.channel == cmd_channel);
  assign channel_command = (cmd_q.opcode == OP_TRK) || (cmd_q.opcode == OP_RECFG)
      || (cmd_q.opcode == OP_STOP);
  assign cmd_protected = channel_command && cmd_in_range && protected_mask[cmd_index];
  assign channel_len = active_q[cmd_index].code.code_len;
  assign channel_tcoh = active_q[cmd_index].loop.tcoh_periods;
  assign channel_sec_wipe = active_q[cmd_index].code.sec_wipe;

  assign cmd_code_end = CODE_SPACE_W'({cmd_code_slot, 11'b0}) + CODE_SPACE_W'(cmd_len);
  assign code_bad = (cmd_len == '0) || (cmd_code_end > CODE_SPACE_W'(CODE_SPACE_CHIPS))
      || (cmd_ref_chip >= cmd_len);
  assign spacing_bad = cmd_early_spacing > cmd_very_early_spacing;

  assign cmd_loop = '{
          tcoh_samples: tcoh_samples,
          tcoh_periods: cmd_tcoh,
          dll_bw: cmd_dll_bw,
          fll_bw: cmd_fll_bw,
          pll_bw: cmd_pll_bw
      };

  always_comb begin
    cmd_settings = '0;
    cmd_settings.carrier_ratio = cmd_q.desc.carrier_ratio;
    cmd_settings.very_early_spacing = cmd_very_early_spacing;
    cmd_settings.early_spacing = cmd_early_spacing;
    cmd_settings.loop = cmd_loop;
    cmd_settings.code.modulation = cmd_q.desc.modulation;
    cmd_settings.code.code_len = cmd_len;
    cmd_settings.code.code_slot = cmd_code_slot;
  end

  // TRK checks ahead of the arithmetic, in the specification's order
  always_comb begin
    if (cmd_q.desc.samples_per_chip == '0) trk_precheck_status = ACK_BAD_DESCRIPTOR;
    else if (cmd_from_acq) trk_precheck_status = ACK_TAG_NOT_FOUND;
    else if (code_bad) trk_precheck_status = ACK_BAD_CODE;
    else if (spacing_bad) trk_precheck_status = ACK_BAD_SPACING;
    else if (tcoh_bad) trk_precheck_status = ACK_BAD_TCOH;
    else if (bandwidth_bad) trk_precheck_status = ACK_BAD_BANDWIDTH;
    else trk_precheck_status = ACK_OK;
  end

  // RECFG checks, taken when the channel is free
  always_comb begin
    if (state_q[cmd_index] == CHAN_IDLE) recfg_status = ACK_BAD_STATE;
    else if (spacing_bad) recfg_status = ACK_BAD_SPACING;
    else if (tcoh_bad) recfg_status = ACK_BAD_TCOH;
    else if (bandwidth_bad) recfg_status = ACK_BAD_BANDWIDTH;
    else if ((state_q[cmd_index] == CHAN_SYNCING) && (cmd_tcoh != channel_tcoh))
      recfg_status = ACK_SYNC_TCOH;
    else if (arg0[8] && !channel_sec_wipe) recfg_status = ACK_NOT_WIPED;
    else if (shadow_pending_q[cmd_index]) recfg_status = ACK_OK_REPLACED;
    else recfg_status = ACK_OK;
  end

  // Loop settings check
  always_ff @(posedge core_clk) begin
    check_len_spc <= LEN_SPC_W'(check_len) * LEN_SPC_W'(check_spc);
    check_tcoh_samples <= TCOH_PRODUCT_W'(check_len_spc) * TCOH_PRODUCT_W'(cmd_tcoh);
    tcoh_bad <= (cmd_tcoh == '0) || (check_tcoh_samples > TCOH_PRODUCT_W'(MAX_TCOH_SAMPLES));
    tcoh_samples <= check_tcoh_samples[TCOH_SAMPLES_W-1:0];
    check_pll_product <= BW_PRODUCT_W'(cmd_pll_bw) * BW_PRODUCT_W'(check_tcoh_samples[TCOH_SAMPLES_W-1:0]);
    check_fll_product <= BW_PRODUCT_W'(cmd_fll_bw) * BW_PRODUCT_W'(check_tcoh_samples[TCOH_SAMPLES_W-1:0]);
    check_dll_product <= BW_PRODUCT_W'(cmd_dll_bw) * BW_PRODUCT_W'(check_tcoh_samples[TCOH_SAMPLES_W-1:0]);
    bandwidth_bad <= (check_pll_product > BW_PRODUCT_W'(MAX_BW_PRODUCT))
        || (check_fll_product > BW_PRODUCT_W'(MAX_BW_PRODUCT))
        || (check_dll_product > BW_PRODUCT_W'(MAX_BW_PRODUCT));
  end

  // Latch arming
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      latch_running[c] = (state_q[c] != CHAN_IDLE)
          && !(init_pending_q[c] && (init_block_q[c] > latch_block));
      // A start still in the stage counts from its start block on
      if (stage_valid && (stage.channel == CHAN_W'(c)) && (stage.start_block <= latch_block))
        latch_running[c] = 1'b1;
    end
  end
  assign latch_write_mask = (exec_state == EX_LATCH)
      ? (latch_residual & ~protected_mask & latch_running) : '0;

  // Executor
  assign mgr_host_cmd_ready = core_ready && (exec_state == EX_IDLE);

  always_comb begin
    commit_fire = 1'b0;
    if (exec_state == EX_COMMIT && !mgr_host_ack_valid) begin
      commit_fire = !cmd_protected;
    end
  end

  assign recfg_write = commit_fire && (cmd_q.opcode == OP_RECFG) && cmd_in_range
      && (status_q == ACK_OK) && ((recfg_status == ACK_OK) || (recfg_status == ACK_OK_REPLACED));
  assign stop_write = commit_fire && (cmd_q.opcode == OP_STOP) && cmd_in_range
      && (status_q == ACK_OK) && (state_q[cmd_index] != CHAN_IDLE);
  assign start_enter = commit_fire && (cmd_q.opcode == OP_TRK) && (status_q == ACK_OK);
  assign trk_start = (exec_state == EX_CHECK) && (check_count == '0)
      && (cmd_q.opcode == OP_TRK) && (trk_precheck_status == ACK_OK);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      exec_state <= EX_IDLE;
      status_q <= ACK_OK;
      check_count <= '0;
      latch_residual <= '0;
    end else begin
      case (exec_state)
        EX_IDLE: begin
          if (host_mgr_cmd_valid && mgr_host_cmd_ready) exec_state <= EX_DECODE;
        end

        EX_DECODE: begin
          check_count <= ($clog2(CHECK_STAGES + 1))'(CHECK_STAGES);
          status_q <= ACK_OK;
          case (cmd_q.opcode)
            OP_TRK: begin
              if (!cmd_in_range) begin
                status_q   <= ACK_BAD_CHANNEL;
                exec_state <= EX_COMMIT;
              end else if (!stage_valid) begin
                exec_state <= EX_CHECK;
              end
            end
            OP_RECFG: begin
              if (!cmd_in_range) begin
                status_q   <= ACK_BAD_CHANNEL;
                exec_state <= EX_COMMIT;
              end else if (!cmd_channel_staged) begin
                exec_state <= EX_CHECK;
              end
            end
            OP_STOP: begin
              if (!cmd_in_range) begin
                status_q   <= ACK_BAD_CHANNEL;
                exec_state <= EX_COMMIT;
              end else if (!cmd_channel_staged) begin
                if (state_q[cmd_index] == CHAN_IDLE) status_q <= ACK_BAD_STATE;
                exec_state <= EX_COMMIT;
              end
            end
            OP_LATCH: begin
              latch_residual <= NUM_CHANNELS'({arg1[15:0], arg0});
              exec_state <= EX_LATCH;
            end
            OP_ACQ, OP_ABORT, OP_SYNC: begin
              status_q   <= ACK_UNSUPPORTED;
              exec_state <= EX_COMMIT;
            end
            default: begin
              status_q   <= ACK_BAD_OPCODE;
              exec_state <= EX_COMMIT;
            end
          endcase
        end

        EX_CHECK: begin
          if (check_count != '0) begin
            check_count <= check_count - 1'b1;
          end else if (cmd_q.opcode == OP_TRK) begin
            status_q   <= trk_precheck_status;
            exec_state <= (trk_precheck_status == ACK_OK) ? EX_TRK : EX_COMMIT;
          end else begin
            exec_state <= EX_COMMIT;
          end
        end

        EX_TRK: begin
          if (trk_done) begin
            if (trk_rate_bad) status_q <= ACK_BAD_RATE;
            else if (trk_ref_time_bad) status_q <= ACK_BAD_REF_TIME;
            exec_state <= EX_COMMIT;
          end
        end

        EX_COMMIT: begin
          if (commit_fire) exec_state <= EX_IDLE;
        end

        EX_LATCH: begin
          latch_residual <= latch_residual & protected_mask;
          if (((latch_residual & protected_mask) == '0) && !mgr_host_ack_valid)
            exec_state <= EX_IDLE;
        end

        default: exec_state <= EX_IDLE;
      endcase
    end
  end

  // Command capture and per-command blocks
  always_ff @(posedge core_clk) begin
    if (host_mgr_cmd_valid && mgr_host_cmd_ready) cmd_q <= host_mgr_cmd;
  end

  always_ff @(posedge core_clk) begin
    if (exec_state == EX_DECODE) begin
      start_block_q <= block_now + BLOCK_INDEX_W'(2);
      latch_block <= block_next + BLOCK_INDEX_W'(1);
      check_len <= (cmd_q.opcode == OP_TRK) ? cmd_len : channel_len;
      check_spc <= (cmd_q.opcode == OP_TRK) ? cmd_q.desc.samples_per_chip : spc_q[cmd_index];
    end
  end

  // Acknowledgments
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mgr_host_ack_valid <= 1'b0;
    end else begin
      if (mgr_host_ack_valid && host_mgr_ack_ready) mgr_host_ack_valid <= 1'b0;
      if (commit_fire) mgr_host_ack_valid <= 1'b1;
      if (exec_state == EX_LATCH && ((latch_residual & protected_mask) == '0)
          && !mgr_host_ack_valid)
        mgr_host_ack_valid <= 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if ((commit_fire || exec_state == EX_LATCH) && !mgr_host_ack_valid) begin
      mgr_host_ack <= '0;
      mgr_host_ack.cmd_id <= cmd_q.cmd_id;
      mgr_host_ack.opcode <= cmd_q.opcode;
      mgr_host_ack.status <= status_q;
      if (channel_command) mgr_host_ack.channel <= cmd_channel;
      if (channel_command && cmd_in_range) mgr_host_ack.generation <= generation_q[cmd_index];
      case (cmd_q.opcode)
        OP_TRK: begin
          if (status_q == ACK_OK) begin
            mgr_host_ack.generation  <= generation_q[cmd_index] + 1'b1;
            mgr_host_ack.start_block <= start_block_q;
          end
        end
        OP_RECFG: begin
          if (status_q == ACK_OK) begin
            mgr_host_ack.status <= recfg_status;
            if (recfg_write) mgr_host_ack.detail <= 16'(shadow_version_q[cmd_index] + 1'b1);
          end
        end
        OP_STOP: begin
          if (stop_write) mgr_host_ack.generation <= generation_q[cmd_index] + 1'b1;
        end
        OP_LATCH: begin
          mgr_host_ack.status <= ACK_OK;
          mgr_host_ack.start_block <= latch_block;
        end
        default: ;
      endcase
    end
  end

  // TRK arithmetic
  ppy_chan_mgr_trk u_trk (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .start          (trk_start),
      .doppler        (cmd_q.args[3]),
      .carrier_ratio  (cmd_q.desc.carrier_ratio),
      .chip_rate_word (cmd_q.desc.chip_rate_word),
      .if_word        (cmd_q.desc.if_word),
      .code_len       (cmd_len),
      .ref_chip       (cmd_ref_chip),
      .ref_frac       ({arg2[17:0], 14'b0}),
      .ref_time       (cmd_q.args[4]),
      .start_sample   ({start_block_q[FREQ_W-11:0], 10'b0}),
      .done           (trk_done),
      .rate_bad       (trk_rate_bad),
      .ref_time_bad   (trk_ref_time_bad),
      .carrier_freq   (trk_carrier_freq),
      .code_rate      (trk_code_rate),
      .init_chip      (trk_chip),
      .init_frac      (trk_frac),
      .init_mask_index(trk_mask_index)
  );

  // Start stage
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) stage_valid <= 1'b0;
    else if (start_enter) stage_valid <= 1'b1;
    else if (land_enable) stage_valid <= 1'b0;
  end

  always_ff @(posedge core_clk) begin
    if (start_enter) begin
      stage.channel <= cmd_channel;
      stage.was_running <= state_q[cmd_index] != CHAN_IDLE;
      stage.start_block <= start_block_q;
      stage.start_block_previous <= start_block_q - BLOCK_INDEX_W'(1);
      stage.settings <= cmd_settings;
      stage.samples_per_chip <= cmd_q.desc.samples_per_chip;
      stage.carrier_freq <= trk_carrier_freq;
      stage.code_rate <= trk_code_rate;
      stage.chip <= trk_chip;
      stage.frac <= trk_frac;
      stage.mask_index <= trk_mask_index;
      stage.generation <= generation_q[cmd_index] + 1'b1;
      stage.task_id <= task_q[cmd_index] + 1'b1;
    end
  end

  assign stage_index = INDEX_W'(stage.channel);

  // A running channel keeps its old task until the correlator has read it
  // for the block before the start block.
  always_comb begin
    land_ready = 1'b0;
    if (!stage.was_running) land_ready = 1'b1;
    else if (block_now == stage.start_block_previous) land_ready = read_this_block[stage_index];
    else if (block_now == stage.start_block) land_ready = !read_this_block[stage_index];
  end
  assign land_enable = stage_valid && land_ready && !protected_mask[stage_index];

  // Loop updates
  assign update_channel = loops_mgr_update.channel;
  assign update_dump_block = loops_mgr_update.dump_block;
  assign update_in_range = update_channel < CHAN_W'(NUM_CHANNELS);
  assign update_index = update_in_range ? INDEX_W'(update_channel) : '0;
  assign mgr_loops_update_ready = core_ready && (!update_in_range
      || (!protected_mask[update_index] && !(land_enable && stage.channel == update_channel)));
  assign update_accept = loops_mgr_update_valid && mgr_loops_update_ready;
  assign update_match = update_in_range && (loops_mgr_update.task_id == task_q[update_index]);
  assign update_write = update_accept && update_match;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) update_drop_count <= '0;
    else if (update_accept && !update_match) update_drop_count <= update_drop_count + 1'b1;
  end

  // Swap reports
  assign swap_channel = corr_mgr_swap.channel;
  assign swap_in_range = swap_channel < CHAN_W'(NUM_CHANNELS);
  assign swap_index = swap_in_range ? INDEX_W'(swap_channel) : '0;
  assign swap_write = corr_mgr_swap_valid && swap_in_range;

  // Writes the correlator must not race
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      guarded_write_mask[c] = latch_write_mask[c]
          || ((recfg_write || stop_write) && cmd_channel == CHAN_W'(c))
          || (start_enter && cmd_channel == CHAN_W'(c))
          || (land_enable && stage.channel == CHAN_W'(c))
          || (update_write && update_channel == CHAN_W'(c));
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
      init_pending_q   <= '0;
      latch_pending_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        // Swap
        if (swap_write && swap_channel == CHAN_W'(c)) begin
          shadow_pending_q[c] <= 1'b0;
          generation_q[c] <= corr_mgr_swap.generation;
        end

        // RECFG
        if (recfg_write && cmd_channel == CHAN_W'(c)) begin
          shadow_pending_q[c] <= 1'b1;
          shadow_at_sec_q[c]  <= arg0[8];
          shadow_version_q[c] <= shadow_version_q[c] + 1'b1;
        end

        // STOP
        if (stop_write && cmd_channel == CHAN_W'(c)) begin
          state_q[c] <= CHAN_IDLE;
          generation_q[c] <= generation_q[c] + 1'b1;
          task_q[c] <= task_q[c] + 1'b1;
          shadow_pending_q[c] <= 1'b0;
          init_pending_q[c] <= 1'b0;
          latch_pending_q[c] <= 1'b0;
        end

        // TRK accepted, its pending RECFG is cancelled at once
        if (start_enter && cmd_channel == CHAN_W'(c)) shadow_pending_q[c] <= 1'b0;

        // TRK lands
        if (land_enable && stage.channel == CHAN_W'(c)) begin
          state_q[c] <= CHAN_TRACKING;
          generation_q[c] <= stage.generation;
          task_q[c] <= stage.task_id;
          shadow_pending_q[c] <= 1'b0;
          init_pending_q[c] <= 1'b1;
        end

        // LATCH
        if (latch_write_mask[c]) latch_pending_q[c] <= 1'b1;

        // Correlator has read the start or latch block
        if (previous_read_valid && previous_read_channel == CHAN_W'(c)) begin
          if (clear_init) init_pending_q[c] <= 1'b0;
          if (clear_latch) latch_pending_q[c] <= 1'b0;
        end
      end
    end
  end

  // Per-channel settings and NCO words
  always_ff @(posedge core_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (swap_write && swap_channel == CHAN_W'(c))
        active_q[c] <= shadow_settings(active_q[c], shadow_q[c]);

      if (recfg_write && cmd_channel == CHAN_W'(c)) begin
        shadow_q[c].very_early_spacing <= cmd_very_early_spacing;
        shadow_q[c].early_spacing <= cmd_early_spacing;
        shadow_q[c].loop <= cmd_loop;
      end

      if (update_write && update_channel == CHAN_W'(c)) begin
        carrier_freq_q[c] <= loops_mgr_update.carrier_freq;
        code_rate_q[c] <= loops_mgr_update.code_rate;
      end

      if (land_enable && stage.channel == CHAN_W'(c)) begin
        active_q[c] <= stage.settings;
        spc_q[c] <= stage.samples_per_chip;
        carrier_freq_q[c] <= stage.carrier_freq;
        code_rate_q[c] <= stage.code_rate;
        init_block_q[c] <= stage.start_block;
        init_chip_q[c] <= stage.chip;
        init_frac_q[c] <= stage.frac;
        init_mask_q[c] <= stage.mask_index;
      end

      if (latch_write_mask[c]) latch_block_q[c] <= latch_block;
    end
  end

  // SWAP record queue
  assign swap_fifo_full = swap_count == (SWAP_FIFO_PTR_W + 1)'(SWAP_FIFO_DEPTH);
  assign swap_push = swap_write && !swap_fifo_full;
  assign swap_pop = mgr_host_record_valid && host_mgr_record_ready;
  assign swap_head = swap_fifo[swap_read_ptr];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      swap_write_ptr <= '0;
      swap_read_ptr <= '0;
      swap_count <= '0;
    end else begin
      if (swap_push) swap_write_ptr <= swap_write_ptr + 1'b1;
      if (swap_pop) swap_read_ptr <= swap_read_ptr + 1'b1;
      if (swap_push && !swap_pop) swap_count <= swap_count + 1'b1;
      else if (swap_pop && !swap_push) swap_count <= swap_count - 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (swap_push) begin
      swap_fifo[swap_write_ptr] <= '{
          shadow_version: corr_mgr_swap.shadow_version,
          at_sec_epoch: shadow_at_sec_q[swap_index],
          epoch_time: corr_mgr_swap.epoch_time,
          generation: corr_mgr_swap.generation,
          channel: swap_channel
      };
    end
  end

  assign mgr_host_record_valid = swap_count != '0;

  always_comb begin
    mgr_host_record = '0;
    mgr_host_record.rtype = REC_SWAP;
    mgr_host_record.channel = 8'(swap_head.channel);
    mgr_host_record.generation = swap_head.generation;
    mgr_host_record.sample_time = swap_head.epoch_time;
    mgr_host_record.payload[SHADOW_VERSION_W-1:0] = swap_head.shadow_version;
    mgr_host_record.payload[4] = swap_head.at_sec_epoch;
  end

endmodule
