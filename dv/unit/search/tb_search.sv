// Search unit testbench, driven by the steps the reference writes
module tb_search #(
    parameter int NUM_LANES = 64
);
  import ppy_pkg::*;
  import ppy_search_pkg::*;

  localparam int MAX_STEPS = 512;
  localparam int MAX_SNAPS = 96;
  localparam int WATCHDOG = 4_000_000;
  localparam int LOOKUP_OPCODE = 9;
  localparam int GAP_OPCODE = 10;
  localparam int RESET_OPCODE = 11;
  localparam int ABORT_ID_BASE = 1000;
  localparam int IDLE_CLOCKS = 2000;

  logic core_clk = 1'b0;
  logic core_rst_n = 1'b1;
  always #1 core_clk = !core_clk;

  logic host_search_cmd_valid = 1'b0;
  logic search_host_cmd_ready;
  cmd_t host_search_cmd = '0;
  logic search_host_ack_valid;
  logic host_search_ack_ready = 1'b1;
  ack_t search_host_ack;
  logic search_host_record_valid;
  logic host_search_record_ready = 1'b1;
  record_t search_host_record;
  logic search_host_snapshot_valid;
  logic search_host_acq_done;
  logic search_ingress_capture_start;
  capture_cfg_t search_ingress_capture_cfg;
  logic search_ingress_capture_abort;
  logic ingress_search_capture_started = 1'b0;
  sample_time_t ingress_search_capture_s0 = '0;
  logic ingress_search_snap_valid = 1'b0;
  logic [WORD_W-1:0] ingress_search_snap_data = '0;
  logic ingress_search_capture_done = 1'b0;
  logic ingress_search_capture_aborted = 1'b0;
  logic ingress_search_gap = 1'b0;
  logic search_code_read_valid;
  logic code_search_read_ready;
  logic [PRIMARY_ADDR_W-1:0] search_code_read_addr;
  logic code_search_read_data_valid;
  logic [WORD_W-1:0] code_search_read_data;
  logic host_code_write_valid = 1'b0;
  logic code_host_write_ready;
  code_write_t host_code_write = '0;
  logic code_corr_replica_valid;
  logic [SAMPLES_PER_WORD-1:0] code_corr_replica;
  logic code_sync_read_ready;
  logic code_sync_read_data_valid;
  logic [WORD_W-1:0] code_sync_read_data;
  logic mgr_search_lookup_valid = 1'b0;
  logic [ACQ_TAG_W-1:0] mgr_search_lookup_tag = '0;
  logic [1:0] mgr_search_lookup_peak = '0;
  logic search_mgr_lookup_valid;
  logic search_mgr_lookup_found;
  acq_handoff_t search_mgr_lookup;

  logic corr_code_prime_valid = 1'b0;
  code_prime_t corr_code_prime = '0;
  logic corr_code_group_valid = 1'b0;
  logic corr_code_group_start = 1'b0;
  code_group_t corr_code_group = '0;

  ppy_search #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .host_search_threshold(16'd4),
      .*
  );

  ppy_code_mem u_code_mem (
      .core_clk                   (core_clk),
      .core_rst_n                 (core_rst_n),
      .host_code_boc_mask         ('0),
      .corr_code_prime_valid      (corr_code_prime_valid),
      .corr_code_prime            (corr_code_prime),
      .corr_code_group_valid      (corr_code_group_valid),
      .corr_code_group_start      (corr_code_group_start),
      .corr_code_group            (corr_code_group),
      .code_corr_replica_valid    (code_corr_replica_valid),
      .code_corr_replica          (code_corr_replica),
      .search_code_read_valid     (search_code_read_valid),
      .code_search_read_ready     (code_search_read_ready),
      .search_code_read_addr      (search_code_read_addr),
      .code_search_read_data_valid(code_search_read_data_valid),
      .code_search_read_data      (code_search_read_data),
      .sync_code_read_valid       (1'b0),
      .code_sync_read_ready       (code_sync_read_ready),
      .sync_code_read_addr        ('0),
      .code_sync_read_data_valid  (code_sync_read_data_valid),
      .code_sync_read_data        (code_sync_read_data),
      .host_code_write_valid      (host_code_write_valid),
      .code_host_write_ready      (code_host_write_ready),
      .host_code_write            (host_code_write)
  );

  // Tracking load on the code memory. The correlator's slot schedule is
  // played throughout: a prime of the next slot's code 12 clocks before each
  // slot start, then 132 groups at just under half a chip a sample, the
  // fastest code the correlator takes, so its streamers read the primary
  // table as often as they ever do. Each slot starts at a new random chip.
  localparam int SLOT_CLOCKS = 136;
  localparam int SLOT_GROUPS = 132;
  localparam int PRIME_CLOCK = SLOT_CLOCKS - 12;
  localparam int LOAD_CODE_SLOT = 200;
  localparam int LOAD_CODE_LEN = 10230;
  localparam int LOAD_STEP = 32'h0000_7D70;  // 0.49 chip in 16 fraction bits

  int slot_clock;
  bit load_running;
  longint load_position;
  longint primed_position;

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slot_clock <= PRIME_CLOCK;
      load_running <= 1'b0;
      corr_code_prime_valid <= 1'b0;
      corr_code_group_valid <= 1'b0;
      corr_code_group_start <= 1'b0;
    end else begin
      corr_code_prime_valid <= 1'b0;
      corr_code_group_valid <= 1'b0;
      corr_code_group_start <= 1'b0;
      if (slot_clock == PRIME_CLOCK) begin
        primed_position = longint'($urandom_range(LOAD_CODE_LEN - 1)) << 16;
        corr_code_prime_valid <= 1'b1;
        corr_code_prime <= '{
            sec_index: '0,
            chip: CHIP_W'(primed_position >> 16),
            cfg: '{
                sec_polarity: 1'b0,
                sec_wipe: 1'b0,
                sec_len: '0,
                sec_slot: '0,
                modulation: MOD_BPSK,
                code_len: CHIP_W'(LOAD_CODE_LEN),
                code_slot: CODE_SLOT_W'(LOAD_CODE_SLOT)
            }
        };
      end
      // After a reset the first group is a slot start
      if (slot_clock < SLOT_GROUPS && (load_running || slot_clock == 0)) begin
        code_group_t group;
        longint position;
        group = '0;
        position = (slot_clock == 0) ? primed_position : load_position;
        for (int n = 0; n < SAMPLES_PER_WORD; n++) begin
          group.chip[n] = CHIP_W'(((position + longint'(n) * LOAD_STEP) >> 16) % LOAD_CODE_LEN);
        end
        load_position <= position + SAMPLES_PER_WORD * LOAD_STEP;
        corr_code_group_valid <= 1'b1;
        corr_code_group_start <= slot_clock == 0;
        corr_code_group <= group;
        load_running <= 1'b1;
      end
      slot_clock <= (slot_clock == SLOT_CLOCKS - 1) ? 0 : slot_clock + 1;
    end
  end

  // Steps
  string step_name[MAX_STEPS];
  int step_opcode[MAX_STEPS];
  logic [31:0] step_args[MAX_STEPS][NUM_ARGS];
  int step_spc_in[MAX_STEPS];
  int step_modulation[MAX_STEPS];
  logic [31:0] step_ratio[MAX_STEPS];
  logic [31:0] step_subcarrier[MAX_STEPS];
  int step_snap[MAX_STEPS];
  string step_event[MAX_STEPS];
  int step_delay[MAX_STEPS];
  int step_count;

  logic [WORD_W-1:0] snap_words[MAX_SNAPS][$];
  string name_of_cmd[int];
  string name_of_tag[int];
  int snap_of_tag[int];
  bit hold_of_tag[int];
  int log_file;
  string dir;
  bit holding = 1'b0;

  task automatic read_inputs();
    int file;
    int count;
    int addr;
    logic [63:0] word;
    string line;
    file = $fopen({dir, "/codes.hex"}, "r");
    if (file == 0) $fatal(1, "no codes.hex");
    while ($fscanf(
        file, "%h %h", addr, word
    ) == 2) begin
      @(posedge core_clk);
      host_code_write_valid <= 1'b1;
      host_code_write <= '{data: word, addr: 13'(addr), secondary: 1'b0};
      do @(posedge core_clk); while (!code_host_write_ready);
      host_code_write_valid <= 1'b0;
    end
    $fclose(file);

    file = $fopen({dir, "/snapshots.hex"}, "r");
    if (file == 0) $fatal(1, "no snapshots.hex");
    while ($fscanf(
        file, "%d %d", addr, count
    ) == 2) begin
      for (int w = 0; w < count; w++) begin
        void'($fscanf(file, "%h", word));
        snap_words[addr].push_back(word);
      end
    end
    $fclose(file);

    file = $fopen({dir, "/steps.txt"}, "r");
    if (file == 0) $fatal(1, "no steps.txt");
    step_count = 0;
    while (!$feof(
        file
    )) begin
      string name;
      string event_name;
      int fields;
      fields = $fscanf(
          file,
          "%s %d %h %h %h %h %h %h %d %d %h %h %d %s %d",
          name,
          step_opcode[step_count],
          step_args[step_count][0],
          step_args[step_count][1],
          step_args[step_count][2],
          step_args[step_count][3],
          step_args[step_count][4],
          step_args[step_count][5],
          step_spc_in[step_count],
          step_modulation[step_count],
          step_ratio[step_count],
          step_subcarrier[step_count],
          step_snap[step_count],
          event_name,
          step_delay[step_count]
      );
      if (fields == 15) begin
        if (step_count == MAX_STEPS) $fatal(1, "more than %0d steps", MAX_STEPS);
        step_name[step_count]  = name;
        step_event[step_count] = event_name;
        step_count++;
      end
    end
    $fclose(file);
  endtask

  // Ingress snapshot writer model. An abort from the search or a core reset
  // just stops the capture, as the snapshot writer does.
  bit capture_stop = 1'b0;
  int capture_words = 0;

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) capture_stop <= 1'b1;
    else if (search_ingress_capture_abort) capture_stop <= 1'b1;
    else if (search_ingress_capture_start) capture_stop <= 1'b0;
  end

  initial begin
    forever begin
      int tag;
      @(posedge core_clk);
      if (search_ingress_capture_start) begin
        tag = int'(u_dut.job.fields.tag);
        capture_words = 0;
        // The stop flag is read one clock late, so the start clock has cleared it
        for (int clock = 0; clock < 20; clock++) begin
          @(posedge core_clk);
          if (capture_stop) break;
        end
        if (!capture_stop) begin
          ingress_search_capture_started <= 1'b1;
          ingress_search_capture_s0 <= 48'(1024 * (7 + tag));
          @(posedge core_clk);
          ingress_search_capture_started <= 1'b0;
        end
        if (hold_of_tag.exists(tag) && hold_of_tag[tag]) begin
          while (!capture_stop) @(posedge core_clk);
        end else begin
          capture_words = 0;
          foreach (snap_words[snap_of_tag[tag]][w]) begin
            if (capture_stop) break;
            capture_words++;
            ingress_search_snap_valid <= 1'b1;
            ingress_search_snap_data  <= snap_words[snap_of_tag[tag]][w];
            @(posedge core_clk);
            ingress_search_snap_valid <= 1'b0;
            @(posedge core_clk);
          end
          if (!capture_stop) begin
            repeat (4) @(posedge core_clk);
            ingress_search_capture_done <= 1'b1;
            @(posedge core_clk);
            ingress_search_capture_done <= 1'b0;
          end
        end
      end
    end
  end

  // Clocks in which the replay waits between passes for a replica preload,
  // and the least lead of a preload over the end of the pass before
  int wait_clocks = 0;
  int lead_clocks = 0;
  int lead_least = -1;
  always @(posedge core_clk) begin
    if (search_host_record_valid && host_search_record_ready) begin
      wait_clocks <= 0;
      lead_least  <= -1;
    end else begin
      if (u_dut.u_sequencer.pass_waiting_q) wait_clocks <= wait_clocks + 1;
      if (u_dut.u_sequencer.pass_end && (lead_least < 0 || lead_clocks < lead_least))
        lead_least <= u_dut.preload_done ? lead_clocks : 0;
    end
    lead_clocks <= u_dut.preload_done ? lead_clocks + 1 : 0;
  end

  // Monitors
  always @(posedge core_clk) begin
    if (core_rst_n && search_host_ack_valid && host_search_ack_ready) begin
      $fdisplay(log_file, "ack %s %02x", name_of_cmd.exists(int'(search_host_ack.cmd_id)
                ) ? name_of_cmd[int'(search_host_ack.cmd_id)] : "unknown", search_host_ack.status);
    end
    if (core_rst_n && search_host_record_valid && host_search_record_ready) begin
      string line;
      line = $sformatf("rec %s", name_of_tag[int'(search_host_record.payload[320+:16])]);
      for (int beat = 0; beat < 6; beat++)
      line = {line, $sformatf(" %016x", search_host_record.payload[64*beat+:64])};
      line = {line, $sformatf(" %x", search_host_record.flags)};
      $fdisplay(log_file, "%s", line);
      $fdisplay(log_file, "waits %s %0d", name_of_tag[int'(search_host_record.payload[320+:16])],
                wait_clocks);
      $display("%s record: passes %0d, cycles %0d, replay stopped %0d clocks, preload lead %0d",
               name_of_tag[int'(search_host_record.payload[320+:16])],
               search_host_record.payload[336+:18], 64 * search_host_record.payload[354+:30],
               wait_clocks, lead_least);
    end
  end

  // Clocks from the handshake of each command to its decision, the queue
  // write of an accepted ACQ or the acknowledgment of the check. One command
  // is checked at a time.
  longint core_clocks = 0;
  longint taken_clock = -1;
  int taken_id = 0;
  always @(posedge core_clk) begin
    core_clocks <= core_clocks + 1;
    if (!core_rst_n) begin
      taken_clock <= -1;
    end else begin
      if (taken_clock >= 0 && (u_dut.u_command.queue_push || u_dut.u_command.check_ack)) begin
        $fdisplay(log_file, "check %s %0d", name_of_cmd.exists(taken_id) ? name_of_cmd[taken_id] :
                  "unknown", core_clocks - taken_clock);
        taken_clock <= -1;
      end
      if (host_search_cmd_valid && search_host_cmd_ready) begin
        taken_clock <= core_clocks;
        taken_id <= int'(host_search_cmd.cmd_id);
      end
    end
  end

  // Late preloads. While a step marked late runs, the sequencer sees each
  // replica preload done only some clocks after it is, so the replay stops
  // between passes and the lanes, power unit and scanner see idle clocks.
  int late_clocks = 0;
  initial begin
    forever begin
      @(posedge u_dut.u_replica.preload_done_q);
      if (late_clocks > 0) begin
        force u_dut.preload_done = 1'b0;
        repeat (late_clocks) @(posedge core_clk);
        @(negedge core_clk);
        release u_dut.preload_done;
      end
    end
  end

  // Edges of the gated lane clock
  longint lane_edges = 0;
  always @(posedge u_dut.lanes_clk) lane_edges++;

  // Search state in the first clock after a core reset ends
  task automatic log_reset_state(string name);
    $fdisplay(log_file, "idle %s %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", name,
              u_dut.sequencer_idle, u_dut.queue_count == 0, search_host_cmd_ready,
              search_host_snapshot_valid, u_dut.preload_done, u_dut.post_active, u_dut.replay_valid,
              u_dut.unload_valid, search_host_ack_valid, search_host_record_valid);
  endtask

  // Handoff lookups of one tag, all four peaks
  task automatic lookup(string name, int tag);
    for (int peak = 0; peak < NUM_PEAKS; peak++) begin
      @(negedge core_clk);
      mgr_search_lookup_valid = 1'b1;
      mgr_search_lookup_tag   = ACQ_TAG_W'(tag);
      mgr_search_lookup_peak  = 2'(peak);
      @(negedge core_clk);
      mgr_search_lookup_valid = 1'b0;
      if (!search_mgr_lookup_valid) $fdisplay(log_file, "look %s %0d none", name, peak);
      else
        $fdisplay(
            log_file,
            "look %s %0d %0d %x %x %x %x %x %x %x",
            name,
            peak,
            search_mgr_lookup_found,
            search_mgr_lookup.ref_time,
            search_mgr_lookup.code_slot,
            search_mgr_lookup.code_len,
            search_mgr_lookup.desc_index,
            search_mgr_lookup.chip,
            search_mgr_lookup.frac,
            search_mgr_lookup.doppler
        );
    end
  endtask

  task automatic send_abort(int step);
    @(negedge core_clk);
    host_search_cmd = '0;
    host_search_cmd.opcode = OP_ABORT;
    host_search_cmd.cmd_id = 16'(ABORT_ID_BASE + step);
    name_of_cmd[ABORT_ID_BASE+step] = {step_name[step], "_abort"};
    host_search_cmd_valid = 1'b1;
    while (!search_host_cmd_ready) @(negedge core_clk);
    $fdisplay(log_file, "words %s_abort %0d", step_name[step], capture_words);
    @(negedge core_clk);
    host_search_cmd_valid = 1'b0;
  endtask

  // Asserted between edges and released at a clock edge. The next step
  // drives its request in the first clock after the release.
  task automatic core_reset(string name, int delay);
    repeat (delay) @(posedge core_clk);
    @(negedge core_clk);
    core_rst_n = 1'b0;
    repeat (3) @(posedge core_clk);
    core_rst_n <= 1'b1;
    fork
      begin
        automatic string logged = name;
        @(negedge core_clk);
        log_reset_state(logged);
      end
    join_none
  endtask

  task automatic pulse_gap(int delay);
    repeat (delay) @(posedge core_clk);
    ingress_search_gap <= 1'b1;
    @(posedge core_clk);
    ingress_search_gap <= 1'b0;
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 100) begin
      @(posedge core_clk);
      if (u_dut.sequencer_idle && u_dut.queue_count == 0 && !search_host_ack_valid &&
          !search_host_record_valid && search_host_cmd_ready)
        quiet++;
      else quiet = 0;
    end
  endtask

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = "build/search/vec64";
    log_file   = $fopen({dir, "/log.txt"}, "w");
    // A falling edge, so the asynchronous resets also reach the gated lane clock domain
    core_rst_n = 1'b0;
    repeat (5) @(posedge core_clk);
    core_rst_n <= 1'b1;
    @(negedge core_clk);
    log_reset_state("initial");
    read_inputs();
    for (int step = 0; step < step_count; step++) begin
      int tag;
      longint edges_before;
      tag = int'(step_args[step][0][15:0]);
      edges_before = lane_edges;
      if (step_opcode[step] == LOOKUP_OPCODE) begin
        lookup(step_name[step], tag);
        continue;
      end
      if (step_opcode[step] == GAP_OPCODE) begin
        pulse_gap(0);
        wait_idle();
        continue;
      end
      if (step_opcode[step] == RESET_OPCODE) begin
        core_reset(step_name[step], 0);
        continue;
      end
      // Commands are driven and ready is sampled at the falling edge, where both are settled
      @(negedge core_clk);
      host_search_cmd.opcode = opcode_e'(step_opcode[step]);
      for (int arg = 0; arg < NUM_ARGS; arg++) host_search_cmd.args[arg] = step_args[step][arg];
      host_search_cmd.desc = '{
          subcarrier_word: step_subcarrier[step],
          carrier_ratio: step_ratio[step],
          if_word: '0,
          chip_rate_word: 32'h0800_0000,
          pilot: 1'b0,
          modulation: modulation_e'(step_modulation[step]),
          samples_per_chip: 6'(step_spc_in[step])
      };
      host_search_cmd.cmd_id = 16'(step);
      name_of_cmd[step] = step_name[step];
      if (step_opcode[step] == 1) begin
        name_of_tag[tag] = step_name[step];
        snap_of_tag[tag] = step_snap[step];
        hold_of_tag[tag] = step_event[step] == "hold";
        if (step_event[step] == "late") late_clocks = step_delay[step];
        if (step_event[step] == "hold") holding = 1'b1;
      end
      host_search_cmd_valid = 1'b1;
      while (!search_host_cmd_ready) @(negedge core_clk);
      @(negedge core_clk);
      host_search_cmd_valid = 1'b0;
      if (step_event[step] == "abort") begin
        repeat (step_delay[step]) @(posedge core_clk);
        send_abort(step);
        holding = 1'b0;
      end
      if (step_event[step] == "reset") begin
        core_reset(step_name[step], step_delay[step]);
        continue;
      end
      if (step_event[step] == "gap") pulse_gap(step_delay[step]);
      if (step_opcode[step] == 2) holding = 1'b0;
      // The next command follows after a fixed delay instead of an idle unit
      if (step_event[step] == "follow") repeat (step_delay[step]) @(posedge core_clk);
      else if (!holding) wait_idle();
      late_clocks = 0;
      // Lane clock edges over the search, then over an idle stretch
      if (step_event[step] == "clock") begin
        longint edges_idle;
        edges_idle = lane_edges;
        repeat (IDLE_CLOCKS) @(posedge core_clk);
        $fdisplay(log_file, "clock %s %0d %0d", step_name[step], edges_idle - edges_before,
                  lane_edges - edges_idle);
      end
    end
    $fdisplay(log_file, "end");
    $fclose(log_file);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge core_clk);
    $fclose(log_file);
    $fatal(1, "watchdog: the test did not finish in %0d clocks", WATCHDOG);
  end

endmodule
