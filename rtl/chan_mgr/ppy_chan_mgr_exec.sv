// Channel manager command executor.
//
// Takes one command at a time, checks it in the specification's order and
// answers with exactly one acknowledgment. A command aimed at a channel whose
// slot is held waits in EX_COMMIT, and a LATCH waits in EX_LATCH until every
// armed channel has been written. An accepted TRK is parked in a one-entry
// start stage and lands once the correlator has read the channel for the last
// block of the old task, which keeps a re-tasked channel running until then.
// A TRK from an ACQ result first looks its tag up in the search's table and
// then runs exactly as an explicit TRK with the looked-up parameters.
module ppy_chan_mgr_exec
  import ppy_pkg::*;
  import ppy_chan_mgr_pkg::*;
#(
    parameter int NUM_CHANNELS = 48
) (
    input logic core_clk,
    input logic core_rst_n,
    input logic core_ready,

    // Commands and acknowledgments
    input  logic host_mgr_cmd_valid,
    output logic mgr_host_cmd_ready,
    input  cmd_t host_mgr_cmd,
    output logic mgr_host_ack_valid,
    input  logic host_mgr_ack_ready,
    output ack_t mgr_host_ack,

    // Block and slot protection
    input logic                            block_started,
    input block_index_t                    block_now,
    input block_index_t                    block_next,
    input logic         [NUM_CHANNELS-1:0] read_this_block,
    input logic         [NUM_CHANNELS-1:0] protected_mask,

    // Channel named by the command
    output channel_t   cmd_channel,
    input  chan_view_t cmd_view,

    // Latch arming
    output block_index_t                    latch_block,
    input  logic         [NUM_CHANNELS-1:0] running_at_latch,
    output logic         [NUM_CHANNELS-1:0] latch_write_mask,

    // Search result table
    output logic                         mgr_search_lookup_valid,
    output logic         [ACQ_TAG_W-1:0] mgr_search_lookup_tag,
    output logic         [          1:0] mgr_search_lookup_peak,
    input  logic                         search_mgr_lookup_valid,
    input  logic                         search_mgr_lookup_found,
    input  acq_handoff_t                 search_mgr_lookup,

    // Sync side
    input logic long_claim,
    input logic cancel_pending,

    // Channel writes
    output cmd_write_t   cmd_write,
    output logic         land_enable,
    output start_entry_t stage
);

  localparam int INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int CODE_SPACE_CHIPS = PRIMARY_WORDS * WORD_W;
  localparam int CODE_SPACE_W = PRIMARY_ADDR_W + 7;
  localparam int SEC_SPACE_W = SEC_SLOT_W + 7 + 1;
  localparam int SEC_SPACE_BITS = SECONDARY_WORDS * WORD_W;
  localparam int MIN_SEC_LEN = 2;

  typedef enum logic [2:0] {
    EX_IDLE,
    EX_DECODE,
    EX_CHECK,
    EX_TRK,
    EX_COMMIT,
    EX_LATCH,
    EX_LOOKUP
  } exec_state_e;

  exec_state_e                         exec_state;
  cmd_t                                cmd_q;
  logic           [         ARG_W-1:0] arg0;
  // Only the TRK, RECFG, SYNC and STOP fields of the argument words are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [         ARG_W-1:0] arg1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [         ARG_W-1:0] arg2;
  logic           [         ARG_W-1:0] arg5;
  logic                                cmd_in_range;
  logic           [       INDEX_W-1:0] cmd_index;
  logic                                channel_command;
  logic                                cmd_channel_staged;
  logic                                cmd_protected;
  ack_status_e                         status_q;
  block_index_t                        start_block_q;
  logic           [  NUM_CHANNELS-1:0] latch_residual;
  logic           [  NUM_CHANNELS-1:0] latch_running;
  logic                                commit_fire;
  logic                                start_reachable;
  logic                                trk_retry;
  logic                                recfg_write;
  logic                                stop_write;
  logic                                start_enter;
  ack_status_e                         recfg_status;
  ack_status_e                         trk_precheck_status;
  ack_status_e                         sync_status;
  logic                                sync_write;
  logic                                sync_busy;
  logic                                cmd_from_acq;
  logic           [        CHIP_W-1:0] cmd_len;
  logic           [   CODE_SLOT_W-1:0] cmd_code_slot;
  logic           [        CHIP_W-1:0] cmd_ref_chip;
  logic           [   CODE_FRAC_W-1:0] cmd_ref_frac;
  logic           [        FREQ_W-1:0] cmd_doppler;
  logic           [         ARG_W-1:0] cmd_ref_time;
  logic           [    SEC_SLOT_W-1:0] cmd_sec_slot;
  logic           [     SEC_LEN_W-1:0] cmd_sec_len;
  logic           [               2:0] cmd_sec_k;
  logic           [   SEC_SPACE_W-1:0] cmd_sec_end;
  logic                                sec_code_bad;
  logic           [     SPACING_W-1:0] cmd_early_spacing;
  logic           [     SPACING_W-1:0] cmd_very_early_spacing;
  logic           [        TCOH_W-1:0] cmd_tcoh;
  logic           [          BW_W-1:0] cmd_pll_bw;
  logic           [          BW_W-1:0] cmd_fll_bw;
  logic           [          BW_W-1:0] cmd_dll_bw;
  logic           [  CODE_SPACE_W-1:0] cmd_code_end;
  logic                                code_bad;
  logic                                spacing_bad;
  logic           [     SPACING_W+1:0] early_spacing_x3;
  logic           [     SPACING_W+3:0] early_spacing_x12;
  logic                                trk_spacing_bad;
  logic                                recfg_spacing_bad;
  loop_cfg_t                           cmd_loop;
  chan_settings_t                      cmd_settings;

  // Handoff from the search's result table
  logic                                handoff_found_q;
  // The reference time is used modulo 2^32
  /* verilator lint_off UNUSEDSIGNAL */
  acq_handoff_t                        handoff_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Loop settings check
  logic                                check_start;
  logic                                check_valid;
  logic           [        CHIP_W-1:0] check_len;
  logic           [      SPC_IN_W-1:0] check_spc;
  logic                                tcoh_bad;
  logic                                bandwidth_bad;
  logic           [TCOH_SAMPLES_W-1:0] tcoh_samples;

  // TRK arithmetic
  logic                                trk_start;
  logic                                trk_done;
  logic                                trk_rate_bad;
  logic                                trk_ref_time_bad;
  logic           [        FREQ_W-1:0] trk_carrier_freq;
  logic           [        FREQ_W-1:0] trk_code_rate;
  logic           [        CHIP_W-1:0] trk_chip;
  logic           [   CODE_FRAC_W-1:0] trk_frac;
  logic           [      MASK33_W-1:0] trk_mask_index;

  // Start stage
  logic                                stage_valid;
  logic                                land_ready;
  logic           [       INDEX_W-1:0] stage_index;

  // Command fields
  assign arg0 = cmd_q.args[0];
  assign arg1 = cmd_q.args[1];
  assign arg2 = cmd_q.args[2];
  assign arg5 = cmd_q.args[5];
  assign cmd_channel = arg0[CHAN_W-1:0];
  assign cmd_in_range = cmd_channel < CHAN_W'(NUM_CHANNELS);
  assign cmd_index = cmd_in_range ? INDEX_W'(cmd_channel) : '0;
  assign cmd_from_acq = arg0[11];
  assign cmd_code_slot = cmd_from_acq ? handoff_q.code_slot : arg0[23:16];
  assign cmd_len = cmd_from_acq ? handoff_q.code_len : arg1[CHIP_W-1:0];
  assign cmd_early_spacing = arg1[20:16];
  assign cmd_very_early_spacing = arg1[28:24];
  assign cmd_ref_chip = cmd_from_acq ? handoff_q.chip : arg2[31:18];
  assign cmd_ref_frac = cmd_from_acq ? handoff_q.frac : {arg2[17:0], 14'b0};
  assign cmd_doppler = cmd_from_acq ? handoff_q.doppler : cmd_q.args[3];
  assign cmd_ref_time = cmd_from_acq ? handoff_q.ref_time[ARG_W-1:0] : cmd_q.args[4];
  assign cmd_sec_slot = arg1[SEC_SLOT_W-1:0];
  assign cmd_sec_len = arg1[16+:SEC_LEN_W];
  assign cmd_sec_k = arg1[30:28];
  assign cmd_tcoh = arg5[7:0];
  assign cmd_pll_bw = arg5[15:8];
  assign cmd_fll_bw = arg5[23:16];
  assign cmd_dll_bw = arg5[31:24];
  assign cmd_channel_staged = stage_valid && (stage.channel == cmd_channel);
  assign channel_command = (cmd_q.opcode == OP_TRK) || (cmd_q.opcode == OP_RECFG)
      || (cmd_q.opcode == OP_STOP) || (cmd_q.opcode == OP_SYNC);
  assign cmd_protected = channel_command && cmd_in_range && protected_mask[cmd_index];

  assign cmd_code_end = CODE_SPACE_W'({cmd_code_slot, 11'b0}) + CODE_SPACE_W'(cmd_len);
  assign code_bad = (cmd_len == '0) || (cmd_code_end > CODE_SPACE_W'(CODE_SPACE_CHIPS))
      || (cmd_ref_chip >= cmd_len);
  assign spacing_bad = cmd_early_spacing > cmd_very_early_spacing;

  // A BOC lobe ends at a third of a chip, so 3 x d1 must stay below the
  // samples per chip of a BOC(1,1) or TMBOC descriptor. TMBOC also keeps both
  // taps on the BOC(6,1) main lobe, a twelfth of a chip, so 12 x d1 must too.
  assign early_spacing_x3 = {cmd_early_spacing, 1'b0} + (SPACING_W + 2)'(cmd_early_spacing);
  assign early_spacing_x12 = {early_spacing_x3, 2'b00};
  assign trk_spacing_bad = spacing_bad
      || ((cmd_q.desc.modulation inside {MOD_BOC11, MOD_TMBOC})
          && (early_spacing_x3 >= (SPACING_W + 2)'(cmd_q.desc.samples_per_chip)))
      || ((cmd_q.desc.modulation == MOD_TMBOC)
          && (early_spacing_x12 >= (SPACING_W + 4)'(cmd_q.desc.samples_per_chip)));
  assign recfg_spacing_bad = spacing_bad
      || (cmd_view.boc && (early_spacing_x3 >= (SPACING_W + 2)'(cmd_view.samples_per_chip)))
      || (cmd_view.tmboc && (early_spacing_x12 >= (SPACING_W + 4)'(cmd_view.samples_per_chip)));

  assign cmd_sec_end = SEC_SPACE_W'({cmd_sec_slot, 7'b0}) + SEC_SPACE_W'(cmd_sec_len);
  assign sec_code_bad = (cmd_sec_len < SEC_LEN_W'(MIN_SEC_LEN))
      || (cmd_sec_len > SEC_LEN_W'(MAX_SEC_LEN))
      || (cmd_sec_end > SEC_SPACE_W'(SEC_SPACE_BITS)) || (cmd_sec_k == '0);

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

  // TRK checks ahead of the arithmetic, in the specification's order. The
  // descriptor of a TRK from an ACQ result must be the one the ACQ used,
  // because the handoff phase was worked out with its chip rate.
  always_comb begin
    if (cmd_q.desc.samples_per_chip == '0) trk_precheck_status = ACK_BAD_DESCRIPTOR;
    else if (cmd_from_acq && !handoff_found_q) trk_precheck_status = ACK_TAG_NOT_FOUND;
    else if (cmd_from_acq && (handoff_q.desc_index != arg0[10:8]))
      trk_precheck_status = ACK_BAD_DESCRIPTOR;
    else if (code_bad) trk_precheck_status = ACK_BAD_CODE;
    else if (trk_spacing_bad) trk_precheck_status = ACK_BAD_SPACING;
    else if (tcoh_bad) trk_precheck_status = ACK_BAD_TCOH;
    else if (bandwidth_bad) trk_precheck_status = ACK_BAD_BANDWIDTH;
    else trk_precheck_status = ACK_OK;
  end

  // RECFG checks, taken when the channel is free
  always_comb begin
    if (cmd_view.state == CHAN_IDLE) recfg_status = ACK_BAD_STATE;
    else if (recfg_spacing_bad) recfg_status = ACK_BAD_SPACING;
    else if (tcoh_bad) recfg_status = ACK_BAD_TCOH;
    else if (bandwidth_bad) recfg_status = ACK_BAD_BANDWIDTH;
    else if ((cmd_view.state == CHAN_SYNCING) && (cmd_tcoh != cmd_view.tcoh_periods))
      recfg_status = ACK_SYNC_TCOH;
    else if (arg0[8] && !cmd_view.sec_wipe) recfg_status = ACK_NOT_WIPED;
    else if (sync_busy) recfg_status = ACK_BUSY;
    else if (cmd_view.shadow_pending) recfg_status = ACK_OK_REPLACED;
    else recfg_status = ACK_OK;
  end

  // The shadow belongs to the sync while its restart or wipe is pending
  assign sync_busy = cmd_view.sync_phase inside {SYNC_RESTART, SYNC_RESULT, SYNC_WIPE};

  // SYNC checks, taken when the channel is free. A RECFG still pending holds
  // the shadow, so the SYNC is turned away as busy rather than replacing it.
  always_comb begin
    if (cmd_view.state != CHAN_TRACKING) sync_status = ACK_BAD_STATE;
    else if (cmd_view.tcoh_periods != TCOH_W'(1)) sync_status = ACK_SYNC_TCOH;
    else if (sec_code_bad) sync_status = ACK_BAD_CODE;
    else if (tcoh_bad) sync_status = ACK_BAD_TCOH;
    else if (bandwidth_bad) sync_status = ACK_BAD_BANDWIDTH;
    else if (cmd_view.shadow_pending) sync_status = ACK_BUSY;
    else if ((cmd_sec_len > SEC_LEN_W'(SYNC_REGION_ENTRIES)) && long_claim) sync_status = ACK_BUSY;
    else sync_status = ACK_OK;
  end

  // Loop settings check, started in the first EX_CHECK clock of a command
  ppy_chan_mgr_check u_check (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .start        (check_start),
      .len          (check_len),
      .spc          (check_spc),
      .tcoh         (cmd_tcoh),
      .pll_bw       (cmd_pll_bw),
      .fll_bw       (cmd_fll_bw),
      .dll_bw       (cmd_dll_bw),
      .valid        (check_valid),
      .tcoh_bad     (tcoh_bad),
      .bandwidth_bad(bandwidth_bad),
      .tcoh_samples (tcoh_samples)
  );

  // Latch arming, a start still in the stage counts from its start block on
  always_comb begin
    latch_running = running_at_latch;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (stage_valid && (stage.channel == CHAN_W'(c)) && (stage.start_block <= latch_block))
        latch_running[c] = 1'b1;
    end
  end
  assign latch_write_mask = (exec_state == EX_LATCH)
      ? (latch_residual & ~protected_mask & latch_running) : '0;

  // Executor
  assign mgr_host_cmd_ready = core_ready && (exec_state == EX_IDLE);

  // A RECFG also waits for a clock in which no TRK lands, as both write the
  // settings bank RAM. STOP and TRK wait for the cancel register, which holds
  // one sync cancel at a time.
  always_comb begin
    commit_fire = 1'b0;
    if (exec_state == EX_COMMIT && !mgr_host_ack_valid && !trk_retry) begin
      commit_fire = !cmd_protected && !((cmd_q.opcode == OP_RECFG) && land_enable)
          && !(((cmd_q.opcode == OP_STOP) || (cmd_q.opcode == OP_TRK)) && cancel_pending);
    end
  end

  // A TRK held in EX_COMMIT by a pending acknowledgment can see its start block
  // arrive. It then takes a new start block and runs its arithmetic again, so
  // that it never lands after the correlator has read that block.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) start_reachable <= 1'b0;
    else start_reachable <= block_next < start_block_q;
  end

  assign trk_retry = (exec_state == EX_COMMIT) && (cmd_q.opcode == OP_TRK)
      && (status_q == ACK_OK) && !start_reachable;

  assign recfg_write = commit_fire && (cmd_q.opcode == OP_RECFG) && cmd_in_range
      && (status_q == ACK_OK) && ((recfg_status == ACK_OK) || (recfg_status == ACK_OK_REPLACED));
  assign stop_write = commit_fire && (cmd_q.opcode == OP_STOP) && cmd_in_range
      && (status_q == ACK_OK) && (cmd_view.state != CHAN_IDLE);
  assign start_enter = commit_fire && (cmd_q.opcode == OP_TRK) && (status_q == ACK_OK);
  assign sync_write = commit_fire && (cmd_q.opcode == OP_SYNC) && cmd_in_range
      && (status_q == ACK_OK) && (sync_status == ACK_OK);
  assign trk_start = (exec_state == EX_CHECK) && check_valid && !check_start
      && (cmd_q.opcode == OP_TRK) && (trk_precheck_status == ACK_OK);

  assign cmd_write = '{
          recfg: recfg_write,
          stop: stop_write,
          start: start_enter,
          sync: sync_write,
          channel: cmd_channel,
          at_sec_epoch: arg0[8],
          shadow: '{
              very_early_spacing: cmd_very_early_spacing,
              early_spacing: cmd_early_spacing,
              loop: cmd_loop
          },
          sync_sec: '{polarity: 1'b0, wipe: 1'b0, len: cmd_sec_len, slot: cmd_sec_slot},
          sync_k: cmd_sec_k
      };

  // Result table lookup, answered in a later clock
  assign mgr_search_lookup_valid = (exec_state == EX_DECODE) && (cmd_q.opcode == OP_TRK)
      && cmd_in_range && !stage_valid && cmd_from_acq;
  assign mgr_search_lookup_tag = arg2[ACQ_TAG_W-1:0];
  assign mgr_search_lookup_peak = arg2[17:16];

  always_ff @(posedge core_clk) begin
    if (exec_state == EX_LOOKUP && search_mgr_lookup_valid) begin
      handoff_found_q <= search_mgr_lookup_found;
      handoff_q <= search_mgr_lookup;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      exec_state <= EX_IDLE;
      status_q <= ACK_OK;
      check_start <= 1'b0;
      latch_residual <= '0;
    end else begin
      check_start <= 1'b0;
      case (exec_state)
        EX_IDLE: begin
          if (host_mgr_cmd_valid && mgr_host_cmd_ready) exec_state <= EX_DECODE;
        end

        EX_DECODE: begin
          status_q <= ACK_OK;
          case (cmd_q.opcode)
            OP_TRK: begin
              if (!cmd_in_range) begin
                status_q   <= ACK_BAD_CHANNEL;
                exec_state <= EX_COMMIT;
              end else if (!stage_valid) begin
                exec_state  <= cmd_from_acq ? EX_LOOKUP : EX_CHECK;
                check_start <= !cmd_from_acq;
              end
            end
            OP_RECFG, OP_SYNC: begin
              if (!cmd_in_range) begin
                status_q   <= ACK_BAD_CHANNEL;
                exec_state <= EX_COMMIT;
              end else if (!cmd_channel_staged) begin
                exec_state  <= EX_CHECK;
                check_start <= 1'b1;
              end
            end
            OP_STOP: begin
              if (!cmd_in_range) begin
                status_q   <= ACK_BAD_CHANNEL;
                exec_state <= EX_COMMIT;
              end else if (!cmd_channel_staged) begin
                if (cmd_view.state == CHAN_IDLE) status_q <= ACK_BAD_STATE;
                exec_state <= EX_COMMIT;
              end
            end
            OP_LATCH: begin
              latch_residual <= NUM_CHANNELS'({arg1[15:0], arg0});
              exec_state <= EX_LATCH;
            end
            default: begin
              status_q   <= ACK_BAD_OPCODE;
              exec_state <= EX_COMMIT;
            end
          endcase
        end

        EX_CHECK: begin
          if (check_valid && !check_start) begin
            if (cmd_q.opcode == OP_TRK) begin
              status_q   <= trk_precheck_status;
              exec_state <= (trk_precheck_status == ACK_OK) ? EX_TRK : EX_COMMIT;
            end else begin
              exec_state <= EX_COMMIT;
            end
          end
        end

        EX_LOOKUP: begin
          if (search_mgr_lookup_valid) begin
            exec_state  <= EX_CHECK;
            check_start <= 1'b1;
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
          // The retry keeps the check results, as the fields are unchanged
          if (trk_retry) begin
            exec_state <= EX_CHECK;
          end else if (commit_fire) begin
            exec_state <= EX_IDLE;
          end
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

  // Before the first block is announced, block 0 has not started and is the
  // one a LATCH names.
  always_ff @(posedge core_clk) begin
    if (exec_state == EX_DECODE || trk_retry) begin
      start_block_q <= block_now + BLOCK_INDEX_W'(2);
      latch_block <= block_started ? block_next + BLOCK_INDEX_W'(1) : block_next;
      check_len <= (cmd_q.opcode == OP_TRK) ? cmd_len : cmd_view.code_len;
      check_spc <= (cmd_q.opcode == OP_TRK) ? cmd_q.desc.samples_per_chip
          : cmd_view.samples_per_chip;
    end
    if (exec_state == EX_LOOKUP) check_len <= search_mgr_lookup.code_len;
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
      // A descriptor reject was executed by no channel, so it carries generation 0
      if (channel_command && cmd_in_range && status_q != ACK_BAD_DESCRIPTOR)
        mgr_host_ack.generation <= cmd_view.generation;
      case (cmd_q.opcode)
        OP_TRK: begin
          if (status_q == ACK_OK) begin
            mgr_host_ack.generation  <= cmd_view.generation + 1'b1;
            mgr_host_ack.start_block <= start_block_q;
          end
        end
        OP_RECFG: begin
          if (status_q == ACK_OK) mgr_host_ack.status <= recfg_status;
        end
        OP_STOP: begin
          if (stop_write) mgr_host_ack.generation <= cmd_view.generation + 1'b1;
        end
        OP_SYNC: begin
          if (status_q == ACK_OK) mgr_host_ack.status <= sync_status;
        end
        OP_LATCH: mgr_host_ack.status <= ACK_OK;
        default:  ;
      endcase
    end
  end

  // TRK arithmetic
  ppy_chan_mgr_trk u_trk (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .start          (trk_start),
      .doppler        (cmd_doppler),
      .carrier_ratio  (cmd_q.desc.carrier_ratio),
      .chip_rate_word (cmd_q.desc.chip_rate_word),
      .if_word        (cmd_q.desc.if_word),
      .code_len       (cmd_len),
      .ref_chip       (cmd_ref_chip),
      .ref_frac       (cmd_ref_frac),
      .ref_time       (cmd_ref_time),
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
      stage.was_running <= cmd_view.state != CHAN_IDLE;
      stage.start_block <= start_block_q;
      stage.start_block_previous <= start_block_q - BLOCK_INDEX_W'(1);
      stage.settings <= cmd_settings;
      stage.samples_per_chip <= cmd_q.desc.samples_per_chip;
      stage.carrier_freq <= trk_carrier_freq;
      stage.code_rate <= trk_code_rate;
      stage.chip <= trk_chip;
      stage.frac <= trk_frac;
      stage.mask_index <= trk_mask_index;
      stage.generation <= cmd_view.generation + 1'b1;
      stage.task_id <= cmd_view.task_id + 1'b1;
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

endmodule
