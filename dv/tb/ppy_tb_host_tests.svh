// Top-level host port tests

virtual class ppy_tb_host_test extends ppy_tb_test;
  localparam bit [15:0] RegSnapshotThreshold = 16'h0080;

  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  // One channel on a 1,023-chip code, so records keep coming every 0.1 ms
  task automatic start_traffic(output int channel);
    bit code[];
    ppy_tb_signal signal;
    longint unsigned start;
    channel = rng.below(env.num_channels);
    setup_bands();
    env.set_ctrl(0, 1);
    random_code(code, 1023);
    env.load_code(9, code);
    signal = make_signal(code, MOD_BPSK, L5ChipRate, 0.0, 0.7e6, real'(rng.range(-900, 900)),
                         55.0, env.fe.core_time + 3000);
    env.fe.signals.push_back(signal);
    env.track(channel, DescFixed, signal, 9, 2, 4, 1, 120, 0, 8, start);
    wait_dumps(channel, 2, 400_000);
  endtask

  // Write with the given strobes, all channels valid in one clock. The register mirror of the
  // model is not told; the caller keeps it right.
  task automatic raw_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strobes,
                           output bit [1:0] resp);
    virtual ppy_tb_axil_if port = env.axil.vif;
    bit aw_done = 0;
    bit w_done = 0;
    env.axil.write_lock.get(1);
    @(posedge port.clk);
    port.awaddr  <= addr;
    port.awprot  <= '0;
    port.awvalid <= 1;
    port.wdata   <= data;
    port.wstrb   <= strobes;
    port.wvalid  <= 1;
    port.bready  <= 1;
    resp = 2'b11;
    forever begin
      @(posedge port.clk);
      if (port.awvalid && port.awready) begin
        aw_done = 1;
        port.awvalid <= 0;
      end
      if (port.wvalid && port.wready) begin
        w_done = 1;
        port.wvalid <= 0;
      end
      if (aw_done && w_done && port.bvalid && port.bready) begin
        resp = port.bresp;
        break;
      end
    end
    port.bready <= 0;
    env.axil.write_lock.put(1);
  endtask

  task automatic expect_read(bit [15:0] addr, bit [31:0] expected, string what,
                             bit [1:0] expect_resp = RespOkay, bit [31:0] mask = '1);
    bit [31:0] data;
    env.read_reg(addr, data, expect_resp);
    if ((data & mask) != (expected & mask))
      $error("%s: %h reads %h, expected %h (mask %h)", what, addr, data, expected & mask, mask);
  endtask

  task automatic wait_status(int position, bit value, longint unsigned timeout, string what);
    bit [31:0] data;
    longint unsigned limit = env.cycle + timeout;
    do begin
      env.core_cycles(50);
      env.read_reg(RegStatus, data);
    end while (data[position] != value && env.cycle < limit);
    if (data[position] != value)
      $error("%s: STATUS bit %0d still %0b after %0d core clocks", what, position, data[position],
             timeout);
  endtask

  // Blocks until the reader has taken every acknowledged record
  task automatic wait_reader(string what);
    bit [31:0] done_count;
    longint unsigned limit = env.cycle + 200_000;
    env.read_reg(RegRingDone, done_count);
    while (env.consumed != done_count && env.cycle < limit) env.core_cycles(100);
    if (env.consumed != done_count)
      $error("%s: the reader took %0d records of %0d", what, env.consumed, done_count);
  endtask
endclass

// RING_BASE and RING_SIZE_LOG2 are written only while RING_CTRL.ENABLE and
// STATUS.WRITER_RUNNING are both clear. Writes while the ring is enabled, and while a burst is
// still outstanding after ENABLE was cleared, must leave the ring where it is; once the writer
// is idle the new place takes effect and the writer continues there at slot RING_DONE.
class ppy_tb_test_host_ring_lock extends ppy_tb_host_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 4_000_000;
  endfunction

  task automatic body();
    bit [1:0] resp;
    bit [31:0] data;
    bit [39:0] old_base = env.ring_base;
    bit [39:0] new_base = 40'h3a_0000_0000 + 40'(64 * (1 + rng.below(4096)));
    int channel;
    int checked_running = 0;
    start_traffic(channel);

    // Enabled: every write ignored, records stay in the old ring
    raw_write(RegRingBaseLo, 32'hdead_bee0, 4'hf, resp);
    raw_write(RegRingBaseHi, 32'h0000_00c5, 4'hf, resp);
    raw_write(RegRingSizeLog2, 32'd5, 4'hf, resp);
    if (resp != RespOkay) $error("RING_SIZE_LOG2 write while enabled: response %0d", resp);
    expect_read(RegRingBaseLo, old_base[31:0], "RING_BASE_LO written while enabled");
    expect_read(RegRingBaseHi, {24'd0, old_base[39:32]}, "RING_BASE_HI written while enabled");
    expect_read(RegRingSizeLog2, 32'(env.ring_size_log2), "RING_SIZE_LOG2 written while enabled");
    wait_dumps(channel, env.dumps[channel].size() + 3, 400_000);

    // ENABLE cleared with bursts held at the interconnect: still locked while WRITER_RUNNING
    for (int attempt = 0; attempt < 20 && checked_running < 3; attempt++) begin
      bit [31:0] status_first;
      env.memory.max_b_latency = 3000;
      while (env.memory.aw_count == env.memory.b_count) @(posedge env.core_vif.clk);
      env.write_reg(RegRingCtrl, 0);
      env.read_reg(RegStatus, status_first);
      raw_write(RegRingSizeLog2, 32'd6, 4'hf, resp);
      raw_write(RegRingBaseLo, new_base[31:0], 4'hf, resp);
      env.read_reg(RegStatus, data);
      if (status_first[2] && data[2]) begin
        checked_running++;
        expect_read(RegRingSizeLog2, 32'(env.ring_size_log2),
                    "RING_SIZE_LOG2 written while the writer still runs");
        expect_read(RegRingBaseLo, old_base[31:0], "RING_BASE_LO written while the writer still runs");
      end else begin
        // The writer went idle in between, so the writes may have landed; put the old place back
        env.memory.max_b_latency = 12;
        wait_status(2, 0, 100_000, "writer idle after ENABLE cleared");
        env.write_reg(RegRingSizeLog2, 32'(env.ring_size_log2));
        env.write_reg(RegRingBaseLo, old_base[31:0]);
      end
      env.memory.max_b_latency = 12;
      env.write_reg(RegRingCtrl, 1);
      env.core_cycles(2000);
    end
    if (checked_running == 0)
      $error("never caught STATUS.WRITER_RUNNING set with ENABLE clear");
    $display("host: %0d writes checked while the writer ran with ENABLE clear", checked_running);

    // Idle writer: the new place takes effect and the ring continues at slot RING_DONE
    env.write_reg(RegRingCtrl, 0);
    wait_status(2, 0, 200_000, "writer idle after ENABLE cleared");
    wait_reader("before moving the ring");
    env.write_reg(RegRingBaseLo, new_base[31:0]);
    env.write_reg(RegRingBaseHi, {24'd0, new_base[39:32]});
    env.write_reg(RegRingSizeLog2, 32'd6);
    expect_read(RegRingBaseLo, new_base[31:0], "RING_BASE_LO written while idle");
    expect_read(RegRingBaseHi, {24'd0, new_base[39:32]}, "RING_BASE_HI written while idle");
    expect_read(RegRingSizeLog2, 32'd6, "RING_SIZE_LOG2 written while idle");
    env.ring_base = new_base;
    env.ring_size_log2 = 6;
    env.memory.ring_base = new_base;
    env.memory.ring_size_log2 = 6;
    env.write_reg(RegRingCtrl, 1);
    wait_dumps(channel, env.dumps[channel].size() + 4, 600_000);
  endtask
endclass

// AXI4-Lite decode and strobes: unmapped addresses get SLVERR and read 0 without side effects,
// address bits 1:0 are ignored, reserved descriptor words read 0 with OKAY, strobes select the
// bytes of RW registers and W1C bits
class ppy_tb_test_host_decode extends ppy_tb_host_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  task automatic body();
    bit [15:0] unmapped[] = '{16'h000c, 16'h0028, 16'h002c, 16'h0050, 16'h005c, 16'h0084,
                              16'h008c, 16'h009c, 16'h00a8, 16'h00fc, 16'h0200, 16'h1000,
                              16'h8000, 16'hfffc};
    bit [15:0] rw_registers[] = '{RegRingWatermark, RegSnapshotThreshold, RegCmdArg0 + 16'd20,
                                  RegBocMaskLo};
    bit [31:0] masks[] = '{32'hffff_ffff, 32'h0000_ffff, 32'hffff_ffff, 32'hffff_ffff};
    bit [31:0] args[6];
    bit [31:0] data;
    bit [31:0] saved[int];
    bit [511:0] ack;
    bit [1:0] resp;
    int id;
    setup_bands();

    // Snapshot of the mirrored registers, to see that no SLVERR write changed one
    for (int addr = 0; addr < 'h100; addr += 4) begin
      int unsigned value;
      if (env.model.mirrored_read(addr, value)) saved[addr] = value;
    end
    foreach (unmapped[n]) begin
      bit [15:0] addr = unmapped[n] | 16'(rng.below(4));
      expect_read(addr, 0, "unmapped read", RespSlvErr);
      raw_write(addr, 32'hffff_ffff, 4'hf, resp);
      if (resp != RespSlvErr) $error("write to unmapped %h: response %0d, SLVERR expected", addr, resp);
    end
    foreach (saved[addr]) expect_read(16'(addr), saved[addr], "after writes to unmapped addresses");

    // Low address bits ignored
    for (int low = 1; low < 4; low++) expect_read(RegId | 16'(low), IdValue, "ID with low bits");
    raw_write(RegRingWatermark | 16'd3, 32'h0000_0155, 4'hf, resp);
    if (resp != RespOkay) $error("RING_WATERMARK write at offset 3: response %0d", resp);
    env.model.write_register(RegRingWatermark, 32'h0000_0155);
    expect_read(RegRingWatermark, 32'h0000_0155, "RING_WATERMARK written at offset 3");

    // Reserved descriptor words
    for (int n = 0; n < 8; n++)
    for (int word = 5; word < 8; word++) begin
      bit [15:0] addr = 16'(desc_addr(n, word));
      raw_write(addr, 32'hffff_ffff, 4'hf, resp);
      if (resp != RespOkay) $error("write to reserved %h: response %0d, OKAY expected", addr, resp);
      expect_read(addr, 0, "reserved descriptor word");
    end

    // RW registers: each strobe pattern writes only its bytes
    foreach (rw_registers[k]) begin
      bit [31:0] value = 32'h1122_3344 & masks[k];
      env.write_reg(rw_registers[k], value);
      for (int strobes = 0; strobes < 16; strobes++) begin
        bit [31:0] pattern = {16'(rng.below(65536)), 16'(rng.below(65536))};
        for (int b = 0; b < 4; b++) if (strobes[b]) value[8*b+:8] = pattern[8*b+:8];
        value &= masks[k];
        raw_write(rw_registers[k], pattern, 4'(strobes), resp);
        if (resp != RespOkay) $error("strobe write to %h: response %0d", rw_registers[k], resp);
        expect_read(rw_registers[k], value, $sformatf("after strobes %b", 4'(strobes)));
      end
      env.model.write_register(32'(rw_registers[k]), value);
    end
    env.arg_cache_valid = 0;
    env.write_reg(RegRingWatermark, 0);

    // W1C: IRQ_STATUS.CMD_REJECTED set by a rejected STOP, cleared only through byte 0
    args = '{default: 0};
    args[0] = 32'(env.num_channels);
    env.push(OP_STOP, args, id);
    env.wait_ack(id, ack);
    expect_read(RegIrqStatus, 32'(1 << IrqCmdRejected), "CMD_REJECTED after a rejected command",
                RespOkay, 32'(1 << IrqCmdRejected));
    raw_write(RegIrqStatus, 32'hffff_ffff, 4'b1110, resp);
    expect_read(RegIrqStatus, 32'(1 << IrqCmdRejected), "IRQ_STATUS after ones without byte 0",
                RespOkay, 32'(1 << IrqCmdRejected));
    raw_write(RegIrqStatus, 32'h0000_0000, 4'b1111, resp);
    expect_read(RegIrqStatus, 32'(1 << IrqCmdRejected), "IRQ_STATUS after zeros", RespOkay,
                32'(1 << IrqCmdRejected));
    raw_write(RegIrqStatus, 32'(1 << IrqCmdRejected), 4'b0001, resp);
    expect_read(RegIrqStatus, 0, "IRQ_STATUS after a one in byte 0", RespOkay,
                32'(1 << IrqCmdRejected));
  endtask
endclass

// A read and a write of one RW register handed over together or up to two clocks apart. Where
// the read's handshake falls in the clock of the write's last handshake, the read returns the
// written value; a read accepted earlier returns the old value and one accepted later the new.
class ppy_tb_test_host_same_clock extends ppy_tb_host_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  task automatic body();
    bit [15:0] registers[] = '{RegRingWatermark, RegCmdArg0, RegCmdArg0 + 16'd8, RegBocMaskLo,
                               RegCodeDataLo};
    int same = 0;
    int earlier = 0;
    int trials = 200;
    setup_bands();
    env.axil.write_lock.get(1);
    env.axil.read_lock.get(1);
    for (int trial = 0; trial < trials; trial++) begin
      virtual ppy_tb_axil_if port = env.axil.vif;
      bit [15:0] addr = registers[rng.below(registers.size())];
      bit [31:0] old_value;
      bit [31:0] new_value = {16'(rng.below(65536)), 16'(rng.below(65536))};
      bit [31:0] read_value;
      bit [31:0] expected;
      int clock;
      int write_clock;
      int read_clock;
      bit aw_done, w_done, b_done, r_done;
      int skew;
      int unsigned mirrored;
      clock = 0;
      write_clock = 0;
      read_clock = 0;
      aw_done = 0;
      w_done = 0;
      b_done = 0;
      r_done = 0;
      void'(env.model.mirrored_read(addr, mirrored));
      old_value = mirrored;

      // Half the pairs start together, the rest with the read up to two clocks early or late
      skew = rng.percent(50) ? 0 : rng.range(-2, 2);
      @(posedge port.clk);
      port.awaddr <= addr;
      port.awprot <= '0;
      port.wdata  <= new_value;
      port.wstrb  <= 4'hf;
      port.bready <= 1;
      port.araddr <= addr;
      port.arprot <= '0;
      port.rready <= 1;
      if (skew >= 0) begin
        port.awvalid <= 1;
        port.wvalid  <= 1;
      end
      if (skew <= 0) port.arvalid <= 1;
      while (!(b_done && r_done) && clock < 200) begin
        @(posedge port.clk);
        clock++;
        if (skew < 0 && clock == -skew) begin
          port.awvalid <= 1;
          port.wvalid  <= 1;
        end
        if (skew > 0 && clock == skew) port.arvalid <= 1;
        if (port.awvalid && port.awready) begin
          aw_done = 1;
          port.awvalid <= 0;
        end
        if (port.wvalid && port.wready) begin
          w_done = 1;
          port.wvalid <= 0;
        end
        if (aw_done && w_done && write_clock == 0) write_clock = clock;
        if (port.arvalid && port.arready) begin
          read_clock = clock;
          port.arvalid <= 0;
        end
        if (port.bvalid && port.bready) begin
          b_done = 1;
          port.bready <= 0;
          if (port.bresp != RespOkay) $error("write of %h: response %0d", addr, port.bresp);
        end
        if (port.rvalid && port.rready) begin
          r_done = 1;
          port.rready <= 0;
          read_value = port.rdata;
          if (port.rresp != RespOkay) $error("read of %h: response %0d", addr, port.rresp);
        end
      end
      port.awvalid <= 0;
      port.wvalid  <= 0;
      port.arvalid <= 0;
      port.bready  <= 0;
      port.rready  <= 0;
      if (!(b_done && r_done)) begin
        $error("trial %0d: write or read of %h with the read %0d clocks after the write never finished: AW %0b W %0b B %0b R %0b, awready %0b wready %0b bvalid %0b arready %0b rvalid %0b",
               trial, addr, skew, aw_done, w_done, b_done, r_done, port.awready, port.wready,
               port.bvalid, port.arready, port.rvalid);
        break;
      end
      env.model.write_register(32'(addr), new_value);
      expected = read_clock < write_clock ? old_value : new_value;
      if (read_clock == write_clock) same++;
      if (read_clock < write_clock) earlier++;
      if (read_value != expected)
        $error("%h: read accepted in clock %0d, write in clock %0d, read %h, expected %h (old %h)",
               addr, read_clock, write_clock, read_value, expected, old_value);
      repeat (rng.below(3)) @(posedge port.clk);
    end
    env.axil.read_lock.put(1);
    env.axil.write_lock.put(1);
    env.arg_cache_valid = 0;
    $display("host: %0d of %0d read and write pairs met in the same clock, %0d reads came first",
             same, trials, earlier);
    if (same == 0) $error("no read met a write in the same clock");
    env.write_reg(RegRingWatermark, 0);
  endtask
endclass

// Write responses of the record master: EXOKAY is taken as OKAY, DECERR stops the writer like
// SLVERR. Then STATUS.WRITE_ERROR and IRQ_STATUS.WRITE_ERROR clear only through byte 0.
class ppy_tb_test_host_master_resp extends ppy_tb_host_test;
  function new(ppy_tb_env test_env);
    super.new(test_env);
  endfunction

  virtual function longint unsigned cycle_budget();
    return 4_000_000;
  endfunction

  task automatic body();
    bit [31:0] data;
    bit [31:0] done_count;
    bit [31:0] done_before;
    bit [1:0] resp;
    longint unsigned errors_before;
    longint unsigned limit;
    int channel;
    env.write_reg(RegIrqMask, 32'h7f);
    start_traffic(channel);

    // Every other burst answered EXOKAY
    env.memory.exokay_percent = 50;
    env.read_reg(RegRingDone, done_before);
    wait_dumps(channel, env.dumps[channel].size() + 6, 600_000);
    env.read_reg(RegRingDone, done_count);
    if (done_count - done_before < 6)
      $error("RING_DONE moved by %0d with EXOKAY responses", done_count - done_before);
    expect_read(RegStatus, 0, "STATUS after EXOKAY responses", RespOkay,
                32'(1 << StatusWriteError));
    expect_read(RegRingCtrl, 1, "RING_CTRL after EXOKAY responses");
    if (env.overflow_total != 0) $error("OVERFLOW record with EXOKAY responses only");
    env.memory.exokay_percent = 0;

    // DECERR on one burst
    env.write_error_expected = 1;
    env.memory.error_resp = 2'b11;
    errors_before = env.memory.error_count;
    env.memory.error_burst = longint'(env.memory.burst_count) + 2;
    limit = env.cycle + 1_000_000;
    do begin
      env.core_cycles(500);
      env.read_reg(RegStatus, data);
    end while (!data[StatusWriteError] && env.cycle < limit);
    if (env.memory.error_count == errors_before) $error("no DECERR was given");
    if (!data[StatusWriteError]) $error("STATUS.WRITE_ERROR never set after a DECERR response");
    expect_read(RegRingCtrl, 0, "RING_CTRL after a DECERR", RespOkay, 32'h1);
    expect_read(RegIrqStatus, 32'(1 << IrqWriteError), "IRQ_STATUS after a DECERR", RespOkay,
                32'(1 << IrqWriteError));
    env.drain(2000);
    env.read_reg(RegRingDone, done_count);
    if (64'(done_count) != env.memory.acked_index)
      $error("RING_DONE %0d after the DECERR, %0d records acknowledged in order", done_count,
             env.memory.acked_index);

    // W1C bits are in byte 0
    raw_write(RegStatus, 32'hffff_ffff, 4'b1110, resp);
    expect_read(RegStatus, 32'(1 << StatusWriteError), "STATUS after ones without byte 0",
                RespOkay, 32'(1 << StatusWriteError));
    raw_write(RegIrqStatus, 32'hffff_ffff, 4'b1110, resp);
    expect_read(RegIrqStatus, 32'(1 << IrqWriteError), "IRQ_STATUS after ones without byte 0",
                RespOkay, 32'(1 << IrqWriteError));
    raw_write(RegStatus, 32'(1 << StatusWriteError), 4'b0001, resp);
    expect_read(RegStatus, 0, "STATUS after a one in byte 0", RespOkay, 32'(1 << StatusWriteError));
    raw_write(RegIrqStatus, 32'(1 << IrqWriteError), 4'b0001, resp);
    expect_read(RegIrqStatus, 0, "IRQ_STATUS after a one in byte 0", RespOkay,
                32'(1 << IrqWriteError));

    // Enabled again, the writer continues at slot RING_DONE
    env.memory.restart(64'(done_count));
    env.write_reg(RegRingCtrl, 1);
    wait_dumps(channel, env.dumps[channel].size() + 3, 600_000);
    if (env.overflow_total == 0) $error("no OVERFLOW record after the records lost to the DECERR");
  endtask
endclass

// Returns the host test of that name, or null when there is none
function automatic ppy_tb_test make_host_test(string name, ppy_tb_env env);
  ppy_tb_test_host_ring_lock host_ring_lock;
  ppy_tb_test_host_decode host_decode;
  ppy_tb_test_host_same_clock host_same_clock;
  ppy_tb_test_host_master_resp host_master_resp;
  case (name)
    "host_ring_lock": begin
      host_ring_lock = new(env);
      return host_ring_lock;
    end
    "host_decode": begin
      host_decode = new(env);
      return host_decode;
    end
    "host_same_clock": begin
      host_same_clock = new(env);
      return host_same_clock;
    end
    "host_master_resp": begin
      host_master_resp = new(env);
      return host_master_resp;
    end
    default: return null;
  endcase
endfunction
