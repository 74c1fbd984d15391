// AXI4 write slave and DRAM model behind the record master
class ppy_tb_axi_memory;
  virtual ppy_tb_axi_if         vif;
  ppy_tb_rng                    rng;
  int unsigned                  aw_ready_percent;
  int unsigned                  w_ready_percent;
  int unsigned                  max_b_latency;
  bit                           commit_at_b;
  longint                       error_burst;
  bit                   [  1:0] error_resp;
  int unsigned                  exokay_percent;

  // Ring layout the writer must follow
  bit                   [ 39:0] ring_base;
  int unsigned                  ring_size_log2;
  longint unsigned              next_index;
  longint unsigned              acked_index;
  bit                           stopped;

  bit                   [ 63:0] mem[bit               [39:0]];
  longint unsigned              line_index[bit        [39:0]];

  longint unsigned              aw_count;
  longint unsigned              burst_count;
  longint unsigned              b_count;
  longint unsigned              error_count;
  int unsigned                  max_outstanding;

  // Slave outputs for the next clock, driven by the testbench top
  bit                           awready;
  bit                           wready;
  bit                           bvalid;
  bit                   [  1:0] bresp;

  local bit             [ 39:0] aw_queue         [$];
  local longint                 aw_index_queue   [$];
  local bit             [511:0] w_queue          [$];
  local bit             [511:0] w_current;
  local int                     w_beat;
  local int                     b_wait;
  local bit                     b_busy;
  local bit             [  1:0] b_resp;
  local longint                 b_index;
  local bit             [ 39:0] b_addr;
  local bit             [511:0] b_data;

  function new(virtual ppy_tb_axi_if port, ppy_tb_rng delays);
    vif = port;
    rng = delays;
    aw_ready_percent = 70;
    w_ready_percent = 70;
    max_b_latency = 12;
    commit_at_b = 0;
    error_burst = -1;
    error_resp = 2'b10;
    exokay_percent = 0;
    ring_base = '0;
    ring_size_log2 = 4;
    max_outstanding = 0;
    clear();
    vif.awready = 0;
    vif.wready = 0;
    vif.bvalid = 0;
    vif.bid = '0;
    vif.bresp = '0;
  endfunction

  // Slave side of ARESETn
  function void clear();
    aw_queue.delete();
    aw_index_queue.delete();
    w_queue.delete();
    w_beat = 0;
    b_busy = 0;
    next_index = 0;
    acked_index = 0;
    stopped = 0;
    aw_count = 0;
    burst_count = 0;
    b_count = 0;
    awready = 0;
    wready = 0;
    bvalid = 0;
    bresp = '0;
  endfunction

  // Firmware set RING_CTRL.ENABLE again after an error
  function void restart(longint unsigned ring_done);
    stopped = 0;
    next_index = ring_done;
    acked_index = ring_done;
  endfunction

  function bit [39:0] slot_address(longint unsigned index);
    longint unsigned slot = index & ((64'd1 << ring_size_log2) - 1);
    return ring_base + 40'(slot * 64);
  endfunction

  // One core clock edge, with the port as it was before the edge. The testbench top calls this
  // from an always block instead of a forked task, which saves a process wake-up every clock.
  function void clock(logic rst_n, logic awvalid, logic [39:0] awaddr, logic wvalid,
                      logic [63:0] wdata, logic wlast, logic bready);
    if (!rst_n) begin
      clear();
      return;
    end
    sample_aw(awvalid, awaddr);
    sample_w(wvalid, wdata, wlast);
    step_b(bready);
    awready = rng.percent(aw_ready_percent);
    wready  = rng.percent(w_ready_percent);
  endfunction

  local function void sample_aw(logic awvalid, logic [39:0] awaddr);
    bit [39:0] expected;
    if (!(awvalid && awready)) return;
    expected = slot_address(next_index);
    if (awaddr != expected)
      $error(
          "record burst %0d to %h, the ring puts record %0d at %h",
          aw_count,
          awaddr,
          next_index,
          expected
      );
    aw_queue.push_back(awaddr);
    aw_index_queue.push_back(longint'(next_index));
    next_index++;
    aw_count++;
    if (aw_count - b_count > 4)
      $error("record master has %0d bursts outstanding, the limit is 4", aw_count - b_count);
    if (aw_count - b_count > max_outstanding) max_outstanding = int'(aw_count - b_count);
  endfunction

  local function void sample_w(logic wvalid, logic [63:0] wdata, logic wlast);
    if (!(wvalid && wready)) return;
    w_current[64*w_beat+:64] = wdata;
    if (wlast != (w_beat == 7))
      $error("m_axi_wlast is %0b on beat %0d of a burst", wlast, w_beat);
    if (w_beat == 7) begin
      w_queue.push_back(w_current);
      w_beat = 0;
    end else begin
      w_beat++;
    end
  endfunction

  local function void step_b(logic bready);
    if (b_busy) begin
      if (bvalid && bready) begin
        bvalid = 0;
        b_busy = 0;
        b_count++;
        if (commit_at_b && !b_resp[1]) commit(b_addr, b_data, b_index);
        if (b_resp[1]) stopped = 1;
        else if (!stopped && longint'(acked_index) == b_index) acked_index++;
      end else if (!bvalid) begin
        if (b_wait > 0) b_wait--;
        else bvalid = 1;
      end
      return;
    end
    if (aw_queue.size() > 0 && w_queue.size() > 0) begin
      bit [39:0] addr = aw_queue.pop_front();
      longint index = aw_index_queue.pop_front();
      bit [511:0] data = w_queue.pop_front();
      bit error = longint'(burst_count) == error_burst;
      if (error) begin
        b_resp = error_resp;
        error_count++;
      end else begin
        b_resp = exokay_percent != 0 && rng.percent(exokay_percent) ? 2'b01 : 2'b00;
        if (!commit_at_b) commit(addr, data, index);
      end
      burst_count++;
      b_index = index;
      b_addr  = addr;
      b_data  = data;
      b_busy  = 1;
      b_wait  = rng.below(max_b_latency + 1);
      bresp   = b_resp;
    end
  endfunction

  // With commit_at_b the slot keeps the previous lap's record until the B handshake, as a DRAM
  // behind a write buffer would
  local function void commit(bit [39:0] addr, bit [511:0] data, longint index);
    for (int beat = 0; beat < 8; beat++) mem[addr+40'(8*beat)] = data[64*beat+:64];
    line_index[addr] = longint'(index);
  endfunction

  // Bursts whose data has arrived and whose slot does not hold them yet
  function int unsigned uncommitted_slots();
    int unsigned count = 0;
    int paired = aw_queue.size() < w_queue.size() ? aw_queue.size() : w_queue.size();
    for (int k = 0; k < paired; k++) if (!holds(aw_queue[k], aw_index_queue[k])) count++;
    if (b_busy && !holds(b_addr, b_index)) count++;
    return count;
  endfunction

  local function bit holds(bit [39:0] addr, longint index);
    return line_index.exists(addr) && line_index[addr] == longint'(index);
  endfunction

  function int w_beat_count();
    return w_beat;
  endfunction

  function bit [511:0] read_record(bit [39:0] addr);
    bit [511:0] record;
    for (int beat = 0; beat < 8; beat++) begin
      bit [39:0] a = addr + 40'(8 * beat);
      record[64*beat+:64] = mem.exists(a) ? mem[a] : '0;
    end
    return record;
  endfunction
endclass
