// Search unit testbench, driven by the steps the reference writes
module tb_search #(
    parameter int NUM_LANES = 64
);
  import ppy_pkg::*;
  import ppy_search_pkg::*;

  localparam int MAX_STEPS = 64;
  localparam int MAX_SNAPS = 16;
  localparam int WATCHDOG = 4_000_000;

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
  logic search_mgr_lookup_valid;
  logic search_mgr_lookup_found;
  acq_handoff_t search_mgr_lookup;

  ppy_search #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .mgr_search_lookup_valid(1'b0),
      .mgr_search_lookup_tag  ('0),
      .mgr_search_lookup_peak ('0),
      .host_search_threshold  (16'd4),
      .*
  );

  ppy_code_mem u_code_mem (
      .core_clk                   (core_clk),
      .core_rst_n                 (core_rst_n),
      .host_code_boc_mask         ('0),
      .corr_code_prime_valid      (1'b0),
      .corr_code_prime            ('0),
      .corr_code_group_valid      (1'b0),
      .corr_code_group_start      (1'b0),
      .corr_code_group            ('0),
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
        step_name[step_count]  = name;
        step_event[step_count] = event_name;
        step_count++;
      end
    end
    $fclose(file);
  endtask

  // Ingress snapshot writer model
  initial begin
    forever begin
      int tag;
      @(posedge core_clk);
      if (search_ingress_capture_start) begin
        tag = int'(u_dut.job_q.fields.tag);
        repeat (20) @(posedge core_clk);
        ingress_search_capture_started <= 1'b1;
        ingress_search_capture_s0 <= 48'(1024 * (7 + tag));
        @(posedge core_clk);
        ingress_search_capture_started <= 1'b0;
        if (hold_of_tag.exists(tag) && hold_of_tag[tag]) begin
          while (!search_ingress_capture_abort) @(posedge core_clk);
        end else begin
          foreach (snap_words[snap_of_tag[tag]][w]) begin
            ingress_search_snap_valid <= 1'b1;
            ingress_search_snap_data  <= snap_words[snap_of_tag[tag]][w];
            @(posedge core_clk);
            ingress_search_snap_valid <= 1'b0;
            @(posedge core_clk);
          end
          repeat (4) @(posedge core_clk);
          ingress_search_capture_done <= 1'b1;
          @(posedge core_clk);
          ingress_search_capture_done <= 1'b0;
        end
      end
    end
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
      $display("%s record: passes %0d, cycles %0d",
               name_of_tag[int'(search_host_record.payload[320+:16])],
               search_host_record.payload[336+:18], 64 * search_host_record.payload[354+:30]);
    end
  end

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 100) begin
      @(posedge core_clk);
      if (u_dut.state_q == 0 && u_dut.queue_count_q == 0 && !search_host_ack_valid &&
          !search_host_record_valid && !u_dut.check1_valid_q && !u_dut.check2_valid_q)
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
    read_inputs();
    for (int step = 0; step < step_count; step++) begin
      int tag;
      tag = int'(step_args[step][0][15:0]);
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
        if (step_event[step] == "hold") holding = 1'b1;
      end
      host_search_cmd_valid = 1'b1;
      while (!search_host_cmd_ready) @(negedge core_clk);
      @(negedge core_clk);
      host_search_cmd_valid = 1'b0;
      if (step_event[step] == "gap") begin
        repeat (step_delay[step]) @(posedge core_clk);
        ingress_search_gap <= 1'b1;
        @(posedge core_clk);
        ingress_search_gap <= 1'b0;
      end
      if (step_opcode[step] == 2) holding = 1'b0;
      if (!holding) wait_idle();
    end
    $fdisplay(log_file, "end");
    $fclose(log_file);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge core_clk);
    $fatal(1, "watchdog: the test did not finish in %0d clocks", WATCHDOG);
  end

endmodule
