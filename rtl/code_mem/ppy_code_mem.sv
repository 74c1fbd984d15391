// Code memory: primary and secondary code tables with the correlator's chip streams
//
// Each table is a one-port RAM shared by the correlator streamers, the search
// read port, the sync read port and host writes. The correlator goes first
// unless a read port was offered the table in this clock, and host writes
// come last. There are two streamer sets: a prime loads the idle set while the
// running slot streams from the other, and the group marked as a slot start
// switches to it. Every group is looked up in the clock it arrives and its
// replica leaves CODE_LATENCY clocks later, without stalls. Every ready is
// a register.
module ppy_code_mem
  import ppy_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    input logic [BOC_MASK_W-1:0] host_code_boc_mask,

    // Correlator
    input  logic                               corr_code_prime_valid,
    input  code_prime_t                        corr_code_prime,
    input  logic                               corr_code_group_valid,
    input  logic                               corr_code_group_start,
    input  code_group_t                        corr_code_group,
    output logic                               code_corr_replica_valid,
    output logic        [SAMPLES_PER_WORD-1:0] code_corr_replica,

    // Search reads of the primary table
    input  logic                      search_code_read_valid = 1'b0,
    output logic                      code_search_read_ready,
    input  logic [PRIMARY_ADDR_W-1:0] search_code_read_addr = '0,
    output logic                      code_search_read_data_valid,
    output logic [        WORD_W-1:0] code_search_read_data,

    // Secondary sync reads
    input  logic                        sync_code_read_valid,
    output logic                        code_sync_read_ready,
    input  logic [SECONDARY_ADDR_W-1:0] sync_code_read_addr,
    output logic                        code_sync_read_data_valid,
    output logic [          WORD_W-1:0] code_sync_read_data,

    // Host table writes
    input  logic        host_code_write_valid,
    output logic        code_host_write_ready,
    input  code_write_t host_code_write
);

  localparam int NUM_SETS = 2;
  localparam int SEC_LOOKUPS = 2;
  localparam int SEC_BEFORE = 0;
  localparam int SEC_AFTER = 1;

  // Table clients in priority order
  localparam int PRIMARY_CLIENTS = 3;
  localparam int PRIMARY_SEARCH = 0;
  localparam int PRIMARY_CORR = 1;
  localparam int PRIMARY_HOST = 2;
  localparam int SECONDARY_CLIENTS = 3;
  localparam int SECONDARY_SYNC = 0;
  localparam int SECONDARY_CORR = 1;
  localparam int SECONDARY_HOST = 2;

  typedef struct packed {
    logic sec_wipe;
    logic sec_polarity;
  } wipe_cfg_t;

  logic                                                      ports_open_q;

  logic                                                      group_valid_s0;
  logic                                                      group_start_s0;
  logic                                                      group_set_s0;
  logic                                                      prime_set;
  logic                                                      active_set_q;
  logic                                                      primed_set_q;
  modulation_e [         NUM_SETS-1:0]                       set_modulation_q;
  wipe_cfg_t   [         NUM_SETS-1:0]                       set_wipe_q;

  logic        [         NUM_SETS-1:0]                       set_prime;
  logic        [         NUM_SETS-1:0]                       set_retire;
  logic        [         NUM_SETS-1:0]                       set_step;
  logic        [         NUM_SETS-1:0][SAMPLES_PER_WORD-1:0] set_code_bits;
  logic        [         NUM_SETS-1:0][     SEC_LOOKUPS-1:0] set_sec_bits;

  logic        [      SEC_LOOKUPS-1:0]                       sec_use_s0;
  logic        [      SEC_LOOKUPS-1:0][       SEC_LEN_W-1:0] sec_position_s0;
  logic        [        SEC_LEN_W-1:0]                       sec_end_s0;
  logic        [ SAMPLES_PER_WORD-1:0]                       code_bits_s0;
  logic        [      SEC_LOOKUPS-1:0]                       sec_bits_s0;
  logic        [ SAMPLES_PER_WORD-1:0]                       mask_bits_s0;
  modulation_e                                               modulation_s0;
  wipe_cfg_t                                                 wipe_before_s0;
  wipe_cfg_t                                                 wipe_after_s0;

  // Primary table port
  logic        [         NUM_SETS-1:0]                       primary_set_request;
  logic        [         NUM_SETS-1:0][  PRIMARY_ADDR_W-1:0] primary_set_addr;
  logic        [         NUM_SETS-1:0]                       primary_set_grant;
  logic                                                      primary_corr_set;
  logic        [  PRIMARY_CLIENTS-1:0]                       primary_request;
  logic        [  PRIMARY_CLIENTS-1:0]                       primary_grant;
  logic                                                      primary_en;
  logic                                                      primary_we;
  logic        [   PRIMARY_ADDR_W-1:0]                       primary_addr;
  logic        [           WORD_W-1:0]                       primary_rdata;

  // Secondary table port
  logic        [         NUM_SETS-1:0]                       secondary_set_request;
  logic        [         NUM_SETS-1:0][SECONDARY_ADDR_W-1:0] secondary_set_addr;
  logic        [         NUM_SETS-1:0]                       secondary_set_grant;
  logic                                                      secondary_corr_set;
  logic        [SECONDARY_CLIENTS-1:0]                       secondary_request;
  logic        [SECONDARY_CLIENTS-1:0]                       secondary_grant;
  logic                                                      secondary_en;
  logic                                                      secondary_we;
  logic        [ SECONDARY_ADDR_W-1:0]                       secondary_addr;
  logic                                                      secondary_in_range;
  logic        [           WORD_W-1:0]                       secondary_rdata;

  logic                                                      host_secondary_high;
  logic                                                      sync_in_range;
  logic                                                      sync_return_q;
  logic                                                      sync_zero_q;
  logic                                                      search_return_q;
  logic                                                      search_ready_q;
  logic                                                      sync_ready_q;
  logic                                                      host_write_done_q;

  // Ports stay closed until the first clock after reset.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) ports_open_q <= 1'b0;
    else ports_open_q <= 1'b1;
  end

  // Streamer set selection
  assign group_valid_s0 = corr_code_group_valid;
  assign group_start_s0 = corr_code_group_valid && corr_code_group_start;
  assign group_set_s0   = group_start_s0 ? primed_set_q : active_set_q;

  // A prime in the clock of a slot start must already avoid the set that
  // this start makes active.
  assign prime_set      = !group_set_s0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      active_set_q <= 1'b0;
      primed_set_q <= 1'b0;
    end else begin
      if (group_start_s0) active_set_q <= primed_set_q;
      if (corr_code_prime_valid) primed_set_q <= prime_set;
    end
  end

  // A wipe can start at a swap epoch inside the slot, so the secondary code
  // streams whenever the slot has one, wiped or not.
  logic sec_stream;

  assign sec_stream = corr_code_prime.cfg.sec_len != '0;

  for (genvar set = 0; set < NUM_SETS; set++) begin : g_set
    assign set_prime[set]  = corr_code_prime_valid && (prime_set == 1'(set));
    assign set_retire[set] = group_start_s0 && (primed_set_q != 1'(set));
    assign set_step[set]   = group_valid_s0 && (group_set_s0 == 1'(set));

    // The wipe setting of the set's last group, for the part of the next
    // group before its epoch. A prime starts it at the slot's opening setting.
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        set_modulation_q[set] <= MOD_BPSK;
        set_wipe_q[set] <= '0;
      end else if (set_prime[set]) begin
        set_modulation_q[set] <= corr_code_prime.cfg.modulation;
        set_wipe_q[set] <= '{
            sec_wipe: corr_code_prime.cfg.sec_wipe,
            sec_polarity: corr_code_prime.cfg.sec_polarity
        };
      end else if (set_step[set]) begin
        set_wipe_q[set] <= wipe_after_s0;
      end
    end

    ppy_code_streamer #(
        .POSITION_W (CHIP_W),
        .ADDR_W     (PRIMARY_ADDR_W),
        .NUM_LOOKUPS(SAMPLES_PER_WORD)
    ) u_primary (
        .clk              (core_clk),
        .rst_n            (core_rst_n),
        .prime_valid      (set_prime[set]),
        .prime_enable     (1'b1),
        .prime_base       ({corr_code_prime.cfg.code_slot, 5'b0}),
        .prime_position   (corr_code_prime.chip),
        .retire           (set_retire[set]),
        .step_valid       (set_step[set]),
        .step_use         ('1),
        .step_position    (corr_code_group.chip),
        .step_end_position(corr_code_group.chip[SAMPLES_PER_WORD-1]),
        .step_bits        (set_code_bits[set]),
        .read_request     (primary_set_request[set]),
        .read_addr        (primary_set_addr[set]),
        .read_grant       (primary_set_grant[set]),
        .read_data        (primary_rdata)
    );

    ppy_code_streamer #(
        .POSITION_W (SEC_LEN_W),
        .ADDR_W     (SECONDARY_ADDR_W),
        .NUM_LOOKUPS(SEC_LOOKUPS)
    ) u_secondary (
        .clk              (core_clk),
        .rst_n            (core_rst_n),
        .prime_valid      (set_prime[set]),
        .prime_enable     (sec_stream),
        .prime_base       ({corr_code_prime.cfg.sec_slot, 1'b0}),
        .prime_position   (corr_code_prime.sec_index),
        .retire           (set_retire[set]),
        .step_valid       (set_step[set]),
        .step_use         (sec_use_s0),
        .step_position    (sec_position_s0),
        .step_end_position(sec_end_s0),
        .step_bits        (set_sec_bits[set]),
        .read_request     (secondary_set_request[set]),
        .read_addr        (secondary_set_addr[set]),
        .read_grant       (secondary_set_grant[set]),
        .read_data        (secondary_rdata)
    );
  end

  // Secondary lookups, the index before the group's epoch and the one from it on
  assign sec_position_s0[SEC_BEFORE] = corr_code_group.sec_index;
  assign sec_position_s0[SEC_AFTER] = corr_code_group.sec_index_next;
  assign sec_use_s0[SEC_BEFORE] = !corr_code_group.wrap_mask[0];
  assign sec_use_s0[SEC_AFTER] = corr_code_group.wrap_mask[SAMPLES_PER_WORD-1];
  assign sec_end_s0 = corr_code_group.wrap_mask[SAMPLES_PER_WORD-1] ?
      corr_code_group.sec_index_next : corr_code_group.sec_index;

  // Group lookup results
  assign code_bits_s0 = set_code_bits[group_set_s0];
  assign sec_bits_s0 = set_sec_bits[group_set_s0];
  assign modulation_s0 = set_modulation_q[group_set_s0];

  // Wipe settings of the group. A group whose epoch lies after its first
  // sample takes the previous group's setting up to the epoch.
  assign wipe_after_s0 = '{
          sec_wipe: corr_code_group.sec_wipe,
          sec_polarity: corr_code_group.sec_polarity
      };
  assign wipe_before_s0 = corr_code_group.wrap_mask[SAMPLES_PER_WORD-1] ?
      set_wipe_q[group_set_s0] : wipe_after_s0;

  for (genvar n = 0; n < SAMPLES_PER_WORD; n++) begin : g_mask
    assign mask_bits_s0[n] = 1'(host_code_boc_mask >> corr_code_group.mask_index[n]);
  end

  ppy_code_replica u_replica (
      .clk               (core_clk),
      .rst_n             (core_rst_n),
      .group_valid_s0    (group_valid_s0),
      .code_bits_s0      (code_bits_s0),
      .sec_before_s0     (sec_bits_s0[SEC_BEFORE]),
      .sec_after_s0      (sec_bits_s0[SEC_AFTER]),
      .wrap_mask_s0      (corr_code_group.wrap_mask),
      .frac_s0           (corr_code_group.frac),
      .mask_bits_s0      (mask_bits_s0),
      .modulation_s0     (modulation_s0),
      .wipe_before_s0    (wipe_before_s0.sec_wipe),
      .polarity_before_s0(wipe_before_s0.sec_polarity),
      .wipe_after_s0     (wipe_after_s0.sec_wipe),
      .polarity_after_s0 (wipe_after_s0.sec_polarity),
      .replica_valid     (code_corr_replica_valid),
      .replica           (code_corr_replica)
  );

  // Primary arbitration. The set being primed goes first because its
  // deadline is the slot start, while the running set always has at least
  // 15 clocks left for its next word.
  assign primary_corr_set = primary_set_request[!active_set_q] ? !active_set_q : active_set_q;

  assign primary_request[PRIMARY_CORR] = |primary_set_request;
  assign primary_request[PRIMARY_SEARCH] = search_ready_q && search_code_read_valid;
  assign primary_request[PRIMARY_HOST] = ports_open_q && host_code_write_valid && !host_write_done_q &&
      !host_code_write.secondary;

  ppy_code_arbiter #(
      .NUM_CLIENTS(PRIMARY_CLIENTS)
  ) u_primary_arbiter (
      .request(primary_request),
      .grant  (primary_grant)
  );

  for (genvar set = 0; set < NUM_SETS; set++) begin : g_primary_grant
    assign primary_set_grant[set] = primary_grant[PRIMARY_CORR] && (primary_corr_set == 1'(set));
  end

  assign primary_en = |primary_grant;
  assign primary_we = primary_grant[PRIMARY_HOST];
  always_comb begin
    if (primary_grant[PRIMARY_CORR]) primary_addr = primary_set_addr[primary_corr_set];
    else if (primary_grant[PRIMARY_SEARCH]) primary_addr = search_code_read_addr;
    else primary_addr = host_code_write.addr;
  end

  ppy_ram_1p #(
      .DEPTH(PRIMARY_WORDS),
      .WIDTH(WORD_W)
  ) u_primary_ram (
      .clk  (core_clk),
      .en   (primary_en),
      .we   (primary_we),
      .addr (primary_addr),
      .wdata(host_code_write.data),
      .rdata(primary_rdata)
  );

  // Secondary arbitration, same set order as the primary table
  assign secondary_corr_set = secondary_set_request[!active_set_q] ? !active_set_q : active_set_q;

  assign secondary_request[SECONDARY_CORR] = |secondary_set_request;
  assign secondary_request[SECONDARY_SYNC] = sync_ready_q && sync_code_read_valid;
  assign secondary_request[SECONDARY_HOST] = ports_open_q && host_code_write_valid &&
      !host_write_done_q && host_code_write.secondary;

  ppy_code_arbiter #(
      .NUM_CLIENTS(SECONDARY_CLIENTS)
  ) u_secondary_arbiter (
      .request(secondary_request),
      .grant  (secondary_grant)
  );

  for (genvar set = 0; set < NUM_SETS; set++) begin : g_secondary_grant
    assign secondary_set_grant[set] = secondary_grant[SECONDARY_CORR] &&
        (secondary_corr_set == 1'(set));
  end

  assign host_secondary_high = (host_code_write.addr[PRIMARY_ADDR_W-1:SECONDARY_ADDR_W] != '0);
  assign sync_in_range = (sync_code_read_addr < SECONDARY_ADDR_W'(SECONDARY_WORDS));

  always_comb begin
    if (secondary_grant[SECONDARY_CORR]) secondary_addr = secondary_set_addr[secondary_corr_set];
    else if (secondary_grant[SECONDARY_SYNC]) secondary_addr = sync_code_read_addr;
    else secondary_addr = host_code_write.addr[SECONDARY_ADDR_W-1:0];
  end

  // Words past the end of the table are not accessed. A host write there is
  // dropped, a sync read there returns zero, and a streamer reads there only
  // for the word after a code that ends the table, which it never uses.
  assign secondary_in_range = (secondary_addr < SECONDARY_ADDR_W'(SECONDARY_WORDS)) &&
      !(secondary_grant[SECONDARY_HOST] && host_secondary_high);
  assign secondary_en = |secondary_grant && secondary_in_range;
  assign secondary_we = secondary_grant[SECONDARY_HOST];

  ppy_ram_1p #(
      .DEPTH(SECONDARY_WORDS),
      .WIDTH(WORD_W)
  ) u_secondary_ram (
      .clk  (core_clk),
      .en   (secondary_en),
      .we   (secondary_we),
      .addr (secondary_addr),
      .wdata(host_code_write.data),
      .rdata(secondary_rdata)
  );

  // Handshakes. The read readies are registers so that no logic of ours sits
  // in the other unit's handshake. A read port is offered its table in the
  // clock after one in which the correlator left it free, and a read taken
  // then goes ahead of the correlator, which delays a streamer fetch by one
  // clock at most. A host write goes into the table in the clock it is
  // granted and is acknowledged from a register in the next clock.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      search_ready_q <= 1'b0;
      sync_ready_q   <= 1'b0;
    end else begin
      search_ready_q <= !primary_request[PRIMARY_CORR];
      sync_ready_q   <= !secondary_request[SECONDARY_CORR];
    end
  end

  assign code_search_read_ready = search_ready_q;
  assign code_sync_read_ready   = sync_ready_q;
  assign code_host_write_ready  = host_write_done_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) host_write_done_q <= 1'b0;
    else host_write_done_q <= primary_grant[PRIMARY_HOST] || secondary_grant[SECONDARY_HOST];
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sync_return_q <= 1'b0;
      sync_zero_q   <= 1'b0;
    end else begin
      sync_return_q <= secondary_grant[SECONDARY_SYNC];
      if (secondary_grant[SECONDARY_SYNC]) sync_zero_q <= !sync_in_range;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) search_return_q <= 1'b0;
    else search_return_q <= primary_grant[PRIMARY_SEARCH];
  end

  assign code_search_read_data_valid = search_return_q;
  assign code_search_read_data       = primary_rdata;

  assign code_sync_read_data_valid   = sync_return_q;
  assign code_sync_read_data         = sync_zero_q ? '0 : secondary_rdata;

endmodule
