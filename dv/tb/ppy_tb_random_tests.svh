// Constrained-random top-level traffic and its functional coverage

typedef enum int {
  KindTrk,
  KindTrkTag,
  KindRecfg,
  KindSync,
  KindStop,
  KindLatch,
  KindAcq,
  KindAbort,
  KindBadOpcode,
  KindQueueFill
} ppy_tb_random_kind_e;

typedef enum int {
  LandAny,
  LandEpoch,
  LandOwnSlot,
  LandSwapSlot,
  LandCapture,
  LandSyncCorrelation
} ppy_tb_random_landing_e;

typedef enum int {
  FaultNone,
  FaultWriteError,
  FaultRingFull,
  FaultCoreReset,
  FaultFeReset
} ppy_tb_random_fault_e;

// What an ACQ of +rate_edges aims at. The end-bin intents refuse one end bin only.
typedef enum int {
  RateInsideHigh,
  RateOutsideHigh,
  RateInsideLow,
  RateOutsideLow,
  RateEndBinHigh,
  RateEndBinLow,
  RateWrapHigh,
  RateWrapLow,
  RateDopplerEdge
} ppy_tb_random_rate_e;

// Bus timing and reader behaviour, drawn once a run
class ppy_tb_random_profile;
  rand int unsigned axil_delay;
  rand int unsigned axil_ready;
  rand int unsigned aw_ready;
  rand int unsigned w_ready;
  rand int unsigned b_latency;
  rand bit          commit_at_b;
  rand int unsigned poll_min;
  rand int unsigned poll_span;
  rand int unsigned ring_log2;
  rand bit          two_bit;
  rand bit          update_records;

  constraint bus {
    axil_delay inside {[0 : 8]};
    axil_ready inside {[15 : 100]};
    aw_ready inside {[10 : 100]};
    w_ready inside {[10 : 100]};
    b_latency dist {
      [0 : 4] :/ 2,
      [5 : 40] :/ 1
    };
  }

  constraint reader {
    poll_min inside {[10 : 200]};
    poll_span inside {[20 : 1500]};
    ring_log2 dist {
      [4 : 5] :/ 1,
      [6 : 8] :/ 3
    };
  }

  function string describe();
    return $sformatf(
        "AXI4-Lite delay %0d ready %0d%%, AXI4 AW %0d%% W %0d%% B latency %0d%s, poll %0d+%0d, ring 2^%0d, %0d-bit samples%s",
        axil_delay, axil_ready, aw_ready, w_ready, b_latency, commit_at_b ? " commit at B" : "",
        poll_min, poll_span, ring_log2, two_bit ? 2 : 4, update_records ? ", UPDATE records" : "");
  endfunction
endclass

// One command of the stream. Fields that a kind does not use are drawn and ignored.
class ppy_tb_random_command;
  int unsigned                         num_channels;

  rand ppy_tb_random_kind_e            kind;
  rand ppy_tb_random_landing_e         landing;
  rand int unsigned                    channel;
  rand bit                             out_of_range;
  rand int unsigned                    fault;
  rand int unsigned                    signal;
  rand bit                             boc_descriptor;
  rand bit                             secondary_epoch;
  rand int unsigned                    d1;
  rand int unsigned                    d2;
  rand int unsigned                    tcoh;
  rand int unsigned                    pll_bw;
  rand int unsigned                    fll_bw;
  rand int unsigned                    dll_bw;
  rand int unsigned                    gap;
  rand int unsigned                    jitter;

  // ACQ
  rand int unsigned                    acq_code;
  rand int unsigned                    spc_code;
  rand int unsigned                    fold_code;
  rand int unsigned                    nnc;
  rand int unsigned                    acq_tcoh;
  rand int unsigned                    bin_count;
  rand bit                             sideband;
  rand bit                             reuse;
  rand bit                             window;
  rand int unsigned                    window_start_percent;
  rand int unsigned                    window_len_percent;

  // SYNC
  rand int unsigned                    sync_class;
  rand int unsigned                    sync_len;
  rand int unsigned                    sync_k;
  rand int unsigned                    sync_slot;

  // TRK from a tag, LATCH, unknown opcodes, queue bursts
  rand int unsigned                    peak;
  rand bit                             stale_tag;
  rand int unsigned                    mask_style;
  rand bit                    [  31:0] mask_low;
  rand bit                    [  15:0] mask_high;
  rand bit                    [   7:0] opcode;
  rand int unsigned                    burst;

  constraint kinds {
    kind dist {
      KindTrk := 12,
      KindTrkTag := 5,
      KindRecfg := 28,
      KindSync := 9,
      KindStop := 4,
      KindLatch := 8,
      KindAcq := 10,
      KindAbort := 3,
      KindBadOpcode := 2,
      KindQueueFill := 2
    };
  }

  constraint channels {
    channel < num_channels;
    out_of_range dist {
      0 := 96,
      1 := 4
    };
  }

  // One field at a time is made illegal; 0 keeps every field legal
  constraint legality {
    fault dist {
      0 := 85,
      [1 : 6] :/ 15
    };
  }

  constraint spacing {
    d2 <= 31;
    (fault == 1) -> d1 > d2;
    (fault != 1) -> d1 <= d2;
  }

  constraint settings {
    tcoh dist {
      1 := 6,
      2 := 2,
      [3 : 4] :/ 1
    };
    pll_bw inside {[16 : 200]};
    fll_bw dist {
      0 := 2,
      [8 : 80] :/ 1
    };
    dll_bw inside {[4 : 60]};
    signal dist {
      0 := 3,
      1 := 3,
      2 := 2,
      3 := 1
    };
    boc_descriptor dist {
      0 := 5,
      1 := 1
    };
    secondary_epoch dist {
      0 := 5,
      1 := 1
    };
  }

  constraint timing {
    landing dist {
      LandAny := 8,
      LandEpoch := 3,
      LandOwnSlot := 3,
      LandSwapSlot := 3,
      LandCapture := 2,
      LandSyncCorrelation := 2
    };
    gap dist {
      [0 : 64] :/ 3,
      [65 : 3000] :/ 2
    };
    jitter inside {[0 : 16]};
  }

  constraint search {
    acq_code dist {
      0 := 4,
      1 := 2,
      2 := 2,
      4 := 1
    };
    spc_code dist {
      [0 : 2] :/ 30,
      3 := 1
    };
    fold_code dist {
      [0 : 2] :/ 30,
      3 := 1
    };
    nnc inside {[1 : 2]};
    acq_tcoh inside {[1 : 2]};
    bin_count inside {[1 : 3]};
    sideband dist {
      0 := 4,
      1 := 1
    };
    reuse dist {
      0 := 3,
      1 := 1
    };
    window dist {
      0 := 3,
      1 := 1
    };
    window_start_percent < 100;
    window_len_percent inside {[1 : 100]};
  }

  constraint sync {
    sync_class dist {
      0 := 4,
      1 := 3,
      2 := 1
    };
    (sync_class == 0) -> sync_len inside {[2 : 20]};
    (sync_class == 1) -> sync_len inside {[21 : 128]};
    (sync_class == 2) -> sync_len inside {[129 : 160]};
    sync_k inside {[1 : 7]};
    (sync_class == 1) -> sync_k <= 2;
    (sync_class == 2) -> sync_k == 1;
    sync_slot inside {[0 : 12]};
  }

  constraint misc {
    peak < 4;
    stale_tag dist {
      0 := 4,
      1 := 1
    };
    mask_style inside {[0 : 2]};
    !(opcode inside {[1 : 7]});
    burst inside {[18 : 36]};
  }

  function string describe();
    return $sformatf("%s ch %0d%s fault %0d land %s", kind.name(), channel,
                     out_of_range ? " (out of range)" : "", fault, landing.name());
  endfunction
endclass

// Cover points of the test plan, sampled by the random test
class ppy_tb_random_coverage;
  localparam int StateIdle = 0;
  localparam int StateTracking = 1;
  localparam int StateSyncing = 2;

  localparam int OutcomeOk = 0;
  localparam int OutcomeReplaced = 1;
  localparam int OutcomeField = 2;
  localparam int OutcomeState = 3;
  localparam int OutcomeSearch = 4;

  localparam int SwapRecfgCode = 0;
  localparam int SwapRecfgSecondary = 1;
  localparam int SwapRestart = 2;
  localparam int SwapWipe = 3;

  localparam int EpochBlockStart = 0;
  localparam int EpochGroupEdge = 1;
  localparam int EpochInsideGroup = 2;
  localparam int EpochTruncating = 3;

  localparam int ResetCore = 0;
  localparam int ResetFrontEnd = 1;

  localparam int ActivityIdle = 0;
  localparam int ActivityTracking = 1;
  localparam int ActivitySyncing = 2;
  localparam int ActivityCapture = 3;
  localparam int ActivitySearch = 4;
  localparam int ActivityBurst = 5;
  localparam int ActivityRegister = 6;

  localparam int RateNearHigh = 0;
  localparam int RateNearLow = 1;
  localparam int RateDopplerLimit = 2;
  localparam int RateInside = 3;
  localparam int RateHigh = 4;
  localparam int RateNegative = 5;
  localparam int RateWrap = 6;

  localparam int BinsNone = 0;
  localparam int BinsSingle = 1;
  localparam int BinsFirst = 2;
  localparam int BinsLast = 3;
  localparam int BinsSeveral = 4;

  localparam int AnswerAccepted = 0;
  localparam int AnswerBusy = 1;
  localparam int AnswerBadRate = 2;
  localparam int AnswerEarlier = 3;

  localparam int LengthShort = 0;
  localparam int LengthMid = 1;
  localparam int Length256 = 2;
  localparam int LengthLong = 3;

  covergroup command_cg with function sample (int opcode, int state, int outcome);
    opcode_cp: coverpoint opcode {
      bins acq = {OP_ACQ};
      bins abort = {OP_ABORT};
      bins trk = {OP_TRK};
      bins sync = {OP_SYNC};
      bins recfg = {OP_RECFG};
      bins stop = {OP_STOP};
      bins latch = {OP_LATCH};
      bins unknown = {0, [8 : 255]};
    }
    state_cp: coverpoint state {
      bins idle = {StateIdle};
      bins tracking = {StateTracking};
      bins syncing = {StateSyncing};
    }
    outcome_cp: coverpoint outcome {
      bins ok = {OutcomeOk};
      bins replaced = {OutcomeReplaced};
      bins field = {OutcomeField};
      bins state = {OutcomeState};
      bins search = {OutcomeSearch};
    }
    opcode_state_outcome: cross opcode_cp, state_cp, outcome_cp;
  endgroup

  covergroup status_cg with function sample (int status);
    status_cp: coverpoint status {
      bins ok = {ACK_OK};
      bins ok_replaced = {ACK_OK_REPLACED};
      bins bad_opcode = {ACK_BAD_OPCODE};
      bins bad_channel = {ACK_BAD_CHANNEL};
      bins bad_descriptor = {ACK_BAD_DESCRIPTOR};
      bins bad_code = {ACK_BAD_CODE};
      bins bad_tcoh = {ACK_BAD_TCOH};
      bins bad_bandwidth = {ACK_BAD_BANDWIDTH};
      bins bad_spacing = {ACK_BAD_SPACING};
      bins bad_ref_time = {ACK_BAD_REF_TIME};
      bins bad_state = {ACK_BAD_STATE};
      bins not_wiped = {ACK_NOT_WIPED};
      bins tag_not_found = {ACK_TAG_NOT_FOUND};
      bins busy = {ACK_BUSY};
      bins sync_tcoh = {ACK_SYNC_TCOH};
      bins bad_rate = {ACK_BAD_RATE};
      bins aborted = {ACK_ABORTED};
      bins capture_error = {ACK_CAPTURE_ERROR};
      bins bad_search = {ACK_BAD_SEARCH};
    }
  endgroup

  covergroup swap_cg with function sample (int kind, int epoch);
    kind_cp: coverpoint kind {
      bins recfg_code = {SwapRecfgCode};
      bins recfg_secondary = {SwapRecfgSecondary};
      bins restart = {SwapRestart};
      bins wipe = {SwapWipe};
    }
    epoch_cp: coverpoint epoch {
      bins block_start = {EpochBlockStart};
      bins group_edge = {EpochGroupEdge};
      bins inside_group = {EpochInsideGroup};
    }
    kind_epoch: cross kind_cp, epoch_cp;
  endgroup

  covergroup truncation_cg with function sample (int kind, bit truncated);
    kind_cp: coverpoint kind {
      bins recfg_code = {SwapRecfgCode};
      bins recfg_secondary = {SwapRecfgSecondary};
      bins restart = {SwapRestart};
      bins wipe = {SwapWipe};
    }
    truncated_cp: coverpoint truncated;
    kind_truncated: cross kind_cp, truncated_cp;
  endgroup

  covergroup settings_cg with function sample (int tcoh_change, int pll_change, int fll_change,
                                               int dll_change);
    tcoh_cp: coverpoint tcoh_change {
      bins down = {-1};
      bins same = {0};
      bins up = {1};
    }
    pll_cp: coverpoint pll_change {
      bins down = {-1};
      bins same = {0};
      bins up = {1};
    }
    fll_cp: coverpoint fll_change {
      bins off = {-2};
      bins down = {-1};
      bins same = {0};
      bins up = {1};
    }
    dll_cp: coverpoint dll_change {
      bins down = {-1};
      bins same = {0};
      bins up = {1};
    }
    tcoh_pll: cross tcoh_cp, pll_cp;
    tcoh_dll: cross tcoh_cp, dll_cp;
  endgroup

  covergroup sync_cg with function sample (int length_class, int k, int outcome);
    length_cp: coverpoint length_class {
      bins short_code = {0};
      bins mid_code = {1};
      bins long_code = {2};
      bins illegal = {3};
    }
    k_cp: coverpoint k {
      bins k[] = {[1 : 7]};
      bins illegal = {0};
    }
    outcome_cp: coverpoint outcome {
      bins accepted = {0};
      bins rejected = {1};
      bins result = {2};
      bins wiped = {3};
    }
    length_k_outcome: cross length_cp, k_cp, outcome_cp;
  endgroup

  covergroup search_cg with function sample (int mode, int fold, int spc, int status);
    mode_cp: coverpoint mode {
      bins plain = {0};
      bins sideband = {1};
      bins window = {2};
      bins reuse = {3};
    }
    fold_cp: coverpoint fold {bins fold[] = {1, 2, 4};}
    spc_cp: coverpoint spc {bins spc[] = {1, 2, 4};}
    status_cp: coverpoint status {
      bins ok = {ACK_OK};
      bins busy = {ACK_BUSY};
      bins bad_state = {ACK_BAD_STATE};
      bins aborted = {ACK_ABORTED};
      bins capture_error = {ACK_CAPTURE_ERROR};
    }
    mode_fold_spc: cross mode_cp, fold_cp, spc_cp;
  endgroup

  covergroup host_cg with function sample (int event_kind);
    event_cp: coverpoint event_kind {
      bins queue_full = {0};
      bins ring_full = {1};
      bins record_drop = {2};
      bins write_error = {3};
      bins writer_restart = {4};
    }
  endgroup

  covergroup reset_cg with function sample (int domain, int activity);
    domain_cp: coverpoint domain {
      bins core = {ResetCore};
      bins front_end = {ResetFrontEnd};
    }
    activity_cp: coverpoint activity {
      bins idle = {ActivityIdle};
      bins tracking = {ActivityTracking};
      bins syncing = {ActivitySyncing};
      bins capture = {ActivityCapture};
      bins search = {ActivitySearch};
      bins record_burst = {ActivityBurst};
      bins register_access = {ActivityRegister};
    }
    domain_activity: cross domain_cp, activity_cp;
  endgroup

  covergroup landing_cg with function sample (int kind, int landing);
    kind_cp: coverpoint kind {
      bins trk = {KindTrk};
      bins trk_tag = {KindTrkTag};
      bins recfg = {KindRecfg};
      bins sync = {KindSync};
      bins stop = {KindStop};
      bins latch = {KindLatch};
      bins acq = {KindAcq};
      bins abort = {KindAbort};
    }
    landing_cp: coverpoint landing {
      bins any = {LandAny};
      bins epoch = {LandEpoch};
      bins own_slot = {LandOwnSlot};
      bins swap_slot = {LandSwapSlot};
      bins capture = {LandCapture};
      bins sync_correlation = {LandSyncCorrelation};
    }
    kind_landing: cross kind_cp, landing_cp;
  endgroup

  // ACQ rate check of +rate_edges
  covergroup rate_cg with function sample (int verdict, int bins_out, int answer);
    verdict_cp: coverpoint verdict {
      bins near_high = {RateNearHigh};
      bins near_low = {RateNearLow};
      bins doppler_limit = {RateDopplerLimit};
      bins inner = {RateInside};
      bins high = {RateHigh};
      bins negative = {RateNegative};
      bins wrap = {RateWrap};
    }
    bins_cp: coverpoint bins_out {
      bins none = {BinsNone};
      bins single = {BinsSingle};
      bins first = {BinsFirst};
      bins last = {BinsLast};
      bins several = {BinsSeveral};
    }
    answer_cp: coverpoint answer {
      bins accepted = {AnswerAccepted};
      bins busy = {AnswerBusy};
      bins bad_rate = {AnswerBadRate};
      bins earlier = {AnswerEarlier};
    }
  endgroup

  // TRKs near the code rate limit len x 2^22, by rate minus the limit
  covergroup trk_limit_cg with function sample (int offset, int length_class, int answer);
    offset_cp: coverpoint offset {
      bins below = {[-64 : -1]};
      bins at_limit = {0};
      bins above = {[1 : 64]};
    }
    length_cp: coverpoint length_class {
      bins short_code = {LengthShort};
      bins mid_code = {LengthMid};
      bins code_256 = {Length256};
      bins long_code = {LengthLong};
    }
    answer_cp: coverpoint answer {
      bins accepted = {AnswerAccepted};
      bins bad_rate = {AnswerBadRate};
      bins earlier = {AnswerEarlier};
    }
  endgroup

  // Dumps that carry the limit as the code rate word after a loop update
  covergroup loop_limit_cg with function sample (int length_class);
    length_cp: coverpoint length_class {
      bins short_code = {LengthShort};
      bins mid_code = {LengthMid};
      bins code_256 = {Length256};
      bins long_code = {LengthLong};
    }
  endgroup

  function new(bit rate_groups = 0);
    command_cg = new();
    status_cg = new();
    swap_cg = new();
    truncation_cg = new();
    settings_cg = new();
    sync_cg = new();
    search_cg = new();
    host_cg = new();
    reset_cg = new();
    landing_cg = new();
    if (rate_groups) begin
      rate_cg = new();
      trk_limit_cg = new();
      loop_limit_cg = new();
    end
  endfunction

  static function int answer_of(int status);
    case (status)
      ACK_OK, ACK_BAD_STATE, ACK_ABORTED, ACK_CAPTURE_ERROR: return AnswerAccepted;
      ACK_BUSY: return AnswerBusy;
      ACK_BAD_RATE: return AnswerBadRate;
      default: return AnswerEarlier;
    endcase
  endfunction

  static function int length_class(int length);
    if (length < 128) return LengthShort;
    if (length < 256) return LengthMid;
    return length == 256 ? Length256 : LengthLong;
  endfunction

  static function int outcome_of(int status);
    case (status)
      ACK_OK: return OutcomeOk;
      ACK_OK_REPLACED: return OutcomeReplaced;
      ACK_BAD_STATE, ACK_BUSY, ACK_NOT_WIPED, ACK_SYNC_TCOH, ACK_TAG_NOT_FOUND: return OutcomeState;
      ACK_ABORTED, ACK_CAPTURE_ERROR, ACK_BAD_SEARCH: return OutcomeSearch;
      default: return OutcomeField;
    endcase
  endfunction

  static function int change(int old_value, int new_value);
    return new_value > old_value ? 1 : (new_value < old_value ? -1 : 0);
  endfunction
endclass

// Random traffic over every channel, the search and the host, with drawn faults
class ppy_tb_test_random extends ppy_tb_search_test;
  localparam int NumCodes = 5;
  localparam int NumSignals = 4;
  localparam int DescBoc = 7;
  localparam int DescZeroRate = 6;
  localparam int SecondaryBits = 2048;

  ppy_tb_random_profile profile;
  ppy_tb_random_coverage coverage;
  ppy_tb_random_fault_e faults[$];
  int unsigned command_count;
  int unsigned drop_blocks;
  int unsigned drop_pushes;
  bit show_commands;
  bit full_waits;

  // Rate limits, drawn only with +rate_edges and from their own generator
  localparam int ShortSlotBase = 5;
  localparam int NumShortCodes = 3;
  localparam int DescRateTrk = 2;
  localparam int DescRateTrkBoc = 4;
  bit rate_edges;
  ppy_tb_rng rate_rng;
  int rate_acq_descriptors[2] = '{0, 1};
  int short_length[NumShortCodes];
  bit short_codes[NumShortCodes][];
  bit [31:0] trk_ratio[2];
  int rate_verdict_of[int];
  int rate_bins_of[int];
  int trk_offset_of[int];
  int trk_length_of[int];
  int limit_gen[int][$];
  int limit_len_queue[int][$];
  int limit_len[int];
  int unsigned rate_acqs;
  int unsigned rate_refusals;
  int unsigned rate_trks;
  int unsigned rate_trks_accepted;
  int unsigned limit_dumps;
  int unsigned clamped_dumps;

  // Codes and the signals on them
  int code_length[NumCodes] = '{256, 256, 512, 1020, 1023};
  bit codes[NumCodes][];
  bit secondary[];
  ppy_tb_signal signals[NumSignals];
  int signal_code[NumSignals] = '{0, 1, 2, 3};

  // Channel state in acknowledgment order, for landing and coverage
  int chan_state[];
  int chan_signal[];
  int chan_tcoh[];
  int chan_pll[];
  int chan_fll[];
  int chan_dll[];
  bit chan_recfg_pending[];
  bit chan_restart_pending[];
  bit chan_result_seen[];
  int chan_sync_class[];
  int chan_sync_k[];
  longint unsigned chan_restart_time[];
  int chan_sync_len[];
  int pushed_signal[int];

  // Invariant bookkeeping
  int last_gen[int][int];
  int unsigned last_overflows[int][int];
  int unsigned overflows_seen;
  bit seen_time[string];
  int unsigned records_processed;
  int unsigned invariant_checks;
  int unsigned core_resets;
  int unsigned fe_resets;
  int unsigned aborts_pushed;
  int unsigned push_refusals;
  int unsigned next_tag;
  longint unsigned last_fe_reset_time;
  longint unsigned abort_push_time[$];
  bit tag_certain[int];
  bit resetting;
  bit generator_done;
  int unsigned faults_injected;
  int unsigned unaddressed_dumps;
  bit addressed[int];

  function new(ppy_tb_env test_env);
    super.new(test_env);
    rate_edges = $test$plusargs("rate_edges");
    if (rate_edges) rate_rng = new(env.seed ^ 64'h4a7e_5eed);
    profile  = new();
    coverage = new(rate_edges);
    command_count = 60;
    void'($value$plusargs("commands=%d", command_count));
    drop_blocks = 0;
    void'($value$plusargs("drop_blocks=%d", drop_blocks));
    drop_pushes = 0;
    void'($value$plusargs("drop_pushes=%d", drop_pushes));
    show_commands = $test$plusargs("show_commands");
    full_waits = $test$plusargs("full_waits");
    parse_faults();
  endfunction

  virtual function longint unsigned cycle_budget();
    return 12_000_000;
  endfunction

  local function void parse_faults();
    string text;
    string part = "";
    if (!$value$plusargs("faults=%s", text)) return;
    text = {text, ","};
    for (int k = 0; k < text.len(); k++) begin
      if (text[k] != ",") begin
        part = {part, string'(text[k])};
        continue;
      end
      case (part)
        "write_error": faults.push_back(FaultWriteError);
        "ring_full": faults.push_back(FaultRingFull);
        "core_reset": faults.push_back(FaultCoreReset);
        "fe_reset": faults.push_back(FaultFeReset);
        "", "none": ;
        default: $error("unknown fault %s in +faults", part);
      endcase
      part = "";
    end
  endfunction

  // Set-up, repeated after a core reset

  local task automatic setup_block();
    setup_search_bands();
    env.set_descriptor(DescBoc, 4, MOD_BOC11, 0, L5ChipRate, 0.7e6, 0.0, L5ChipRate);
    env.set_descriptor(DescZeroRate, 4, MOD_BPSK, 0, 0.0, 0.0, L5Carrier);
    env.set_ctrl(profile.two_bit, profile.update_records);
    env.write_reg(RegIrqMask, 32'h7f);
    for (int n = 0; n < NumCodes; n++) env.load_code(n, codes[n]);
    env.load_secondary(0, secondary);
    set_snapshot_threshold(4);
    if (rate_edges) setup_rate_limits();
  endtask

  local function void clear_mirror();
    int n = env.num_channels;
    chan_state = new[n];
    chan_signal = new[n];
    chan_tcoh = new[n];
    chan_pll = new[n];
    chan_fll = new[n];
    chan_dll = new[n];
    chan_recfg_pending = new[n];
    chan_restart_pending = new[n];
    chan_result_seen = new[n];
    chan_sync_class = new[n];
    chan_sync_k = new[n];
    chan_restart_time = new[n];
    chan_sync_len = new[n];
    foreach (chan_signal[c]) chan_signal[c] = -1;
    pushed_signal.delete();
    last_gen.delete();
    last_overflows.delete();
    overflows_seen = 0;
    seen_time.delete();
    records_processed = 0;
    tag_certain.delete();
    addressed.delete();
    limit_gen.delete();
    limit_len_queue.delete();
    limit_len.delete();
  endfunction

  local function ppy_tb_signal new_signal(int index);
    ppy_tb_signal signal = short_signal(
        codes[signal_code[index]], env.fe.core_time + 64'(rng.below(8192)), real'(rng.range(-900, 900))
    );
    signal.chips_at_zero += real'(rng.below(4)) * 0.0625;
    if (index < 2) begin
      int length = index == 0 ? 20 : 25;
      signal.secondary = new[length];
      foreach (signal.secondary[k]) signal.secondary[k] = secondary[k];
      signal.secondary_offset = int'(rng.below(length));
    end
    return signal;
  endfunction

  task automatic body();
    if (!profile.randomize()) $error("profile randomization failed");
    $display("random: %0d commands, faults %0d, %s", command_count, faults.size(),
             profile.describe());
    env.axil.max_delay = profile.axil_delay;
    env.axil.ready_percent = profile.axil_ready;
    env.memory.aw_ready_percent = profile.aw_ready;
    env.memory.w_ready_percent = profile.w_ready;
    env.memory.max_b_latency = profile.b_latency;
    env.memory.commit_at_b = profile.commit_at_b;
    env.poll_min = profile.poll_min;
    env.poll_span = profile.poll_span;
    if (profile.ring_log2 != env.ring_size_log2) begin
      env.write_reg(RegRingCtrl, 0);
      env.setup_ring(env.ring_base, profile.ring_log2);
    end

    foreach (codes[n]) random_code(codes[n], code_length[n]);
    secondary = new[SecondaryBits];
    foreach (secondary[k]) secondary[k] = rng.below(2) == 1;
    if (rate_edges) draw_rate_setup();
    clear_mirror();
    start_search_reader();
    setup_block();
    foreach (signals[n]) begin
      signals[n] = new_signal(n);
      env.fe.signals.push_back(signals[n]);
    end

    fork
      monitor();
      inject_faults();
    join_none

    // Half the channels start tracking first, so that reconfigurations find work
    for (int n = 0; n < env.num_channels / 2; n++) begin
      ppy_tb_random_command item = new();
      item.num_channels = env.num_channels;
      if (!item.randomize()) continue;
      legalize(item);
      item.kind = KindTrk;
      item.out_of_range = 0;
      item.landing = LandAny;
      item.gap = item.gap % 256;
      issue(item);
    end

    // The stream runs on past its count until every listed fault has gone in, so that each
    // fault meets traffic. With +full_waits it ends at its count and later faults are skipped.
    for (int n = 0; n < command_count || faults_pending(); n++) begin
      ppy_tb_random_command item = new();
      while (resetting) env.core_cycles(100);
      item.num_channels = env.num_channels;
      if (!item.randomize()) begin
        $error("command randomization failed");
        continue;
      end
      issue(item);
    end
    generator_done = 1;
    if (show_commands) $display("random: last command pushed at %0d", env.fe.core_time);
    while (resetting) env.core_cycles(100);
    wait_searches();
    if (show_commands) $display("random: searches done at %0d", env.fe.core_time);
    stop_channels();
  endtask

  local function bit faults_pending();
    return !full_waits && faults_injected < faults.size();
  endfunction

  // Queued ACQs run one after another, so the end waits for every one to finish
  local task automatic wait_searches();
    longint unsigned limit = env.cycle + 4_000_000;
    forever begin
      bit pending = 0;
      foreach (launches[id])
      if (!launches[id].acked ||
          (env.ack_status(launches[id].ack) == ACK_OK && !launches[id].have_record))
        pending = 1;
      if (!pending || env.cycle >= limit) break;
      env.core_cycles(1000);
    end
  endtask

  // STOP every channel the model sees running, so the end of the run is clean
  local task automatic stop_channels();
    bit [31:0] args[6];
    bit [511:0] ack;
    int id;
    env.wait_samples(3 * 1024);
    for (int c = 0; c < env.num_channels; c++) begin
      if (!env.model.cmd_running[c]) continue;
      args = '{default: 0};
      args[0] = 32'(c);
      push(OP_STOP, args, id);
      if (id >= 0) env.wait_ack(id, ack, 2_000_000);
    end
  endtask

  // Command encoding

  local function void word5(ref bit [31:0] args[6], input ppy_tb_random_command item);
    args[5] = common_word5(item.tcoh, item.pll_bw, item.fll_bw, item.dll_bw);
  endfunction

  local function int target_channel(ppy_tb_random_command item);
    if (!item.out_of_range) return int'(item.channel);
    return env.num_channels + int'(item.channel % (64 - env.num_channels));
  endfunction

  local function void trk_explicit(ref bit [31:0] args[6], input ppy_tb_random_command item,
                                   int channel);
    ppy_tb_signal signal = signals[item.signal];
    int slot = signal_code[item.signal];
    int descriptor = item.boc_descriptor ? DescBoc : DescFixed;
    env.trk_args(args, channel, descriptor, signal, slot, item.d1, item.d2, item.tcoh,
                 item.pll_bw, item.fll_bw, item.dll_bw, env.fe.core_time - 1);
    case (item.fault)
      2: args[5][7:0] = 0;
      3: args[2][31:18] = 14'(code_length[slot] + int'(item.jitter));
      4: args[0][10:8] = 3'(DescEmpty);
      5: args[0][10:8] = 3'(DescZeroRate);
      6: args[4] = 32'(env.fe.core_time + 200_000);
      default: ;
    endcase
  endfunction

  local function void trk_tag(ref bit [31:0] args[6], input ppy_tb_random_command item,
                              int channel, output int tag, output bit certain);
    int pending = 0;
    certain = 0;
    tag = int'(next_tag) + 7;
    if (!item.stale_tag && table_entries.size() > 0) begin
      int position = int'(item.peak) % table_entries.size();
      tag = int'(table_entries[position].cfg.tag);
      foreach (launches[id]) if (!launches[id].have_record) pending++;
      certain = position + pending < 4 &&
          record_time(table_entries[position].record) > last_fe_reset_time;
    end else if (item.stale_tag && next_tag > 8) begin
      tag = int'(next_tag) - 8 - int'(item.jitter);
    end
    trk_from_acq_args(args, channel, DescFixed, tag, int'(item.peak), int'(item.d1),
                      int'(item.d2), int'(item.tcoh), int'(item.pll_bw), int'(item.fll_bw),
                      int'(item.dll_bw));
  endfunction

  local function void recfg_args(ref bit [31:0] args[6], input ppy_tb_random_command item,
                                 int channel);
    args = '{default: 0};
    args[0] = {23'd0, item.secondary_epoch, 2'd0, 6'(channel)};
    args[1] = {3'd0, 5'(item.d2), 3'd0, 5'(item.d1), 16'd0};
    word5(args, item);
    case (item.fault)
      2: args[5][7:0] = 0;
      3: args[5] = common_word5(255, 255, 255, 255);
      default: ;
    endcase
  endfunction

  local function void sync_args(ref bit [31:0] args[6], input ppy_tb_random_command item,
                                int channel);
    int length = int'(item.sync_len);
    int k = int'(item.sync_k);
    case (item.fault)
      1: length = item.jitter < 8 ? int'(item.jitter % 2) : 1801 + int'(item.jitter);
      2: k = 0;
      default: ;
    endcase
    args = '{default: 0};
    args[0] = 32'(channel);
    args[1] = {1'b0, 3'(k), 1'b0, 11'(length), 6'd0, 10'(item.sync_slot)};
    word5(args, item);
    case (item.fault)
      3: args[5][7:0] = 0;
      4: args[5] = common_word5(255, 255, 255, 255);
      default: ;
    endcase
  endfunction

  local function void acq_random_args(ref bit [31:0] args[6], input ppy_tb_random_command item,
                                      int tag);
    int slot = int'(item.acq_code);
    int length = code_length[slot];
    int fold = 1 << (item.fold_code % 3);
    int folded = length / fold;
    int window_start = int'(item.window_start_percent) * length / 100;
    int window_len = 1 + (int'(item.window_len_percent) * folded) / 100;
    int descriptor = item.sideband ? DescBoc : DescFixed;
    int spc_code = item.sideband && item.fault == 0 ? 2 : int'(item.spc_code);
    int bin_count = int'(item.bin_count);
    int nnc = int'(item.nnc);
    int tcoh = int'(item.acq_tcoh);
    if (window_len > folded) window_len = folded;

    // Searches run one at a time, so a long one is cut down to keep the queue moving
    while (longint'(tcoh) * length * (1 << spc_code % 4) * nnc * bin_count *
           ((length * (1 << spc_code % 4) / fold + env.num_lanes - 1) / env.num_lanes) > 300_000 &&
           (bin_count > 1 || nnc > 1 || tcoh > 1)) begin
      if (bin_count > 1) bin_count--;
      else if (nnc > 1) nnc--;
      else tcoh--;
    end
    case (item.fault)
      1: bin_count = 0;
      2: nnc = 0;
      3: tcoh = 0;
      4: descriptor = DescEmpty;
      5: window_start = length + int'(item.jitter);
      6: begin
        nnc = 255;
        tcoh = 255;
      end
      default: ;
    endcase
    acq_args(args, tag, descriptor, slot, spc_code, int'(item.fold_code), length, nnc, tcoh,
             doppler_word(-600.0 - 300.0 * real'(item.jitter % 4)), doppler_word(500.0), bin_count,
             item.sideband, item.reuse, item.window || item.fault == 5, window_start, window_len);
  endfunction

  // Rate limits of +rate_edges

  // Short codes and TRK descriptor ratios stay the same for the whole run
  local function void draw_rate_setup();
    short_length[0] = 64;
    short_length[1] = rate_rng.range(65, 255);
    short_length[2] = rate_rng.range(257, 511);
    for (int n = 0; n < NumShortCodes; n++) begin
      short_codes[n] = new[short_length[n]];
      foreach (short_codes[n][k]) short_codes[n][k] = rate_rng.below(2) == 1;
    end
    foreach (trk_ratio[n]) trk_ratio[n] = 32'h8000_0000 | rate_rng.next32();
  endfunction

  // The TRK descriptors carry a large ratio, so that a Doppler word can put the code rate of
  // any short code at its limit
  local task automatic setup_rate_limits();
    write_descriptor(DescRateTrk, 4, MOD_BPSK, 32'h4000_0000, hz_to_word(0.7e6), trk_ratio[0], 0);
    write_descriptor(DescRateTrkBoc, 16, MOD_BOC11, 32'h1000_0000, hz_to_word(-1.1e6),
                     trk_ratio[1], 0);
    foreach (rate_acq_descriptors[n]) draw_acq_descriptor(rate_acq_descriptors[n]);
    for (int n = 0; n < NumShortCodes; n++) env.load_code(ShortSlotBase + n, short_codes[n]);
  endtask

  local task automatic write_descriptor(int index, int samples_per_chip, int modulation,
                                        bit [31:0] chip_rate, bit [31:0] if_word,
                                        bit [31:0] ratio, bit [31:0] subcarrier);
    env.descriptor_spc[index] = samples_per_chip;
    env.write_reg(16'(desc_addr(index, 0)), {22'd0, 2'(modulation), 2'd0, 6'(samples_per_chip)});
    env.write_reg(16'(desc_addr(index, 1)), chip_rate);
    env.write_reg(16'(desc_addr(index, 2)), if_word);
    env.write_reg(16'(desc_addr(index, 3)), ratio);
    env.write_reg(16'(desc_addr(index, 4)), subcarrier);
  endtask

  // Large ratios reach both ends of the rate range. Small ones and 0 leave the Doppler range
  // as the only check that can refuse, which is where a sweep that wraps in 32 bits shows.
  local task automatic draw_acq_descriptor(int index);
    int choices[10] = '{8, 12, 16, 24, 32, 4, 2, 3, 6, 40};
    int samples_per_chip = choices[rate_rng.percent(80) ? rate_rng.below(6) : 6 + rate_rng.below(4)];
    int pick = rate_rng.below(100);
    bit [31:0] ratio;
    if (pick < 15) ratio = 32'hFFFF_FFFF;
    else if (pick < 75) ratio = 32'h8000_0000 | rate_rng.next32();
    else if (pick < 88) ratio = rate_rng.next32() >> (1 + rate_rng.below(7));
    else if (pick < 95) ratio = rate_rng.next32() >> 12;
    else ratio = 0;
    write_descriptor(index, samples_per_chip, rate_rng.percent(25) ? MOD_BOC11 : MOD_BPSK,
                     32'((64'd1 << 32) / samples_per_chip),
                     hz_to_word(real'(rate_rng.range(-2000, 2000)) * 1.0e3), ratio,
                     hz_to_word(real'(rate_rng.range(500, 3000)) * 1.0e3));
  endtask

  // An ACQ descriptor is rewritten only once no ACQ that names it is queued or searching
  local function bit descriptor_busy(int index);
    foreach (launches[id])
    if (launches[id].cfg.descriptor == index && (!launches[id].acked ||
        (env.ack_status(launches[id].ack) == ACK_OK && !launches[id].have_record)))
      return 1;
    return 0;
  endfunction

  // Smallest Doppler word whose product with the ratio, shifted down by 32, is q
  static function bit doppler_for(longint q, bit [31:0] ratio, output longint doppler);
    longint r = longint'({32'd0, ratio});
    longint scaled;
    doppler = 0;
    if (r == 0 || q < -(64'sd1 <<< 31) || q >= (64'sd1 <<< 31)) return 0;
    scaled = q <<< 32;
    doppler = scaled >= 0 ? (scaled + r - 1) / r : scaled / r;
    return doppler >= -(64'sd1 <<< 31) && doppler < (64'sd1 <<< 31) && ((doppler * r) >>> 32) == q;
  endfunction

  static function longint spec_rate(longint doppler, int spc, int decimation, bit [31:0] ratio);
    return (64'sd1 <<< 32) / spc + longint'(decimation) * ((doppler * longint'({32'd0, ratio})) >>> 32);
  endfunction

  static function longint code_limit(int length);
    longint limit = longint'(length) <<< 22;
    return limit > 64'sh7FFF_FFFF ? 64'sh7FFF_FFFF : limit;
  endfunction

  // The ACQ rate check worked out from the fields, bin by bin, with the class of its outcome
  static function bit rate_refused(longint first, longint step, int bin_count, int spc, int decimation,
                                   bit [31:0] ratio, output int verdict, output int bins_out);
    longint lowest_word = -(64'sd1 <<< 31);
    longint highest_word = (64'sd1 <<< 31) - 1;
    longint top = (64'sd1 <<< 33) - 1;
    longint highest = 0;
    longint lowest = top;
    bit wrap = 0;
    bit high = 0;
    bit low = 0;
    bit at_word_limit = 0;
    int refused = 0;
    int first_refused = -1;
    int last_refused = -1;
    for (int b = 0; b < bin_count; b++) begin
      longint doppler = first + longint'(b) * step;
      bit out = 0;
      if (doppler < lowest_word || doppler > highest_word) begin
        wrap = 1;
        out  = 1;
      end else begin
        longint rate = spec_rate(doppler, spc, decimation, ratio);
        if (doppler == lowest_word || doppler == highest_word) at_word_limit = 1;
        if (rate > top) begin
          high = 1;
          out  = 1;
        end else if (rate < 0) begin
          low = 1;
          out = 1;
        end else begin
          if (rate > highest) highest = rate;
          if (rate < lowest) lowest = rate;
        end
      end
      if (out) begin
        refused++;
        if (first_refused < 0) first_refused = b;
        last_refused = b;
      end
    end
    if (wrap) verdict = ppy_tb_random_coverage::RateWrap;
    else if (high) verdict = ppy_tb_random_coverage::RateHigh;
    else if (low) verdict = ppy_tb_random_coverage::RateNegative;
    else if (top - highest < 4 * longint'(decimation)) verdict = ppy_tb_random_coverage::RateNearHigh;
    else if (lowest < 4 * longint'(decimation)) verdict = ppy_tb_random_coverage::RateNearLow;
    else if (at_word_limit) verdict = ppy_tb_random_coverage::RateDopplerLimit;
    else verdict = ppy_tb_random_coverage::RateInside;
    if (refused == 0) bins_out = ppy_tb_random_coverage::BinsNone;
    else if (bin_count == 1) bins_out = ppy_tb_random_coverage::BinsSingle;
    else if (refused == 1 && first_refused == 0) bins_out = ppy_tb_random_coverage::BinsFirst;
    else if (refused == 1 && last_refused == bin_count - 1) bins_out = ppy_tb_random_coverage::BinsLast;
    else bins_out = ppy_tb_random_coverage::BinsSeveral;
    return refused > 0;
  endfunction

  local function ppy_tb_random_rate_e draw_intent();
    int weights[9] = '{15, 12, 14, 12, 14, 12, 6, 5, 10};
    int pick = rate_rng.below(100);
    foreach (weights[n]) begin
      if (pick < weights[n]) return ppy_tb_random_rate_e'(n);
      pick -= weights[n];
    end
    return RateInsideHigh;
  endfunction

  static function bit intent_met(ppy_tb_random_rate_e intent, int verdict, int bins_out);
    bit one_end = bins_out inside {ppy_tb_random_coverage::BinsFirst, ppy_tb_random_coverage::BinsLast};
    case (intent)
      RateInsideHigh: return verdict == ppy_tb_random_coverage::RateNearHigh;
      RateInsideLow: return verdict == ppy_tb_random_coverage::RateNearLow;
      RateOutsideHigh: return verdict == ppy_tb_random_coverage::RateHigh;
      RateOutsideLow: return verdict == ppy_tb_random_coverage::RateNegative;
      RateEndBinHigh: return verdict == ppy_tb_random_coverage::RateHigh && one_end;
      RateEndBinLow: return verdict == ppy_tb_random_coverage::RateNegative && one_end;
      RateWrapHigh, RateWrapLow: return verdict == ppy_tb_random_coverage::RateWrap;
      default: return 1;
    endcase
  endfunction

  // Doppler range for an intent. Rates rise with the Doppler word, so the highest or lowest
  // word is the edge bin, placed first or last at random with the others moving away from it.
  // Inner and outer are the words just inside and just outside the edge, slack and excess
  // steps of the ratio product away from it. With many, a refused range takes up to 255 bins,
  // and some wrapping sweeps run so far past the word range that first + b x step needs up to
  // 40 bits.
  local function bit rate_range(ppy_tb_random_rate_e intent, int spc, int decimation,
                                bit [31:0] ratio, bit many, output longint first,
                                output longint step, output int bin_count);
    longint word_limit = 64'sd1 <<< 31;
    longint base = (64'sd1 <<< 32) / spc;
    longint q_high = decimation > 0 ? ((64'sd1 <<< 33) - 1 - base) / decimation : 0;
    longint q_low = decimation > 0 ? -(base / decimation) : 0;
    int slack = int'(rate_rng.below(4));
    int excess = int'(rate_rng.below(4));
    bit rising = rate_rng.percent(50);
    bit top_edge = 1;
    longint spread = 1 + longint'(rate_rng.below(32'd1 << rate_rng.below(27)));
    longint inner, outer, edge_word, jump;
    first = 0;
    step = 0;
    bin_count = 1 + int'(rate_rng.below(3));
    if (many && !(intent inside {RateInsideHigh, RateInsideLow, RateDopplerEdge}))
      bin_count = 4 + int'(rate_rng.below(252));
    if (decimation == 0) return 0;
    case (intent)
      RateInsideHigh: begin
        if (!doppler_for(q_high + 1 - slack, ratio, inner)) return 0;
        edge_word = inner - 1;
      end
      RateOutsideHigh, RateEndBinHigh: begin
        if (!doppler_for(q_high + 1 + excess, ratio, outer)) return 0;
        edge_word = outer;
        if (intent == RateEndBinHigh) begin
          if (!doppler_for(q_high + 1 - slack, ratio, inner)) return 0;
          if (!many) bin_count = 2 + int'(rate_rng.below(2));
          spread = outer - (inner - 1) + longint'(rate_rng.below(4));
        end
      end
      RateInsideLow: begin
        if (!doppler_for(q_low + slack, ratio, inner)) return 0;
        edge_word = inner;
        top_edge = 0;
      end
      RateOutsideLow, RateEndBinLow: begin
        if (!doppler_for(q_low - excess, ratio, outer)) return 0;
        edge_word = outer - 1;
        top_edge = 0;
        if (intent == RateEndBinLow) begin
          if (!doppler_for(q_low + slack, ratio, inner)) return 0;
          if (!many) bin_count = 2 + int'(rate_rng.below(2));
          spread = inner - edge_word + longint'(rate_rng.below(4));
        end
      end
      RateWrapHigh, RateWrapLow: begin
        // The first word is always a valid one, so the sweep leaves the range at a later bin
        rising = intent == RateWrapHigh;
        top_edge = rising;
        if (many && rate_rng.percent(50)) begin
          longint least = ((64'sd1 <<< 32) + longint'(bin_count) - 2) / longint'(bin_count - 1);
          step = least + longint'(rate_rng.below(32'(word_limit - least)));
          if (!rising) step = -step;
          first = longint'(signed'(rate_rng.next32()));
          return 1;
        end
        jump = rate_rng.percent(50) ? longint'(rate_rng.below(4)) :
            longint'(rate_rng.below(32'd1 << 30));
        if (!many) bin_count = 2 + int'(rate_rng.below(2));
        spread = jump + 1 + (rate_rng.percent(50) ? longint'(rate_rng.below(4)) :
                             longint'(rate_rng.below(32'd1 << rate_rng.below(31))));
        // A long sweep keeps its first word valid
        if (spread * (bin_count - 1) > (64'sd1 <<< 32) + jump)
          spread = jump + 1 + longint'(rate_rng.below(32'(((64'sd1 <<< 32) + jump) /
                                                           (bin_count - 1) - jump)));
        edge_word = rising ? word_limit + jump : -word_limit - 1 - jump;
      end
      default: begin
        top_edge = rate_rng.percent(50);
        edge_word = top_edge ? word_limit - 1 : -word_limit;
      end
    endcase
    if (top_edge == rising) begin
      step  = rising ? spread : -spread;
      first = edge_word - longint'(bin_count - 1) * step;
    end else begin
      step  = rising ? spread : -spread;
      first = edge_word;
    end
    return first >= -word_limit && first < word_limit && step >= -word_limit && step < word_limit;
  endfunction

  // An ACQ whose rates straddle the rate check. With may_rewrite, a free descriptor of the
  // pair first gets new values.
  local task automatic rate_acq(ref bit [31:0] args[6], input ppy_tb_random_command item,
                                int tag, bit may_rewrite);
    int descriptor = rate_acq_descriptors[rate_rng.below(2)];
    if (may_rewrite) begin
      int free[$];
      foreach (rate_acq_descriptors[n])
      if (!descriptor_busy(rate_acq_descriptors[n])) free.push_back(rate_acq_descriptors[n]);
      if (free.size() > 0 && rate_rng.percent(70)) begin
        descriptor = free[rate_rng.below(free.size())];
        draw_acq_descriptor(descriptor);
      end
    end
    rate_acq_fields(args, item, tag, descriptor);
  endtask

  local function void rate_acq_fields(ref bit [31:0] args[6], input ppy_tb_random_command item,
                                      int tag, int descriptor);
    int samples_per_chip = int'(env.model.desc_cfg[descriptor][5:0]);
    bit [31:0] ratio = env.model.desc_ratio[descriptor];
    int slot = int'(item.acq_code);
    int length = code_length[slot];
    int fold_code = int'(item.fold_code % 3);
    int nnc = int'(item.nnc);
    int tcoh = int'(item.acq_tcoh);
    int spc_code = 0;
    int divisors[$];
    longint first = 64'sh7FFF_FFFF;
    longint step = 1;
    int bin_count = 2;
    bit found = 0;
    bit placed = 0;
    ppy_tb_random_rate_e intent = draw_intent();
    bit many = rate_rng.percent(25);
    int window_start;
    int window_len;
    int folded;

    for (int code = 0; code < 3; code++)
    if (samples_per_chip % (1 << code) == 0) divisors.push_back(code);
    if (divisors.size() == 0) divisors.push_back(0);

    // Some intents cannot be reached with this descriptor's ratio, so later attempts change them
    for (int attempt = 0; attempt < 16 && !found; attempt++) begin
      int candidate = many ? 0 : divisors[rate_rng.below(divisors.size())];
      longint try_first, try_step;
      int try_count, verdict, bins_out;
      if (attempt == 8) intent = draw_intent();
      if (attempt == 12) intent = rate_rng.percent(50) ? RateWrapHigh : RateWrapLow;
      if (!rate_range(intent, 1 << candidate, samples_per_chip >> candidate, ratio, many,
                      try_first, try_step, try_count))
        continue;
      void'(rate_refused(try_first, try_step, try_count, 1 << candidate,
                         samples_per_chip >> candidate, ratio, verdict, bins_out));
      found = intent_met(intent, verdict, bins_out);
      if (found || !placed) begin
        spc_code = candidate;
        first = try_first;
        step = try_step;
        bin_count = try_count;
        placed = 1;
      end
    end

    // Searches run one at a time and a capture takes N x D input samples, so both stay short
    if (length % (1 << fold_code) != 0) fold_code = 0;
    while (rate_acq_long(length, 1 << spc_code, 1 << fold_code, tcoh, nnc, bin_count, samples_per_chip))
    begin
      if (nnc > 1) nnc--;
      else if (tcoh > 1) tcoh--;
      else if (slot != 0) begin
        slot = 0;
        length = code_length[0];
      end else break;
    end
    while (tcoh * length * (1 << spc_code) < env.num_lanes + 64) tcoh++;

    folded = length / (1 << fold_code);
    window_start = int'(item.window_start_percent) * length / 100;
    window_len = 1 + (int'(item.window_len_percent) * folded) / 100;
    if (window_len > folded) window_len = folded;

    // Now and then an earlier check fails as well and must decide the status
    if (item.fault != 0 && rate_rng.percent(50))
      case (item.fault)
        1: bin_count = 0;
        2: nnc = 0;
        3: tcoh = 0;
        4: descriptor = DescEmpty;
        5: window_start = length + int'(item.jitter);
        default: begin
          nnc  = 255;
          tcoh = 255;
        end
      endcase
    acq_args(args, tag, descriptor, slot, spc_code, fold_code, length, nnc, tcoh, 32'(first),
             32'(step), bin_count, item.sideband && spc_code == 2, item.reuse,
             item.window || window_start >= length, window_start, window_len);
  endfunction

  local function bit rate_acq_long(int length, int spc, int fold, int tcoh, int nnc, int bin_count,
                                   int samples_per_chip);
    longint samples = longint'(tcoh) * length * spc * nnc;
    longint groups = (length * spc / fold + env.num_lanes - 1) / env.num_lanes;
    return samples * bin_count * groups > 300_000 ||
        longint'(tcoh) * length * nnc * samples_per_chip > 49_152;
  endfunction

  // The model's status for a pushed ACQ against the rate check worked out here, for fields
  // that pass the checks before it. Drawn marks an ACQ aimed at the rate edges.
  local function void note_rate_acq(int id, bit drawn);
    ppy_tb_acq_config cfg;
    int verdict;
    int bins_out;
    int expected;
    bit refused;
    if (id < 0 || !launches.exists(id)) return;
    cfg = launches[id].cfg;
    refused = rate_refused(longint'(signed'(cfg.first_doppler)), longint'(signed'(cfg.step)),
                           int'(cfg.bin_count), int'(cfg.spc()), int'(cfg.decimation()), cfg.ratio,
                           verdict, bins_out);
    rate_verdict_of[id] = verdict;
    rate_bins_of[id] = bins_out;
    if (drawn) rate_acqs++;
    expected = cfg.check_status(env.num_lanes);
    if (show_commands && drawn)
      $display("random: rate ACQ cmd %0d (%s) first %h step %h ratio %h D %0d, verdict %0d, refused bins %0d, model %s",
               id, cfg.describe(), cfg.first_doppler, cfg.step, cfg.ratio, cfg.decimation(),
               verdict, bins_out, status_name(expected));
    if ((expected == ACK_OK && refused) || (expected == ACK_BAD_RATE && !refused))
      $error(
          "ACQ tag %0d (cmd %0d, %s, first %h step %h ratio %h D %0d): the model gives %s, the rate check of the fields %s",
          cfg.tag, id, cfg.describe(), cfg.first_doppler, cfg.step, cfg.ratio, cfg.decimation(),
          status_name(expected), refused ? "refuses it" : "admits it");
  endfunction

  // More ACQs at the rate edges right behind one, so that refusals also meet a full search queue
  local task automatic rate_followers();
    int count = 1 + int'(rate_rng.below(2));
    for (int k = 0; k < count && !resetting; k++) begin
      bit [31:0] args[6];
      int id;
      ppy_tb_random_command other = new();
      other.num_channels = env.num_channels;
      if (!other.randomize()) continue;
      legalize(other);
      rate_acq(args, other, int'(next_tag), 0);
      acq_push(args, id);
      note_rate_acq(id, 1);
      next_tag = (next_tag + 1) % 65536;
    end
  endtask

  // A TRK of a code below 512 chips at or a few LSB from the code rate limit len x 2^22, with a
  // wide DLL so that the loops run into the limit. Some start on a 256-chip signal, which a
  // descriptor without carrier aiding holds at exactly 2^30. The others run on noise with a
  // Doppler word that puts the rate where it is wanted.
  local function void rate_trk(ref bit [31:0] args[6], input ppy_tb_random_command item,
                               int channel, output bit signal_free);
    int pick = int'(rate_rng.below(2 + NumShortCodes));
    int slot = pick < 2 ? pick : ShortSlotBase + pick - 2;
    int length = pick < 2 ? code_length[pick] : short_length[pick-2];
    int descriptor = rate_rng.percent(65) ? DescRateTrk : DescRateTrkBoc;
    int offset;
    int d1 = int'(item.d1);
    int d2 = int'(item.d2);
    int tcoh = int'(item.tcoh);
    longint unsigned reference_time = env.fe.core_time - 1;
    longint doppler;
    int chance = int'(rate_rng.below(100));
    offset = chance < 30 ? 0 : (chance < 75 ? -1 - int'(rate_rng.below(8)) : 1 + int'(rate_rng.below(3)));
    item.dll_bw = 160 + rate_rng.below(96);
    signal_free = !rate_rng.percent(30);
    if (!signal_free) begin
      item.signal = rate_rng.below(2);
      trk_explicit(args, item, channel);
      return;
    end

    if (!limit_doppler(descriptor, length, offset, doppler)) begin
      descriptor = descriptor == DescRateTrk ? DescRateTrkBoc : DescRateTrk;
      if (!limit_doppler(descriptor, length, offset, doppler)) begin
        descriptor = DescRateTrk;
        slot = 0;
        length = code_length[0];
        void'(limit_doppler(descriptor, length, offset, doppler));
      end
    end
    if (descriptor == DescRateTrkBoc && item.fault != 1 && d1 > 5) d1 = d1 % 6;
    case (item.fault)
      2: tcoh = 0;
      6: reference_time = env.fe.core_time + 200_000;
      default: ;
    endcase
    args[0] = {8'd0, 8'(slot), 4'd0, 1'b0, 3'(descriptor), 2'd0, 6'(channel)};
    args[1] = {3'd0, 5'(d2), 3'd0, 5'(d1), 2'd0, 14'(length)};
    args[2] = {14'(rate_rng.below(length)), 18'(rate_rng.below(1 << 18))};
    args[3] = 32'(doppler);
    args[4] = reference_time[31:0];
    args[5] = common_word5(tcoh, int'(item.pll_bw), int'(item.fll_bw), int'(item.dll_bw));
  endfunction

  local function bit limit_doppler(int descriptor, int length, int offset, output longint doppler);
    longint q = code_limit(length) + offset - longint'({32'd0, env.model.desc_chip_rate[descriptor]});
    return doppler_for(q, env.model.desc_ratio[descriptor], doppler);
  endfunction

  local function void note_rate_trk(int id, bit [31:0] args[6]);
    int descriptor = int'(args[0][10:8]);
    longint rate = longint'({32'd0, env.model.desc_chip_rate[descriptor]}) +
        ((longint'(signed'(args[3])) * longint'({32'd0, env.model.desc_ratio[descriptor]})) >>> 32);
    longint offset = rate - code_limit(int'(args[1][13:0]));
    if (id < 0) return;
    trk_offset_of[id] = offset < -1000 ? -1000 : (offset > 1000 ? 1000 : int'(offset));
    trk_length_of[id] = int'(args[1][13:0]);
    rate_trks++;
    if (show_commands)
      $display("random: limit TRK cmd %0d channel %0d len %0d descriptor %0d Doppler %h, rate %h, %0d from the limit",
               id, args[0][5:0], args[1][13:0], descriptor, args[3], rate, offset);
  endfunction

  // Code rate words of the dumps against len x 2^22. A dump flagged first of task names the
  // newest accepted TRK at or before its generation. Records lost to drops or a write error
  // would leave the length unknown, so the watch ends there.
  local function void watch_code_limit(bit [511:0] record);
    int channel = record_channel(record);
    int generation = record_generation(record);
    longint rate = longint'(record[7*64+32+:32]);
    longint limit;
    int length;
    if (channel >= env.num_channels || overflows_seen != 0 || env.write_error_expected) return;
    if (flag(record, FLAG_FIRST_OF_TASK)) begin
      limit_len[channel] = 0;
      while (limit_gen.exists(channel) && limit_gen[channel].size() > 0 &&
             ((generation - limit_gen[channel][0]) & 16'hffff) < 16'h8000) begin
        limit_len[channel] = limit_len_queue[channel][0];
        void'(limit_gen[channel].pop_front());
        void'(limit_len_queue[channel].pop_front());
      end
      return;
    end
    if (!limit_len.exists(channel) || limit_len[channel] == 0) return;
    length = limit_len[channel];
    limit = code_limit(length);
    if (rate > limit)
      $error("%s: code rate word %h above the limit %h of a %0d-chip code", record_name(record),
             rate, limit, length);
    if (length < 512) limit_dumps++;
    if (rate == limit && length < 512) begin
      clamped_dumps++;
      coverage.loop_limit_cg.sample(ppy_tb_random_coverage::length_class(length));
    end
  endfunction

  // Timing of the push

  // Sample offset in a block at which the correlator works on a channel: slot c starts
  // 2 + 136 c clocks after the block is announced
  local function int slot_offset(int channel);
    return (2 + 136 * channel) / 10 + 2;
  endfunction

  local function longint unsigned next_epoch(int channel);
    ppy_tb_signal signal;
    real phase;
    int length;
    if (channel >= env.num_channels || chan_signal[channel] < 0) return 0;
    signal = signals[chan_signal[channel]];
    length = signal.code.size();
    phase = signal.code_phase(env.fe.time_of(env.fe.core_time));
    return env.fe.core_time + 64'(longint'((real'(length) - phase) * 4.0)) + 1;
  endfunction

  local task automatic wait_until(longint unsigned sample_time);
    longint unsigned limit = env.cycle + 20 * 10240;
    while (env.fe.core_time < sample_time && env.cycle < limit && !resetting)
      @(posedge env.fe_vif.clk);
  endtask

  local task automatic wait_offset(int offset);
    longint unsigned now = env.fe.core_time;
    longint unsigned target = 1024 * (now / 1024) + 64'(offset);
    if (target <= now) target += 1024;
    wait_until(target);
  endtask

  local function bit capture_running();
    foreach (launches[id]) if (!launches[id].acked) return 1;
    return 0;
  endfunction

  // A syncing channel can reach its correlation before the landing gives up. Without one the
  // landing would wait its whole limit for nothing, because only the generator pushes SYNCs.
  local function bit correlation_reachable(longint unsigned limit_samples);
    for (int c = 0; c < env.num_channels; c++) begin
      longint unsigned period;
      if (chan_state[c] != ppy_tb_random_coverage::StateSyncing || chan_result_seen[c] ||
          chan_signal[c] < 0)
        continue;
      if (chan_restart_pending[c]) return 1;
      period = 64'(4 * signals[chan_signal[c]].code.size());
      if (chan_restart_time[c] + 64'(chan_sync_k[c] * chan_sync_len[c]) * period <=
          env.fe.core_time + 4096 + limit_samples)
        return 1;
    end
    return 0;
  endfunction

  local function int correlating_channel();
    for (int c = 0; c < env.num_channels; c++) begin
      longint unsigned period;
      if (chan_state[c] != ppy_tb_random_coverage::StateSyncing || chan_restart_pending[c] ||
          chan_result_seen[c] || chan_signal[c] < 0)
        continue;
      period = 64'(4 * signals[chan_signal[c]].code.size());
      if (env.fe.core_time + 4096 >= chan_restart_time[c] + 64'(chan_sync_k[c] * chan_sync_len[c]) * period)
        return c;
    end
    return -1;
  endfunction

  local task automatic land(ppy_tb_random_command item, int channel);
    int jitter = int'(item.jitter) - 8;
    case (item.landing)
      LandEpoch: begin
        longint unsigned epoch = next_epoch(channel);
        if (epoch != 0 && epoch + 64'(jitter) > env.fe.core_time) wait_until(epoch + 64'(jitter));
        else env.wait_samples(item.gap);
      end
      LandOwnSlot: begin
        if (channel < env.num_channels) wait_offset(slot_offset(channel) + jitter / 2);
        else env.wait_samples(item.gap);
      end
      LandSwapSlot: begin
        longint unsigned epoch = next_epoch(channel);
        if (epoch != 0)
          wait_until(1024 * (epoch / 1024 + 1) + 64'(slot_offset(channel) + jitter / 2));
        else env.wait_samples(item.gap);
      end
      // Only the generator pushes ACQs, so an ABORT that finds no capture running would wait
      // for one to its limit. It does so only with +full_waits.
      LandCapture: begin
        longint unsigned limit = env.cycle + 40 * 10240;
        if (capture_running()) env.wait_samples(item.gap % 512);
        else env.wait_samples(item.gap);
        while (full_waits && !capture_running() && env.cycle < limit && launches.size() > 0 &&
               !resetting && item.kind == KindAbort)
          @(posedge env.core_vif.clk);
      end
      LandSyncCorrelation: begin
        longint unsigned limit = env.cycle + 60 * 10240;
        if (!full_waits && !correlation_reachable(60 * 1024)) env.wait_samples(item.gap);
        while (correlating_channel() < 0 && env.cycle < limit && !resetting &&
               (full_waits || correlation_reachable(60 * 1024)))
          env.core_cycles(200);
      end
      default: env.wait_samples(item.gap);
    endcase
  endtask

  // Writes the argument words ahead of the push, so that the push itself lands on time
  local task automatic stage(bit [31:0] args[6]);
    foreach (args[a]) begin
      if (!env.arg_cache_valid || env.arg_cache[a] != args[a])
        env.write_reg(RegCmdArg0 + 16'(4 * a), args[a]);
      env.arg_cache[a] = args[a];
    end
    env.arg_cache_valid = 1;
  endtask

  // Reconfigurations mostly go to a channel that runs
  local function void aim(ppy_tb_random_command item);
    int candidates[$];
    if (!(item.kind inside {KindRecfg, KindSync, KindStop}) || item.out_of_range) return;
    if (env.model.cmd_running[item.channel] || !rng.percent(85)) return;
    for (int c = 0; c < env.num_channels; c++) if (env.model.cmd_running[c]) candidates.push_back(c);
    if (candidates.size() > 0) item.channel = candidates[rng.below(candidates.size())];
  endfunction

  local task automatic issue(ppy_tb_random_command item);
    bit [31:0] args[6];
    int channel;
    int id = -1;
    int tag;
    bit certain;
    bit signal_free = 0;
    bit rate_trk_drawn = 0;
    bit rate_acq_drawn = 0;
    int unsigned resets_before;
    aim(item);
    channel = target_channel(item);
    if (channel < env.num_channels && item.landing == LandSwapSlot && item.kind == KindRecfg &&
        !chan_recfg_pending[channel]) begin
      // A RECFG into the swap slot needs one pending first
      ppy_tb_random_command first = new();
      first.num_channels = env.num_channels;
      if (first.randomize()) begin
        legalize(first);
        first.secondary_epoch = 0;
        first.channel = item.channel;
        first.out_of_range = 0;
        recfg_args(args, first, channel);
        push(OP_RECFG, args, id);
      end
    end

    args = '{default: 0};
    case (item.kind)
      KindTrk: begin
        rate_trk_drawn = rate_edges && rate_rng.percent(60);
        if (rate_trk_drawn) rate_trk(args, item, channel, signal_free);
        else trk_explicit(args, item, channel);
      end
      KindTrkTag: trk_tag(args, item, channel, tag, certain);
      KindRecfg: recfg_args(args, item, channel);
      KindSync: sync_args(args, item, channel);
      KindStop: args[0] = 32'(channel);
      KindLatch: begin
        case (item.mask_style)
          0: args[0] = '1;
          1: args[0] = 32'(1) << (item.channel % 32);
          default: args[0] = item.mask_low;
        endcase
        args[1] = item.mask_style == 0 ? 32'h0000_ffff : {16'd0, item.mask_high};
      end
      KindAcq: begin
        rate_acq_drawn = rate_edges && rate_rng.percent(75);
        if (rate_acq_drawn) rate_acq(args, item, int'(next_tag), 1);
        else acq_random_args(args, item, int'(next_tag));
      end
      KindQueueFill: begin
        queue_fill(item);
        return;
      end
      default: ;
    endcase

    resets_before = core_resets;
    stage(args);
    land(item, channel);
    // A core reset while the arguments were staged leaves them unknown to the block
    if (resetting || core_resets != resets_before) begin
      env.arg_cache_valid = 0;
      return;
    end
    coverage.landing_cg.sample(item.kind, item.landing);
    if (show_commands) $display("random: %s at %0d", item.describe(), env.fe.core_time);
    case (item.kind)
      KindAcq: begin
        acq_push(args, id);
        next_tag = (next_tag + 1) % 65536;
        if (rate_edges) note_rate_acq(id, rate_acq_drawn);
        if (rate_edges && rate_rng.percent(40)) rate_followers();
      end
      KindAbort: begin
        push(OP_ABORT, args, id);
        if (id >= 0) abort_push_time.push_back(env.fe.core_time);
      end
      KindBadOpcode: push(item.opcode, args, id);
      KindTrk: begin
        push(OP_TRK, args, id);
        if (rate_trk_drawn) note_rate_trk(id, args);
      end
      KindTrkTag: begin
        push(OP_TRK, args, id);
        if (id >= 0 && certain) tag_certain[id] = 1;
      end
      KindRecfg: push(OP_RECFG, args, id);
      KindSync: push(OP_SYNC, args, id);
      KindStop: push(OP_STOP, args, id);
      KindLatch: push(OP_LATCH, args, id);
      default: ;
    endcase
    if (id >= 0 && item.kind == KindTrk && !signal_free) pushed_signal[id] = int'(item.signal);
  endtask

  // Dist constraints fix their field before the others, so an inline constraint on such a
  // field cannot be met and the fields are made legal afterwards instead
  local function void legalize(ppy_tb_random_command item);
    int unsigned spare;
    item.fault = 0;
    if (item.d1 > item.d2) begin
      spare = item.d1;
      item.d1 = item.d2;
      item.d2 = spare;
    end
  endfunction

  // Every push may meet a full queue. A refused push must leave STATUS.QUEUE_OVERFLOW set.
  local task automatic push(bit [7:0] opcode, bit [31:0] args[6], output int id);
    int unsigned resets_before = core_resets;
    env.push(opcode, args, id, 1);
    if (id < 0 && !resetting && core_resets == resets_before) note_refusal();
  endtask

  local task automatic note_refusal();
    bit [31:0] data;
    push_refusals++;
    coverage.host_cg.sample(0);
    env.read_reg(RegStatus, data);
    if (!data[StatusQueueOverflow] && !resetting)
      $error("a push was refused and STATUS.QUEUE_OVERFLOW is clear");
    env.write_reg(RegStatus, 32'(1 << StatusQueueOverflow));
  endtask

  local task automatic acq_push(bit [31:0] args[6], output int id);
    int unsigned resets_before = core_resets;
    push_acq(args, id, 1);
    if (id < 0 && !resetting && core_resets == resets_before) note_refusal();
  endtask

  // Back-to-back pushes until the queue refuses one
  local task automatic queue_fill(ppy_tb_random_command item);
    int saved_delay = env.axil.max_delay;
    int refused = 0;
    env.axil.max_delay = 0;
    for (int k = 0; k < int'(item.burst); k++) begin
      bit [31:0] args[6];
      int id;
      int channel = (int'(item.channel) + k) % env.num_channels;
      ppy_tb_random_command other = new();
      other.num_channels = env.num_channels;
      if (!other.randomize()) continue;
      legalize(other);
      other.channel = channel;
      other.out_of_range = 0;
      case (k % 4)
        0: begin
          trk_explicit(args, other, channel);
          push(OP_TRK, args, id);
          if (id >= 0) pushed_signal[id] = int'(other.signal);
        end
        1: begin
          recfg_args(args, other, channel);
          push(OP_RECFG, args, id);
        end
        2: begin
          args = '{default: 0};
          args[0] = '1;
          push(OP_LATCH, args, id);
        end
        default: begin
          bit drawn = rate_edges && rate_rng.percent(50);
          if (drawn) rate_acq(args, other, int'(next_tag), 0);
          else acq_random_args(args, other, int'(next_tag));
          acq_push(args, id);
          if (rate_edges) note_rate_acq(id, drawn);
          next_tag = (next_tag + 1) % 65536;
        end
      endcase
      if (id < 0) refused++;
    end
    env.axil.max_delay = saved_delay;
    $display("random: queue burst of %0d pushes, %0d refused", item.burst, refused);
  endtask

  // Faults

  local task automatic inject_faults();
    foreach (faults[n]) begin
      longint unsigned wait_blocks = 20 + 64'(rng.below(60));
      env.wait_samples(1024 * wait_blocks);
      if (generator_done) return;
      case (faults[n])
        FaultWriteError: write_error();
        FaultRingFull: ring_full();
        FaultCoreReset: core_reset();
        FaultFeReset: fe_reset();
        default: ;
      endcase
      faults_injected++;
    end
  endtask

  local task automatic write_error();
    bit [31:0] data;
    bit [31:0] done_count;
    longint unsigned limit = env.cycle + 2_000_000;
    env.write_error_expected = 1;
    env.memory.error_burst = longint'(env.memory.burst_count) + 1 + longint'(rng.below(4));
    do begin
      env.core_cycles(300);
      env.read_reg(RegStatus, data);
    end while (!data[StatusWriteError] && env.cycle < limit && !resetting);
    if (resetting) return;
    if (!data[StatusWriteError]) begin
      $error("STATUS.WRITE_ERROR never set after an error response");
      return;
    end
    coverage.host_cg.sample(3);
    env.expect_reg(RegRingCtrl, 0, 32'h1);
    env.core_cycles(2000);
    env.read_reg(RegRingDone, done_count);
    env.write_reg(RegStatus, 32'(1 << StatusWriteError));
    env.write_reg(RegIrqStatus, 32'(1 << IrqWriteError));
    env.memory.restart(64'(done_count));
    env.write_reg(RegRingCtrl, 1);
    coverage.host_cg.sample(4);
    $display("random: write error at burst %0d, writer restarted at record %0d",
             env.memory.error_burst, done_count);
  endtask

  // Firmware stops reading until the ring is full and holds it there for about one block, which
  // the 64-record FIFO absorbs. With +drop_blocks the hold lasts that many blocks longer, so
  // channel, SYNC and ACQ records are dropped. The random commands wait from the time every
  // earlier one has its ACK until the record FIFO takes records again. With +drop_pushes that
  // many RECFGs go to running channels while records are dropped, so their ACKs and SWAP
  // records are lost and the model has to follow the channels across them.
  local task automatic ring_full();
    bit [31:0] done_count;
    longint unsigned limit;
    bit full = 0;
    bit dropping = 0;
    int unsigned overflows_before = overflow_records();
    if (drop_blocks > 0) begin
      env.push_lock.get(1);
      all_acknowledged(env.cycle + 40 * 10240, dropping);
      if (!dropping) begin
        env.push_lock.put(1);
        $display("random: commands still unacknowledged, the hold stays short of drops");
      end
    end
    limit = env.cycle + 60 * 10240;
    paused = 1;
    while (env.cycle < limit && !resetting) begin
      env.core_cycles(200);
      env.read_reg(RegRingDone, done_count);
      if (done_count - env.consumed >= (32'd1 << profile.ring_log2)) begin
        full = 1;
        break;
      end
    end
    if (full) begin
      coverage.host_cg.sample(1);
      env.core_cycles(4000 + rng.below(6000));
      if (dropping && drop_pushes > 0) recfg_while_dropping();
      else if (dropping) env.core_cycles(10240 * drop_blocks);
    end
    paused = 0;

    // The record FIFO is still full when the reader resumes, so pushes wait until the OVERFLOW
    // record shows that it took records again, or a few blocks when nothing was dropped
    if (dropping) begin
      longint unsigned settle = env.cycle + 3 * 10240;
      while (overflow_records() == overflows_before && env.cycle < settle && !resetting)
        env.core_cycles(500);
      env.core_cycles(10240);
      env.push_lock.put(1);
    end
    $display("random: reader paused until the ring %s%s", full ? "was full" : "timed out",
             dropping ? $sformatf(", then %0d blocks more", drop_blocks) : "");
  endtask

  // The RECFGs wait until DROP_COUNT shows that the FIFO drops records, then go out a block
  // apart, and the hold ends drop_blocks blocks after it began
  local task automatic recfg_while_dropping();
    longint unsigned limit = env.cycle + 64'(10240 * drop_blocks);
    bit [31:0] drops_at_start;
    bit [31:0] drops;
    env.read_reg(RegDropCount, drops_at_start);
    do begin
      env.core_cycles(1000);
      env.read_reg(RegDropCount, drops);
    end while (drops == drops_at_start && env.cycle < limit && !resetting);
    if (drops == drops_at_start) $display("random: no record dropped, so no RECFG pushed into the stretch");
    for (int k = 0; k < int'(drop_pushes) && drops != drops_at_start && !resetting; k++) begin
      bit [31:0] args[6];
      int channel = drop_target(k);
      int id;
      if (channel < 0) break;
      recfg_same(args, channel);
      env.push(OP_RECFG, args, id, 1, 1);
      $display("random: RECFG of channel %0d pushed while records are dropped (cmd %0d)", channel,
               id);
      env.core_cycles(10240);
    end
    while (env.cycle < limit && !resetting) env.core_cycles(1000);
  endtask

  // A running channel, one with one-period intervals and no sync or shadow first, taking
  // each in turn
  local function int drop_target(int turn);
    int preferred[$];
    int running[$];
    for (int c = 0; c < env.num_channels; c++) begin
      ppy_model_channel channel = env.model.channels[c];
      if (!env.model.cmd_running[c]) continue;
      running.push_back(c);
      if (channel.st.active.tcoh == 1 && channel.sync_state == SYNC_NONE &&
          !channel.st.shadow_pending)
        preferred.push_back(c);
    end
    if (preferred.size() > 0) return preferred[turn % preferred.size()];
    if (running.size() > 0) return running[turn % running.size()];
    return -1;
  endfunction

  // A RECFG that rewrites the channel's settings as they are. All its records may be dropped,
  // and with unchanged settings and intervals of one period the sums and loop updates do not
  // depend on the epoch that the model infers for the swap.
  local function void recfg_same(ref bit [31:0] args[6], input int channel);
    loop_settings_t active = env.model.channels[channel].st.active;
    args = '{default: 0};
    args[0] = 32'(channel);
    args[1] = {3'd0, active.d2, 3'd0, active.d1, 16'd0};
    args[5] = common_word5(int'(active.tcoh), int'(active.pll_bw), int'(active.fll_bw),
                           int'(active.dll_bw));
  endfunction

  local function int unsigned overflow_records();
    return env.type_count.exists(REC_OVERFLOW) ? env.type_count[REC_OVERFLOW] : 0;
  endfunction

  // Every pushed command has its ACK and no capture waits to end, or the limit passed
  local task automatic all_acknowledged(longint unsigned limit, output bit done);
    forever begin
      done = !resetting;
      foreach (env.pushed_opcode[id]) if (!env.acks.exists(id)) done = 0;
      if (done || env.cycle >= limit || resetting) return;
      env.core_cycles(500);
    end
  endtask

  local function int activity();
    if (env.axi_vif.wvalid) return ppy_tb_random_coverage::ActivityBurst;
    if (env.axil_vif.awvalid || env.axil_vif.arvalid)
      return ppy_tb_random_coverage::ActivityRegister;
    if (capture_running()) return ppy_tb_random_coverage::ActivityCapture;
    foreach (launches[id])
    if (launches[id].acked && !launches[id].have_record && env.ack_status(launches[id].ack) == ACK_OK)
      return ppy_tb_random_coverage::ActivitySearch;
    foreach (chan_state[c])
    if (chan_state[c] == ppy_tb_random_coverage::StateSyncing)
      return ppy_tb_random_coverage::ActivitySyncing;
    foreach (chan_state[c])
    if (chan_state[c] == ppy_tb_random_coverage::StateTracking)
      return ppy_tb_random_coverage::ActivityTracking;
    return ppy_tb_random_coverage::ActivityIdle;
  endfunction

  // Core reset in the middle of a record burst or a register access, then the block is set
  // up again from scratch
  local task automatic core_reset();
    longint unsigned limit = env.cycle + 200_000;
    int what;

    // A push is atomic for the model, so the reset waits for the one in progress
    env.push_lock.get(1);
    while (env.cycle < limit && !env.axi_vif.wvalid && !env.axil_vif.awvalid)
      @(posedge env.core_vif.clk);
    what = activity();
    resetting = 1;
    coverage.reset_cg.sample(ppy_tb_random_coverage::ResetCore, what);
    $display("random: core reset at %0d samples during activity %0d", env.fe.core_time, what);
    env.assert_core_reset();
    launches.delete();
    by_tag.delete();
    table_entries.delete();
    search.snap_valid = 0;
    reader_seq_known = 0;
    abort_push_time.delete();
    clear_mirror();
    core_resets++;
    env.core_cycles(30 + rng.below(40));
    env.release_core_reset(1);
    env.push_lock.put(1);
    env.setup_ring(env.ring_base, profile.ring_log2);
    setup_block();
    resetting = 0;
  endtask

  local task automatic fe_reset();
    int what;
    longint unsigned limit = env.cycle + 400_000;
    while (env.cycle < limit && !capture_running() && rng.percent(99)) env.core_cycles(100);
    what = activity();
    coverage.reset_cg.sample(ppy_tb_random_coverage::ResetFrontEnd, what);
    $display("random: front-end reset at %0d samples during activity %0d", env.fe.core_time,
             what);
    front_end_reset();
    last_fe_reset_time = env.fe.core_time;
    fe_resets++;
  endtask

  // Record monitor: channel mirror, invariants and coverage

  static function bit flag(bit [511:0] record, int position);
    return ((record_flags(record) >> position) & 1) == 1;
  endfunction

  local task automatic monitor();
    forever begin
      @(env.record_seen);
      if (records_processed > env.records.size()) records_processed = 0;
      while (records_processed < env.records.size()) begin
        observe(env.records[records_processed]);
        records_processed++;
      end
    end
  endtask

  local function void observe(bit [511:0] record);
    int kind = record_type(record);
    int channel = record_channel(record);
    case (kind)
      REC_ACK: observe_ack(record);
      REC_SWAP: observe_swap(record);
      REC_SYNC: begin
        if (channel < env.num_channels && chan_state[channel] == ppy_tb_random_coverage::StateSyncing) begin
          chan_result_seen[channel] = 1;
          coverage.sync_cg.sample(chan_sync_class[channel], chan_sync_k[channel], 2);
        end
      end
      REC_DUMP: begin
        if (channel < env.num_channels && flag(record, FLAG_WIPED) &&
            chan_state[channel] == ppy_tb_random_coverage::StateSyncing && chan_result_seen[channel]) begin
          chan_state[channel] = ppy_tb_random_coverage::StateTracking;
          coverage.sync_cg.sample(chan_sync_class[channel], chan_sync_k[channel], 3);
        end
        if (channel < env.num_channels && !addressed.exists(channel)) unaddressed_dumps++;
        if (rate_edges) watch_code_limit(record);
      end
      REC_OVERFLOW: begin
        coverage.host_cg.sample(2);
        overflows_seen++;
      end
      default: ;
    endcase
    if (kind inside {REC_DUMP, REC_SWAP, REC_LATCH}) check_generation(record);
  endfunction

  // Records of one source keep their order, so per channel and type the generation never
  // goes back, a SWAP raises it, a dump flagged first of generation opens a new one and
  // no record repeats a sample time. Across an OVERFLOW record the dump that opened a
  // generation may be among the dropped ones.
  local function void check_generation(bit [511:0] record);
    int kind = record_type(record);
    int channel = record_channel(record);
    int generation = record_generation(record);
    bit first = flag(record, FLAG_FIRST_OF_GEN);
    bit across_drop = last_overflows.exists(channel) && last_overflows[channel].exists(kind) &&
        last_overflows[channel][kind] != overflows_seen;
    string key = $sformatf("%0d/%0d/%0d", kind, channel, record_time(record));
    invariant_checks++;
    if (seen_time.exists(key)) $error("invariant: %s repeats an earlier record", record_name(record));
    seen_time[key] = 1;
    if (last_gen.exists(channel) && last_gen[channel].exists(kind)) begin
      int previous = last_gen[channel][kind];
      int step = (generation - previous) & 16'hffff;
      if (step >= 16'h8000)
        $error("invariant: %s after generation %0d of the same source", record_name(record),
               previous);
      if (kind == REC_SWAP && step == 0)
        $error("invariant: %s does not raise the generation", record_name(record));
      if (kind == REC_DUMP && step != 0 && !first && !across_drop)
        $error("invariant: %s opens generation %0d without the first-of-generation flag",
               record_name(record), generation);
      if (kind == REC_DUMP && step == 0 && first)
        $error("invariant: %s is flagged first of generation %0d twice", record_name(record),
               generation);
    end
    last_gen[channel][kind] = generation;
    last_overflows[channel][kind] = overflows_seen;
  endfunction

  local function void observe_ack(bit [511:0] record);
    int id = int'(record[2*64+:16]);
    int opcode = int'(record[2*64+16+:8]);
    int status = int'(record[2*64+24+:8]);
    int channel = record_channel(record);
    int state = ppy_tb_random_coverage::StateIdle;
    bit [31:0] args[6];
    bit known = env.model.commands.exists(id);
    if (known) foreach (args[a]) args[a] = env.model.commands[id].args[a];
    if (opcode inside {OP_TRK, OP_RECFG, OP_STOP, OP_SYNC} && channel < env.num_channels)
      state = chan_state[channel];
    coverage.command_cg.sample(opcode, state, ppy_tb_random_coverage::outcome_of(status));
    coverage.status_cg.sample(status);

    if (opcode == OP_TRK && status == ACK_TAG_NOT_FOUND && tag_certain.exists(id))
      $error("TRK (cmd %0d) from a tag that the result table held was acknowledged TAG_NOT_FOUND",
             id);

    if (opcode == OP_SYNC) begin
      int length = int'(args[1][26:16]);
      int length_class = length < 2 || length > 1800 ? 3 : (length <= 20 ? 0 : (length <= 128 ? 1 : 2));
      coverage.sync_cg.sample(length_class, int'(args[1][30:28]), status == ACK_OK ? 0 : 1);
      if (status == ACK_OK && channel < env.num_channels) begin
        chan_state[channel] = ppy_tb_random_coverage::StateSyncing;
        chan_restart_pending[channel] = 1;
        chan_result_seen[channel] = 0;
        chan_sync_class[channel] = length_class;
        chan_sync_k[channel] = int'(args[1][30:28]);
        chan_sync_len[channel] = length;
      end
    end

    if (opcode == OP_ACQ && launches.exists(id)) begin
      ppy_tb_acq_config cfg = launches[id].cfg;
      int mode = cfg.reuse ? 3 : (cfg.sideband ? 1 : (cfg.window ? 2 : 0));
      if (cfg.check_status(env.num_lanes) == ACK_OK)
        coverage.search_cg.sample(mode, 1 << cfg.fold_code, 1 << cfg.spc_code, status);
      if (rate_verdict_of.exists(id)) begin
        coverage.rate_cg.sample(rate_verdict_of[id], rate_bins_of[id],
                                ppy_tb_random_coverage::answer_of(status));
        if (status == ACK_BAD_RATE) rate_refusals++;
      end
    end

    if (opcode == OP_TRK && trk_offset_of.exists(id)) begin
      coverage.trk_limit_cg.sample(trk_offset_of[id], ppy_tb_random_coverage::length_class(
                                   trk_length_of[id]), ppy_tb_random_coverage::answer_of(status));
      if (status == ACK_OK) rate_trks_accepted++;
    end
    if (rate_edges && opcode == OP_TRK && status == ACK_OK && channel < env.num_channels) begin
      limit_gen[channel].push_back(record_generation(record));
      limit_len_queue[channel].push_back(int'(args[1][13:0]));
    end

    if (channel >= env.num_channels || !(status inside {ACK_OK, ACK_OK_REPLACED})) return;
    if (opcode inside {OP_RECFG, OP_SYNC}) addressed[channel] = 1;
    case (opcode)
      OP_TRK: begin
        if (status == ACK_OK) addressed.delete(channel);
        chan_state[channel] = ppy_tb_random_coverage::StateTracking;
        chan_signal[channel] = pushed_signal.exists(id) ? pushed_signal[id] : -1;
        chan_recfg_pending[channel] = 0;
        chan_restart_pending[channel] = 0;
        chan_tcoh[channel] = int'(args[5][7:0]);
        chan_pll[channel] = int'(args[5][15:8]);
        chan_fll[channel] = int'(args[5][23:16]);
        chan_dll[channel] = int'(args[5][31:24]);
      end
      OP_STOP: begin
        chan_state[channel] = ppy_tb_random_coverage::StateIdle;
        chan_recfg_pending[channel] = 0;
        chan_restart_pending[channel] = 0;
      end
      OP_RECFG: begin
        int fll = int'(args[5][23:16]);
        int fll_change = fll == 0 && chan_fll[channel] != 0 ? -2 :
            ppy_tb_random_coverage::change(chan_fll[channel], fll);
        coverage.settings_cg.sample(ppy_tb_random_coverage::change(chan_tcoh[channel], int'(
                                    args[5][7:0])), ppy_tb_random_coverage::change(
                                    chan_pll[channel], int'(args[5][15:8])), fll_change,
                                    ppy_tb_random_coverage::change(chan_dll[channel], int'(
                                    args[5][31:24])));
        chan_recfg_pending[channel] = 1;
        chan_tcoh[channel] = int'(args[5][7:0]);
        chan_pll[channel] = int'(args[5][15:8]);
        chan_fll[channel] = fll;
        chan_dll[channel] = int'(args[5][31:24]);
      end
      default: ;
    endcase
  endfunction

  local function void observe_swap(bit [511:0] record);
    int channel = record_channel(record);
    longint unsigned t = record_time(record);
    int kind;
    int epoch = t % 1024 == 0 ? ppy_tb_random_coverage::EpochBlockStart :
        (t % 8 == 0 ? ppy_tb_random_coverage::EpochGroupEdge :
         ppy_tb_random_coverage::EpochInsideGroup);
    bit truncated = 0;
    if (channel >= env.num_channels) return;
    if (chan_state[channel] == ppy_tb_random_coverage::StateSyncing && chan_restart_pending[channel]) begin
      kind = ppy_tb_random_coverage::SwapRestart;
      chan_restart_pending[channel] = 0;
      chan_restart_time[channel] = t;
    end else if (chan_state[channel] == ppy_tb_random_coverage::StateSyncing &&
                 chan_result_seen[channel] && record[2*64+4]) begin
      kind = ppy_tb_random_coverage::SwapWipe;
    end else begin
      kind = record[2*64+4] ? ppy_tb_random_coverage::SwapRecfgSecondary :
          ppy_tb_random_coverage::SwapRecfgCode;
      chan_recfg_pending[channel] = 0;
    end
    if (env.dumps.exists(channel))
      foreach (env.dumps[channel][n])
      if (record_time(env.dumps[channel][n]) == t &&
          flag(env.dumps[channel][n], FLAG_TRUNCATED))
        truncated = 1;
    coverage.swap_cg.sample(kind, epoch);
    coverage.truncation_cg.sample(kind, truncated);
  endfunction

  // ACQ acknowledgments: the field checks decide exactly, and an ACQ that passes them may only
  // be refused for what the run did around it
  local function void check_acq_acks();
    foreach (launches[id]) begin
      ppy_tb_acq_launch launch = launches[id];
      int expected = launch.cfg.check_status(env.num_lanes);
      int status;
      bit aborted = 0;
      if (!launch.acked) continue;
      status = env.ack_status(launch.ack);
      foreach (abort_push_time[n]) if (abort_push_time[n] + TIME_SLACK >= launch.push_time) aborted = 1;
      if (expected != ACK_OK) begin
        if (status != expected)
          $error("ACQ tag %0d (cmd %0d, %s): status %s, the field checks give %s", launch.cfg.tag,
                 id, launch.cfg.describe(), status_name(status), status_name(expected));
        continue;
      end
      case (status)
        ACK_OK, ACK_BUSY: ;
        ACK_BAD_STATE:
        if (!launch.cfg.reuse)
          $error("ACQ tag %0d (cmd %0d) without reuse acknowledged BAD_STATE", launch.cfg.tag, id);
        ACK_ABORTED:
        if (!aborted)
          $error("ACQ tag %0d (cmd %0d) acknowledged ABORTED with no ABORT after it",
                 launch.cfg.tag, id);
        ACK_CAPTURE_ERROR:
        if (fe_resets == 0 && !env.fe.pending_gap)
          $error("ACQ tag %0d (cmd %0d) acknowledged CAPTURE_ERROR with no gap or front-end reset",
                 launch.cfg.tag, id);
        default:
        $error("ACQ tag %0d (cmd %0d): status %s for fields that pass every check",
               launch.cfg.tag, id, status_name(status));
      endcase
    end
  endfunction

  virtual function void after_finish();
    bit lossy = env.overflow_total != 0 || env.write_error_expected;
    check_acq_acks();
    if (!full_waits && faults_injected != faults.size())
      $error("%0d of the %0d listed faults were injected", faults_injected, faults.size());
    if (lossy) $display("search: records were dropped, so ACQ records are checked where read");
    else super.after_finish();
    $display(
        "random: %0d invariant checks on channel records, %0d dumps of tasks that no RECFG or SYNC addressed",
        invariant_checks, unaddressed_dumps);
    $display("random: %0d core resets, %0d front-end resets, %0d aborts, %0d pushes refused",
             core_resets, fe_resets, abort_push_time.size(), push_refusals);
    if (rate_edges) begin
      $display(
          "random: %0d ACQs at the rate edges, %0d refused BAD_RATE; %0d TRKs near the code rate limit, %0d accepted; %0d of %0d later dumps of short codes at the limit",
          rate_acqs, rate_refusals, rate_trks, rate_trks_accepted, clamped_dumps, limit_dumps);
      if (rate_acqs == 0) $error("+rate_edges pushed no ACQ at the rate edges");
      if (rate_trks_accepted > 0 && !lossy && clamped_dumps == 0)
        $error("no dump of a short code carries the code rate limit, so the loops never met it");
    end
    // A run that pushes into a drop stretch is there to lose ACKs and SWAPs, so one that lost
    // neither has missed its purpose
    if (drop_pushes > 0) begin
      $display("random: %0d ACKs and %0d SWAP records dropped and followed by the model",
               env.model.acks_lost(), env.model.swaps_inferred());
      if (env.model.acks_lost() == 0 || env.model.swaps_inferred() == 0)
        $error("the drop stretch lost no ACK or no SWAP record, so the run checks neither");
    end
  endfunction
endclass

function automatic ppy_tb_test make_random_test(string name, ppy_tb_env env);
  ppy_tb_test_random random;
  if (name != "random") return null;
  random = new(env);
  return random;
endfunction
