// Unit testbench of the host register file, dispatcher, record FIFO and ring writer
module tb_host;
  import ppy_pkg::*;

  localparam int NUM_CHANNELS = 8;
  localparam int NUM_LANES = 64;
  localparam int WATCHDOG_CLOCKS = 2_000_000;
  localparam int NUM_SOURCES = 5;
  localparam int SOURCE_SEARCH = 3;
  localparam int SOURCE_SYNC = 4;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Register addresses
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] VERSION = 16'h0004;
  localparam logic [15:0] PARAMS = 16'h0008;
  localparam logic [15:0] CTRL = 16'h0010;
  localparam logic [15:0] STATUS = 16'h0014;
  localparam logic [15:0] SAMPLE_TIME_LO = 16'h0018;
  localparam logic [15:0] SAMPLE_TIME_HI = 16'h001C;
  localparam logic [15:0] IRQ_STATUS = 16'h0020;
  localparam logic [15:0] IRQ_MASK = 16'h0024;
  localparam logic [15:0] CMD_ARG0 = 16'h0030;
  localparam logic [15:0] CMD_PUSH = 16'h0048;
  localparam logic [15:0] CMD_STATUS = 16'h004C;
  localparam logic [15:0] RING_BASE_LO = 16'h0060;
  localparam logic [15:0] RING_BASE_HI = 16'h0064;
  localparam logic [15:0] RING_SIZE_LOG2 = 16'h0068;
  localparam logic [15:0] RING_DONE = 16'h006C;
  localparam logic [15:0] RING_READ = 16'h0070;
  localparam logic [15:0] RING_WATERMARK = 16'h0074;
  localparam logic [15:0] DROP_COUNT = 16'h0078;
  localparam logic [15:0] RING_CTRL = 16'h007C;
  localparam logic [15:0] SNAP_THRESHOLD = 16'h0080;
  localparam logic [15:0] CODE_ADDR = 16'h0090;
  localparam logic [15:0] CODE_DATA_LO = 16'h0094;
  localparam logic [15:0] CODE_DATA_HI = 16'h0098;
  localparam logic [15:0] BOC_MASK_LO = 16'h00A0;
  localparam logic [15:0] BOC_MASK_HI = 16'h00A4;
  localparam logic [15:0] DESC_BASE = 16'h0100;

  localparam int IRQ_RING_WATERMARK = 0;
  localparam int IRQ_CMD_REJECTED = 1;
  localparam int IRQ_QUEUE_OVERFLOW = 2;
  localparam int IRQ_WRITE_ERROR = 3;
  localparam int IRQ_RECORD_DROP = 4;
  localparam int IRQ_ACQ_DONE = 5;
  localparam int IRQ_SYNC_DONE = 6;
  localparam int STATUS_SNAPSHOT_VALID = 3;

  // Clock and reset
  logic core_clk = 1'b0;
  logic core_rst_n = 1'b1;
  always #2 core_clk = ~core_clk;

  // A falling edge is needed for the asynchronous reset to take effect
  initial #1 core_rst_n = 1'b0;

  longint cycle = 0;
  always @(posedge core_clk) cycle <= cycle + 1;

  // DUT ports
  logic s_axil_awvalid, s_axil_awready, s_axil_wvalid, s_axil_wready;
  logic s_axil_bvalid, s_axil_bready, s_axil_arvalid, s_axil_arready;
  logic s_axil_rvalid, s_axil_rready;
  logic [15:0] s_axil_awaddr, s_axil_araddr;
  logic [31:0] s_axil_wdata, s_axil_rdata;
  logic [3:0] s_axil_wstrb;
  logic [1:0] s_axil_bresp, s_axil_rresp;

  logic m_axi_awvalid, m_axi_awready, m_axi_wvalid, m_axi_wready, m_axi_wlast;
  logic m_axi_bvalid, m_axi_bready;
  logic [3:0] m_axi_awid, m_axi_bid, m_axi_awcache;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen, m_axi_wstrb;
  logic [2:0] m_axi_awsize, m_axi_awprot;
  logic [1:0] m_axi_awburst, m_axi_bresp;
  logic [63:0] m_axi_wdata;
  logic irq;

  host_cfg_t host_cfg;
  sample_time_t sample_time;
  logic host_mgr_cmd_valid, mgr_host_cmd_ready;
  cmd_t host_mgr_cmd;
  logic mgr_host_ack_valid, host_mgr_ack_ready;
  ack_t mgr_host_ack;
  logic [NUM_SOURCES-1:0] source_valid, source_ready;
  record_t source_record[NUM_SOURCES];
  logic host_code_write_valid, code_host_write_ready;
  code_write_t host_code_write;
  logic host_search_cmd_valid, search_host_cmd_ready;
  cmd_t host_search_cmd;
  logic search_host_ack_valid, host_search_ack_ready;
  ack_t search_host_ack;
  logic search_host_snapshot_valid = 1'b0;
  logic search_host_acq_done = 1'b0;

  ppy_host #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_LANES   (NUM_LANES)
  ) dut (
      .core_clk                  (core_clk),
      .core_rst_n                (core_rst_n),
      .s_axil_awvalid            (s_axil_awvalid),
      .s_axil_awready            (s_axil_awready),
      .s_axil_awaddr             (s_axil_awaddr),
      .s_axil_awprot             (3'b000),
      .s_axil_wvalid             (s_axil_wvalid),
      .s_axil_wready             (s_axil_wready),
      .s_axil_wdata              (s_axil_wdata),
      .s_axil_wstrb              (s_axil_wstrb),
      .s_axil_bvalid             (s_axil_bvalid),
      .s_axil_bready             (s_axil_bready),
      .s_axil_bresp              (s_axil_bresp),
      .s_axil_arvalid            (s_axil_arvalid),
      .s_axil_arready            (s_axil_arready),
      .s_axil_araddr             (s_axil_araddr),
      .s_axil_arprot             (3'b000),
      .s_axil_rvalid             (s_axil_rvalid),
      .s_axil_rready             (s_axil_rready),
      .s_axil_rdata              (s_axil_rdata),
      .s_axil_rresp              (s_axil_rresp),
      .m_axi_awvalid             (m_axi_awvalid),
      .m_axi_awready             (m_axi_awready),
      .m_axi_awid                (m_axi_awid),
      .m_axi_awaddr              (m_axi_awaddr),
      .m_axi_awlen               (m_axi_awlen),
      .m_axi_awsize              (m_axi_awsize),
      .m_axi_awburst             (m_axi_awburst),
      .m_axi_awcache             (m_axi_awcache),
      .m_axi_awprot              (m_axi_awprot),
      .m_axi_wvalid              (m_axi_wvalid),
      .m_axi_wready              (m_axi_wready),
      .m_axi_wdata               (m_axi_wdata),
      .m_axi_wstrb               (m_axi_wstrb),
      .m_axi_wlast               (m_axi_wlast),
      .m_axi_bvalid              (m_axi_bvalid),
      .m_axi_bready              (m_axi_bready),
      .m_axi_bid                 (m_axi_bid),
      .m_axi_bresp               (m_axi_bresp),
      .irq                       (irq),
      .host_cfg                  (host_cfg),
      .ingress_host_sample_time  (sample_time),
      .corr_host_block_done      (1'b0),
      .corr_host_block_clocks    (14'd0),
      .host_mgr_cmd_valid        (host_mgr_cmd_valid),
      .mgr_host_cmd_ready        (mgr_host_cmd_ready),
      .host_mgr_cmd              (host_mgr_cmd),
      .mgr_host_ack_valid        (mgr_host_ack_valid),
      .host_mgr_ack_ready        (host_mgr_ack_ready),
      .mgr_host_ack              (mgr_host_ack),
      .mgr_host_record_valid     (source_valid[0]),
      .host_mgr_record_ready     (source_ready[0]),
      .mgr_host_record           (source_record[0]),
      .corr_host_record_valid    (source_valid[1]),
      .host_corr_record_ready    (source_ready[1]),
      .corr_host_record          (source_record[1]),
      .loops_host_record_valid   (source_valid[2]),
      .host_loops_record_ready   (source_ready[2]),
      .loops_host_record         (source_record[2]),
      .host_search_cmd_valid     (host_search_cmd_valid),
      .search_host_cmd_ready     (search_host_cmd_ready),
      .host_search_cmd           (host_search_cmd),
      .search_host_ack_valid     (search_host_ack_valid),
      .host_search_ack_ready     (host_search_ack_ready),
      .search_host_ack           (search_host_ack),
      .search_host_record_valid  (source_valid[SOURCE_SEARCH]),
      .host_search_record_ready  (source_ready[SOURCE_SEARCH]),
      .search_host_record        (source_record[SOURCE_SEARCH]),
      .search_host_snapshot_valid(search_host_snapshot_valid),
      .search_host_acq_done      (search_host_acq_done),
      .sync_host_record_valid    (source_valid[SOURCE_SYNC]),
      .host_sync_record_ready    (source_ready[SOURCE_SYNC]),
      .sync_host_record          (source_record[SOURCE_SYNC]),
      .host_code_write_valid     (host_code_write_valid),
      .code_host_write_ready     (code_host_write_ready),
      .host_code_write           (host_code_write)
  );

  // Bookkeeping
  int tests_passed = 0;
  int tests_failed = 0;
  int errors = 0;
  string test_name;

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 10) $display("  FAIL %s: %s (cycle %0d)", test_name, message, cycle);
    end
  endfunction

  task automatic begin_test(input string name);
    test_name = name;
    errors = 0;
    $display("test %s", name);
  endtask

  task automatic end_test();
    if (errors == 0) tests_passed++;
    else tests_failed++;
    $display("  %s: %s", test_name, errors == 0 ? "passed" : "failed");
  endtask

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge core_clk);
    $display("  FAIL watchdog: %0d clocks", WATCHDOG_CLOCKS);
    $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
    $finish;
  end

  sample_time_t sample_count;
  sample_time_t sample_offset;
  always @(posedge core_clk) sample_count <= core_rst_n ? sample_count + 1 : '0;
  assign sample_time = sample_count + sample_offset;

  // AXI4-Lite master
  int lite_gap = 3;

  task automatic lite_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    fork
      begin
        repeat ($urandom_range(0, lite_gap)) @(posedge core_clk);
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr  <= addr;
        do @(posedge core_clk); while (!s_axil_awready);
        s_axil_awvalid <= 1'b0;
      end
      begin
        repeat ($urandom_range(0, lite_gap)) @(posedge core_clk);
        s_axil_wvalid <= 1'b1;
        s_axil_wdata  <= data;
        s_axil_wstrb  <= strb;
        do @(posedge core_clk); while (!s_axil_wready);
        s_axil_wvalid <= 1'b0;
      end
    join
    repeat ($urandom_range(0, lite_gap)) @(posedge core_clk);
    s_axil_bready <= 1'b1;
    do @(posedge core_clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
  endtask

  task automatic lite_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    repeat ($urandom_range(0, lite_gap)) @(posedge core_clk);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= addr;
    do @(posedge core_clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    repeat ($urandom_range(0, lite_gap)) @(posedge core_clk);
    s_axil_rready <= 1'b1;
    do @(posedge core_clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    lite_write(addr, data, 4'hF, resp);
    check(resp == OKAY, $sformatf("write 0x%04h got response %0d", addr, resp));
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    lite_read(addr, data, resp);
    check(resp == OKAY, $sformatf("read 0x%04h got response %0d", addr, resp));
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    read_reg(addr, data);
    check(data == expected, $sformatf("0x%04h reads 0x%08h, expected 0x%08h", addr, data, expected
          ));
  endtask

  // AXI4 memory slave
  typedef struct {
    longint due;
    logic [1:0] resp;
  } response_t;

  logic [63:0] memory[logic [39:0]];
  logic [39:0] aw_queue[$];
  logic [63:0] beat_queue[$];
  int burst_beats_done[$];
  response_t b_queue[$];
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int b_latency_max = 0;
  int bursts_paired = 0;
  int error_at_burst = -1;
  int beats_in_burst = 0;
  int responses_sent = 0;
  int error_response_index = -1;
  int awlen_errors = 0;

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      aw_queue.delete();
      beat_queue.delete();
      burst_beats_done.delete();
      b_queue.delete();
      beats_in_burst = 0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_bresp   <= OKAY;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_queue.push_back(m_axi_awaddr);
        if (m_axi_awlen != 8'd7 || m_axi_awsize != 3'd3 || m_axi_awburst != 2'b01
            || m_axi_awid != '0 || m_axi_awcache != 4'b0011 || m_axi_awprot != '0)
          awlen_errors++;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        beat_queue.push_back(m_axi_wdata);
        beats_in_burst++;
        if (m_axi_wstrb != 8'hFF) awlen_errors++;
        if (m_axi_wlast) begin
          burst_beats_done.push_back(beats_in_burst);
          beats_in_burst = 0;
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (m_axi_bresp != OKAY && error_response_index < 0) error_response_index = responses_sent;
        void'(b_queue.pop_front());
        responses_sent++;
      end

      while (aw_queue.size() > 0 && burst_beats_done.size() > 0) begin
        logic [39:0] address;
        int beats;
        response_t response;
        address = aw_queue.pop_front();
        beats   = burst_beats_done.pop_front();
        if (beats != 8) awlen_errors++;
        response.resp = (bursts_paired == error_at_burst) ? SLVERR : OKAY;
        response.due  = cycle + longint'($urandom_range(0, b_latency_max));
        for (int beat = 0; beat < beats; beat++) begin
          logic [63:0] data;
          data = beat_queue.pop_front();
          if (response.resp == OKAY) memory[address+40'(8*beat)] = data;
        end
        b_queue.push_back(response);
        bursts_paired++;
      end

      m_axi_awready <= ($urandom_range(0, 99) < aw_ready_percent);
      m_axi_wready  <= ($urandom_range(0, 99) < w_ready_percent);
      if (b_queue.size() > 0 && b_queue[0].due <= cycle + 1) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= b_queue[0].resp;
      end else begin
        m_axi_bvalid <= 1'b0;
      end
    end
  end
  assign m_axi_bid = '0;

  // Channel manager stand-in
  typedef struct {
    logic [15:0] cmd_id;
    opcode_e opcode;
    ack_status_e status;
    logic [7:0] channel;
    logic [15:0] generation;
    logic [37:0] start_block;
    logic [15:0] detail;
    bit seen;
  } expected_ack_t;

  expected_ack_t expected_acks[int];
  cmd_t expected_to_mgr[int];
  cmd_t mgr_received[$];
  ack_t mgr_ack_queue[$];
  int mgr_ready_percent = 100;
  bit mgr_hold = 0;
  int mgr_unexpected = 0;

  // While set, the stand-ins leave their acknowledgment outputs to the reset probe
  bit ack_probe = 0;

  always @(posedge core_clk) begin
    if (ack_probe) begin
      mgr_host_cmd_ready <= 1'b0;
    end else if (!core_rst_n) begin
      mgr_received.delete();
      mgr_ack_queue.delete();
      mgr_host_cmd_ready <= 1'b0;
      mgr_host_ack_valid <= 1'b0;
      mgr_host_ack <= '0;
    end else begin
      if (host_mgr_cmd_valid && mgr_host_cmd_ready) begin
        ack_t ack;
        int   id;
        id = int'(host_mgr_cmd.cmd_id);
        mgr_received.push_back(host_mgr_cmd);
        if (!expected_to_mgr.exists(id) || expected_to_mgr[id] != host_mgr_cmd) mgr_unexpected++;
        ack = '0;
        ack.cmd_id = host_mgr_cmd.cmd_id;
        ack.opcode = host_mgr_cmd.opcode;
        ack.status = ($urandom_range(0, 3) == 0) ? ACK_BAD_STATE : ACK_OK;
        ack.channel = host_mgr_cmd.args[0][5:0];
        ack.generation = 16'($urandom);
        ack.start_block = 38'({$urandom, $urandom});
        mgr_ack_queue.push_back(ack);
        expected_acks[id] = '{
            ack.cmd_id,
            ack.opcode,
            ack.status,
            8'(ack.channel),
            ack.generation,
            ack.start_block,
            16'h0,
            0
        };
      end
      mgr_host_cmd_ready <= !mgr_hold && ($urandom_range(0, 99) < mgr_ready_percent);
      if (mgr_host_ack_valid && host_mgr_ack_ready) begin
        void'(mgr_ack_queue.pop_front());
        mgr_host_ack_valid <= 1'b0;
      end else if (!mgr_host_ack_valid && mgr_ack_queue.size() > 0 && $urandom_range(
              0, 3
          ) == 0) begin
        mgr_host_ack_valid <= 1'b1;
        mgr_host_ack <= mgr_ack_queue[0];
      end
    end
  end

  // Search stand-in, one acknowledgment per command like the search's own
  // check pipeline, and ready low for two clocks after each command
  cmd_t expected_to_search[int];
  cmd_t search_received[$];
  ack_t search_ack_queue[$];
  int search_ready_percent = 100;
  int search_unexpected = 0;
  int search_busy_clocks = 0;

  function automatic bit search_cmd_matches(input cmd_t received, input cmd_t expected);
    // ABORT names no descriptor, so its descriptor field is not compared
    if (received.opcode != expected.opcode || received.cmd_id != expected.cmd_id
        || received.args != expected.args)
      return 0;
    return received.opcode != OP_ACQ || received.desc == expected.desc;
  endfunction

  always @(posedge core_clk) begin
    if (ack_probe) begin
      search_host_cmd_ready <= 1'b0;
    end else if (!core_rst_n) begin
      search_received.delete();
      search_ack_queue.delete();
      search_host_cmd_ready <= 1'b0;
      search_host_ack_valid <= 1'b0;
      search_host_ack <= '0;
      search_busy_clocks = 0;
    end else begin
      if (host_search_cmd_valid && search_host_cmd_ready) begin
        ack_t ack;
        int id;
        ack_status_e acq_statuses[4] = '{ACK_OK, ACK_BUSY, ACK_BAD_SEARCH, ACK_ABORTED};
        id = int'(host_search_cmd.cmd_id);
        search_received.push_back(host_search_cmd);
        if (!expected_to_search.exists(
                id
            ) || !search_cmd_matches(
                host_search_cmd, expected_to_search[id]
            ))
          search_unexpected++;
        ack = '0;
        ack.cmd_id = host_search_cmd.cmd_id;
        ack.opcode = host_search_cmd.opcode;
        ack.status = (host_search_cmd.opcode == OP_ACQ) ? acq_statuses[$urandom_range(0, 3)] :
            ACK_OK;
        ack.detail = (host_search_cmd.opcode == OP_ACQ) ? host_search_cmd.args[0][15:0] : 16'h0;
        search_ack_queue.push_back(ack);
        expected_acks[id] = '{
            ack.cmd_id,
            ack.opcode,
            ack.status,
            8'd0,
            16'd0,
            38'd0,
            ack.detail,
            0
        };
        search_busy_clocks = 2;
      end
      if (search_busy_clocks > 0) begin
        search_host_cmd_ready <= 1'b0;
        search_busy_clocks--;
      end else begin
        search_host_cmd_ready <= ($urandom_range(0, 99) < search_ready_percent);
      end
      if (search_host_ack_valid && host_search_ack_ready) begin
        void'(search_ack_queue.pop_front());
        search_host_ack_valid <= 1'b0;
      end else if (!search_host_ack_valid && search_ack_queue.size() > 0 && $urandom_range(
              0, 3
          ) == 0) begin
        search_host_ack_valid <= 1'b1;
        search_host_ack <= search_ack_queue[0];
      end
    end
  end

  // Record sources (channel manager, correlator, loops, search, sync)
  record_t source_pending[NUM_SOURCES][$];
  record_t source_expected[NUM_SOURCES][int];
  int source_serial[NUM_SOURCES];
  int source_next_seen[NUM_SOURCES];
  int source_gap_percent = 50;

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    always @(posedge core_clk) begin
      if (!core_rst_n) begin
        source_pending[source].delete();
        source_valid[source]  <= 1'b0;
        source_record[source] <= '0;
      end else begin
        logic holding;
        holding = source_valid[source] && !source_ready[source];
        if (source_valid[source] && source_ready[source]) void'(source_pending[source].pop_front());
        if (!holding) begin
          if (source_pending[source].size() > 0 && $urandom_range(
                  0, 99
              ) >= source_gap_percent) begin
            source_valid[source]  <= 1'b1;
            source_record[source] <= source_pending[source][0];
          end else begin
            source_valid[source] <= 1'b0;
          end
        end
      end
    end
  end

  function automatic record_t make_source_record(input int source);
    record_t record;
    record_type_e types[NUM_SOURCES] = '{REC_SWAP, REC_LATCH, REC_UPDATE, REC_ACQ, REC_SYNC};
    record = '0;
    record.rtype = types[source];
    record.channel = 8'($urandom_range(0, NUM_CHANNELS - 1));
    record.generation = 16'($urandom);
    record.sample_time = {16'($urandom), 32'($urandom)};
    record.flags = 16'($urandom_range(0, 31));
    for (int word = 0; word < PAYLOAD_W / 32; word++) record.payload[32*word+:32] = $urandom;
    record.payload[63:0] = {8'(source), 24'h0, 32'(source_serial[source])};
    return record;
  endfunction

  task automatic inject(input int source, input int count);
    for (int index = 0; index < count; index++) begin
      record_t record;
      record = make_source_record(source);
      source_expected[source][source_serial[source]] = record;
      source_pending[source].push_back(record);
      source_serial[source]++;
    end
  endtask

  function automatic int pending_total();
    int total = 0;
    for (int source = 0; source < NUM_SOURCES; source++) total += source_pending[source].size();
    return total;
  endfunction

  // Firmware side of the ring
  logic [39:0] ring_base;
  int ring_size_log2;
  int consumed;
  int seq_expected;
  int seq_gap_at;
  int seq_gap;
  int overflow_expected;
  int overflow_seen;
  int source_records_seen;
  int ack_records_seen;
  int overflow_index;
  int overflow_sum;

  function automatic void reset_ring_model();
    consumed = 0;
    seq_expected = 0;
    seq_gap_at = -1;
    seq_gap = 0;
    overflow_expected = -1;
    overflow_seen = 0;
    overflow_sum = 0;
    source_records_seen = 0;
    ack_records_seen = 0;
    memory.delete();
    for (int source = 0; source < NUM_SOURCES; source++) begin
      source_expected[source].delete();
      source_serial[source] = 0;
      source_next_seen[source] = 0;
    end
    expected_acks.delete();
    expected_to_mgr.delete();
    expected_to_search.delete();
  endfunction

  function automatic void check_record(input record_t record, input int index);
    int expected_seq;
    expected_seq = seq_expected + ((index == seq_gap_at) ? seq_gap : 0);
    check(record.seq == SEQ_W'(expected_seq), $sformatf(
          "record %0d has seq %0d, expected %0d", index, record.seq, expected_seq));
    seq_expected = expected_seq + 1;
    case (record.rtype)
      REC_ACK: begin
        int id;
        id = int'(record.payload[15:0]);
        ack_records_seen++;
        if (!expected_acks.exists(id)) begin
          check(0, $sformatf("ACK for unknown command %0d", id));
        end else begin
          expected_ack_t expected;
          expected = expected_acks[id];
          check(!expected.seen, $sformatf("second ACK for command %0d", id));
          expected_acks[id].seen = 1;
          check(
              record.payload[23:16] == expected.opcode && record.payload[31:24] == expected.status
                && record.channel == expected.channel && record.generation == expected.generation
                && record.payload[101:64] == expected.start_block,
              $sformatf(
              "ACK %0d: opcode %0h status %0h channel %0d generation %0h",
              id,
              record.payload[23:16],
              record.payload[31:24],
              record.channel,
              record.generation
              ));
          check(record.payload[47:32] == expected.detail, $sformatf(
                "ACK %0d: detail %0h, expected %0h", id, record.payload[47:32], expected.detail));
        end
      end
      REC_OVERFLOW: begin
        // A negative expectation accepts any count and only adds it up
        overflow_seen++;
        overflow_index = index;
        overflow_sum += int'(record.payload[31:0]);
        if (overflow_expected >= 0) begin
          check(record.payload[31:0] == 32'(overflow_expected), $sformatf(
                "OVERFLOW record counts %0d, expected %0d", record.payload[31:0], overflow_expected
                ));
        end else begin
          check(record.payload[31:0] != 0, "OVERFLOW record with a zero count");
        end
      end
      default: begin
        int source;
        int serial;
        record_t expected;
        source = int'(record.payload[63:56]);
        serial = int'(record.payload[31:0]);
        source_records_seen++;
        if (source >= NUM_SOURCES || !source_expected[source].exists(serial)) begin
          check(0, $sformatf("record %0d is not one that was sent", index));
        end else begin
          check(serial >= source_next_seen[source], $sformatf(
                "source %0d record %0d repeated or out of order", source, serial));
          source_next_seen[source] = serial + 1;
          expected = source_expected[source][serial];
          expected.seq = record.seq;
          check(record == expected, $sformatf("source %0d record %0d corrupted", source, serial));
        end
      end
    endcase
  endfunction

  task automatic consume(input bit advance_read);
    logic [31:0] done;
    read_reg(RING_DONE, done);
    while (consumed < int'(done)) begin
      record_t record;
      logic [39:0] slot_address;
      slot_address = ring_base + 40'(64 * (consumed % (1 << ring_size_log2)));
      for (int beat = 0; beat < 8; beat++) begin
        logic [39:0] address;
        address = slot_address + 40'(8 * beat);
        if (memory.exists(address)) record[64*beat+:64] = memory[address];
        else record[64*beat+:64] = 'x;
      end
      check_record(record, consumed);
      consumed++;
    end
    if (advance_read) write_reg(RING_READ, 32'(consumed));
  endtask

  task automatic setup_ring(input logic [39:0] base, input int size_log2);
    ring_base = base;
    ring_size_log2 = size_log2;
    write_reg(RING_BASE_LO, base[31:0]);
    write_reg(RING_BASE_HI, {24'b0, base[39:32]});
    write_reg(RING_SIZE_LOG2, 32'(size_log2));
    write_reg(RING_CTRL, 32'd1);
  endtask

  // Consume until the sources are empty and the ring has been still for a while
  task automatic drain_all(input int limit_clocks);
    longint start;
    int idle_polls;
    int last;
    start = cycle;
    idle_polls = 0;
    while (cycle - start < limit_clocks && idle_polls < 3) begin
      last = consumed;
      consume(1);
      if (pending_total() == 0 && consumed == last) idle_polls++;
      else idle_polls = 0;
      repeat (100) @(posedge core_clk);
    end
    check(idle_polls >= 3, "ring did not go idle");
  endtask

  function automatic int seq_total();
    int total = 0;
    for (int source = 0; source < NUM_SOURCES; source++) total += source_serial[source];
    return total + expected_acks.size();
  endfunction

  task automatic apply_reset(input int clocks);
    core_rst_n <= 1'b0;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_bready <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_rready <= 1'b0;
    repeat (clocks) @(posedge core_clk);
    core_rst_n <= 1'b1;
  endtask

  // Tests
  logic [31:0] data;
  logic [ 1:0] resp;
  logic [ 7:0] descriptor_spc[8];

  task automatic test_reset_values();
    begin_test("reset_values");
    expect_reg(ID, 32'h5050_5942);
    expect_reg(VERSION, 32'h0001_0000);
    expect_reg(PARAMS, {8'b0, 16'(NUM_LANES), 8'(NUM_CHANNELS)});
    expect_reg(CTRL, 0);
    expect_reg(STATUS, 0);
    expect_reg(IRQ_STATUS, 0);
    expect_reg(IRQ_MASK, 0);
    expect_reg(CMD_STATUS, 0);
    expect_reg(RING_SIZE_LOG2, 4);
    expect_reg(RING_DONE, 0);
    expect_reg(RING_CTRL, 0);
    expect_reg(DROP_COUNT, 0);
    expect_reg(CODE_ADDR, 0);
    for (int word = 0; word < 5; word++) expect_reg(DESC_BASE + 16'(4 * word), 0);
    check(irq == 1'b0, "irq high after reset");
    end_test();
  endtask

  task automatic test_register_access();
    logic [31:0] value;
    logic [15:0] unmapped[7] = '{
        16'h000C,
        16'h0028,
        16'h0050,
        16'h0084,
        16'h00FC,
        16'h0200,
        16'hFFFC
    };
    begin_test("register_access");

    // Read back what was written, with the reserved bits masked
    value = $urandom;
    write_reg(CTRL, value);
    expect_reg(CTRL, value & 32'h3);
    check(host_cfg.two_bit_samples == value[0] && host_cfg.update_records == value[1],
          "host_cfg does not follow CTRL");
    for (int arg = 0; arg < 6; arg++) begin
      value = $urandom;
      write_reg(CMD_ARG0 + 16'(4 * arg), value);
      expect_reg(CMD_ARG0 + 16'(4 * arg), value);
    end
    value = $urandom;
    write_reg(SNAP_THRESHOLD, value);
    expect_reg(SNAP_THRESHOLD, value & 32'hFFFF);
    check(host_cfg.snapshot_threshold == value[15:0], "host_cfg threshold");
    value = $urandom;
    write_reg(BOC_MASK_LO, value);
    write_reg(BOC_MASK_HI, 32'hFFFF_FFFF);
    expect_reg(BOC_MASK_LO, value);
    expect_reg(BOC_MASK_HI, 1);
    check(host_cfg.boc_mask == {1'b1, value}, "host_cfg BOC mask");
    value = $urandom;
    write_reg(RING_WATERMARK, value);
    expect_reg(RING_WATERMARK, value);
    write_reg(RING_WATERMARK, 0);
    write_reg(RING_BASE_LO, 32'hFFFF_FFFF);
    expect_reg(RING_BASE_LO, 32'hFFFF_FFC0);
    write_reg(RING_BASE_HI, 32'hFFFF_FFFF);
    expect_reg(RING_BASE_HI, 32'hFF);
    write_reg(IRQ_MASK, 32'hFFFF_FFFF);
    expect_reg(IRQ_MASK, 32'h7F);
    write_reg(IRQ_MASK, 0);

    // Size is clamped to 4..20
    write_reg(RING_SIZE_LOG2, 2);
    expect_reg(RING_SIZE_LOG2, 4);
    write_reg(RING_SIZE_LOG2, 31);
    expect_reg(RING_SIZE_LOG2, 20);
    write_reg(RING_SIZE_LOG2, 9);
    expect_reg(RING_SIZE_LOG2, 9);

    // Byte strobes
    write_reg(CMD_ARG0, 32'h1122_3344);
    lite_write(CMD_ARG0, 32'hAABB_CCDD, 4'b0101, resp);
    check(resp == OKAY, "strobed write response");
    expect_reg(CMD_ARG0, 32'h11BB_33DD);

    // Descriptors
    for (int index = 0; index < 8; index++) begin
      logic [15:0] base;
      base  = DESC_BASE + 16'(32 * index);
      value = $urandom;
      write_reg(base, value);
      expect_reg(base, value & 32'h0000_133F);
      for (int word = 1; word < 5; word++) begin
        value = $urandom;
        write_reg(base + 16'(4 * word), value);
        expect_reg(base + 16'(4 * word), value);
      end
      for (int word = 5; word < 8; word++) begin
        write_reg(base + 16'(4 * word), 32'hFFFF_FFFF);
        expect_reg(base + 16'(4 * word), 0);
      end
    end

    // Read-only registers ignore writes
    write_reg(ID, 0);
    expect_reg(ID, 32'h5050_5942);
    write_reg(RING_DONE, 32'h55);
    expect_reg(RING_DONE, 0);
    lite_read(CMD_PUSH, data, resp);
    check(resp == OKAY && data == 0, "CMD_PUSH reads 0");

    // Unmapped addresses
    foreach (unmapped[index]) begin
      logic [15:0] address;
      address = unmapped[index];
      lite_write(address, 32'hFFFF_FFFF, 4'hF, resp);
      check(resp == SLVERR, $sformatf("write 0x%04h not SLVERR", address));
      lite_read(address, data, resp);
      check(resp == SLVERR && data == 0, $sformatf("read 0x%04h not SLVERR 0", address));
    end
    end_test();
  endtask

  task automatic test_sample_time();
    logic [31:0] low;
    logic [31:0] high;
    sample_time_t start_time;
    begin_test("sample_time_capture");
    // The low word wraps just before the read, and the time jumps before the
    // high read, which must still return the part captured with the low word
    @(posedge core_clk);
    sample_offset = 48'hABCD_FFFF_FFFC - sample_count;
    start_time = 48'hABCD_FFFF_FFFC;
    read_reg(SAMPLE_TIME_LO, low);
    @(posedge core_clk);
    sample_offset = 48'h1111_0000_0000 - sample_count;
    repeat (10) @(posedge core_clk);
    read_reg(SAMPLE_TIME_HI, high);
    check(high == 32'hABCD || high == 32'hABCE, $sformatf("captured high part 0x%08h", high));
    check({high[15:0], low} >= start_time && {high[15:0], low} < start_time + 48'd64, $sformatf(
          "sample time %0h", {high[15:0], low}));
    end_test();
  endtask

  task automatic test_code_load();
    int latency;
    longint handshake_cycle;
    begin_test("code_load");
    write_reg(CODE_ADDR, 32'h0001_0010);
    for (int word = 0; word < 6; word++) begin
      logic [63:0] value;
      longint start;
      value = {$urandom, $urandom};
      write_reg(CODE_DATA_LO, value[31:0]);
      latency = $urandom_range(0, 20);
      start = cycle;
      handshake_cycle = -1;
      fork
        begin
          repeat (latency) @(posedge core_clk);
          code_host_write_ready <= 1'b1;
          do @(posedge core_clk); while (!host_code_write_valid);
          handshake_cycle = cycle;
          check(
              host_code_write.data == value && host_code_write.secondary == (word < 3)
                && host_code_write.addr == 13'(word < 3 ? 16 + word : 100 + word - 3),
              $sformatf("code word %0d", word));
          code_host_write_ready <= 1'b0;
        end
        begin
          lite_write(CODE_DATA_HI, value[63:32], 4'hF, resp);
          check(resp == OKAY, "CODE_DATA_HI response");
          check(handshake_cycle >= 0 && cycle > handshake_cycle,
                "B response before the table took the word");
        end
      join
      if (word == 2) write_reg(CODE_ADDR, 100);
    end
    expect_reg(CODE_ADDR, 103);
    end_test();
  endtask

  function automatic void expect_local_ack(input int id, input logic [7:0] opcode,
                                           input logic [31:0] arg0, input logic [7:0] status);
    expected_ack_t ack;
    ack.cmd_id = 16'(id);
    ack.opcode = opcode_e'(opcode);
    ack.status = ack_status_e'(status);
    ack.channel = (opcode == OP_TRK || opcode == OP_RECFG || opcode == OP_STOP
                   || opcode == OP_SYNC) ? {2'b0, arg0[5:0]} : 8'd0;
    ack.generation = 0;
    ack.start_block = 0;
    ack.detail = 0;
    ack.seen = 0;
    expected_acks[id] = ack;
  endfunction

  // Reference of the dispatcher checks, written from the command tables
  int next_cmd_id;
  logic [31:0] pushed_args[6];

  task automatic push_command(input logic [7:0] opcode, input bit expect_accept);
    logic [31:0] arg0;
    cmd_t expected;
    bit to_mgr;
    bit to_search;
    logic [7:0] status;
    for (int arg = 0; arg < 6; arg++) begin
      pushed_args[arg] = $urandom;
    end
    // Mostly sensible channels and descriptors, sometimes out of range
    pushed_args[0][5:0] = 6'($urandom_range(0, NUM_CHANNELS + 3));
    arg0 = pushed_args[0];
    for (int arg = 0; arg < 6; arg++) write_reg(CMD_ARG0 + 16'(4 * arg), pushed_args[arg]);
    lite_write(CMD_PUSH, {24'($urandom), opcode}, 4'hF, resp);
    if (!expect_accept) begin
      check(resp == SLVERR, "push into a full queue not SLVERR");
      return;
    end
    check(resp == OKAY, "push not accepted");
    to_mgr = 0;
    to_search = 0;
    status = ACK_OK;
    case (opcode)
      OP_TRK: begin
        if (arg0[5:0] >= NUM_CHANNELS) status = ACK_BAD_CHANNEL;
        else if (descriptor_spc[arg0[10:8]][5:0] == 0) status = ACK_BAD_DESCRIPTOR;
        else to_mgr = 1;
      end
      OP_RECFG, OP_STOP, OP_SYNC: begin
        if (arg0[5:0] >= NUM_CHANNELS) status = ACK_BAD_CHANNEL;
        else to_mgr = 1;
      end
      OP_LATCH: to_mgr = 1;
      OP_ACQ, OP_ABORT: to_search = 1;
      default: status = ACK_BAD_OPCODE;
    endcase
    if (to_mgr) begin
      expected = '0;
      expected.cmd_id = 16'(next_cmd_id);
      expected.opcode = opcode_e'(opcode);
      for (int arg = 0; arg < 6; arg++) expected.args[arg] = pushed_args[arg];
      expected.desc = read_descriptor(int'(arg0[10:8]));
      expected_to_mgr[next_cmd_id] = expected;
    end else if (to_search) begin
      expected = '0;
      expected.cmd_id = 16'(next_cmd_id);
      expected.opcode = opcode_e'(opcode);
      for (int arg = 0; arg < 6; arg++) expected.args[arg] = pushed_args[arg];
      expected.desc = read_descriptor(int'(arg0[18:16]));
      expected_to_search[next_cmd_id] = expected;
    end else begin
      expect_local_ack(next_cmd_id, opcode, arg0, status);
    end
    next_cmd_id++;
  endtask

  descriptor_t descriptor_model[8];

  function automatic descriptor_t read_descriptor(input int index);
    return descriptor_model[index];
  endfunction

  task automatic program_descriptors();
    for (int index = 0; index < 8; index++) begin
      descriptor_t descriptor;
      logic [15:0] base;
      base = DESC_BASE + 16'(32 * index);
      descriptor.samples_per_chip = (index % 3 == 2) ? 6'd0 : 6'($urandom_range(1, 63));
      descriptor.modulation = modulation_e'($urandom_range(0, 2));
      descriptor.pilot = 1'($urandom);
      descriptor.chip_rate_word = $urandom;
      descriptor.if_word = $urandom;
      descriptor.carrier_ratio = $urandom;
      descriptor.subcarrier_word = $urandom;
      write_reg(
          base, {
          19'b0, descriptor.pilot, 2'b0, descriptor.modulation, 2'b0, descriptor.samples_per_chip});
      write_reg(base + 4, descriptor.chip_rate_word);
      write_reg(base + 8, descriptor.if_word);
      write_reg(base + 12, descriptor.carrier_ratio);
      write_reg(base + 16, descriptor.subcarrier_word);
      descriptor_model[index] = descriptor;
      descriptor_spc[index]   = {2'b0, descriptor.samples_per_chip};
    end
  endtask

  task automatic wait_acks_written(input int limit_clocks);
    longint start;
    start = cycle;
    while (cycle - start < limit_clocks) begin
      int unseen = 0;
      consume(1);
      foreach (expected_acks[id]) if (!expected_acks[id].seen) unseen++;
      if (unseen == 0 && expected_acks.size() >= next_cmd_id) break;
      repeat (50) @(posedge core_clk);
    end
  endtask

  task automatic test_commands();
    logic [7:0] opcodes[$];
    logic [31:0] irq_status;
    begin_test("commands");
    program_descriptors();
    write_reg(IRQ_MASK, 32'(1 << IRQ_CMD_REJECTED));
    mgr_ready_percent = 40;
    search_ready_percent = 50;
    opcodes = '{
        OP_TRK,
        OP_RECFG,
        OP_STOP,
        OP_LATCH,
        OP_ACQ,
        OP_ABORT,
        OP_SYNC,
        8'h00,
        8'h08,
        8'hFF
    };
    for (int index = 0; index < 60; index++) begin
      push_command(opcodes[$urandom_range(0, opcodes.size()-1)], 1);
      if (index % 8 == 0) consume(1);
    end
    wait_acks_written(20000);
    foreach (expected_acks[id])
      check(expected_acks[id].seen, $sformatf("no ACK for command %0d", id));
    check(expected_acks.size() == next_cmd_id, "commands without an ACK expectation");
    check(mgr_unexpected == 0, $sformatf("%0d commands reached the manager wrongly", mgr_unexpected
          ));
    check(mgr_received.size() == expected_to_mgr.size(), $sformatf(
          "manager got %0d commands, expected %0d", mgr_received.size(), expected_to_mgr.size()));
    check(search_unexpected == 0, $sformatf(
          "%0d commands reached the search wrongly", search_unexpected));
    check(search_received.size() == expected_to_search.size(), $sformatf(
          "search got %0d commands, expected %0d", search_received.size(), expected_to_search.size()
          ));
    read_reg(CMD_STATUS, data);
    check(data == {16'(next_cmd_id - 1), 16'd0}, $sformatf("CMD_STATUS 0x%08h", data));
    read_reg(IRQ_STATUS, irq_status);
    check(irq_status[IRQ_CMD_REJECTED] && irq, "CMD_REJECTED interrupt not raised");
    write_reg(IRQ_STATUS, 32'(1 << IRQ_CMD_REJECTED));
    read_reg(IRQ_STATUS, irq_status);
    check(!irq_status[IRQ_CMD_REJECTED], "CMD_REJECTED not cleared");
    repeat (3) @(posedge core_clk);
    check(!irq, "irq still high after clear");
    mgr_ready_percent = 100;
    search_ready_percent = 100;
    end_test();
  endtask

  task automatic test_queue_full();
    logic [31:0] status;
    begin_test("queue_full");
    write_reg(IRQ_STATUS, 32'h7F);
    mgr_hold = 1;
    // One command waits in the dispatcher, sixteen in the queue
    for (int index = 0; index < 17; index++) push_command(OP_LATCH, 1);
    repeat (10) @(posedge core_clk);
    read_reg(CMD_STATUS, status);
    check(status[4:0] == 5'd16, $sformatf("queue level %0d, expected 16", status[4:0]));
    push_command(OP_LATCH, 0);
    read_reg(STATUS, status);
    check(status[0], "STATUS.QUEUE_OVERFLOW not set");
    read_reg(IRQ_STATUS, status);
    check(status[IRQ_QUEUE_OVERFLOW], "IRQ_STATUS.QUEUE_OVERFLOW not set");
    read_reg(CMD_STATUS, status);
    check(status[31:16] == 16'(next_cmd_id - 1), "ID of a rejected push was counted");
    mgr_hold = 0;
    wait_acks_written(20000);
    foreach (expected_acks[id])
      check(expected_acks[id].seen, $sformatf("no ACK for command %0d", id));
    write_reg(STATUS, 32'h1);
    read_reg(STATUS, status);
    check(!status[0], "STATUS.QUEUE_OVERFLOW not cleared");
    end_test();
  endtask

  // Slow slave; light rounds fit in the FIFO and the ring, heavy rounds drop
  task automatic test_ring_stream();
    int injected;
    int seen_before;
    logic [31:0] drops;
    logic [31:0] drops_before;
    begin_test("ring_stream");
    aw_ready_percent = 30;
    w_ready_percent = 50;
    b_latency_max = 40;
    seen_before = source_records_seen;
    injected = 0;
    for (int round = 0; round < 4; round++) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        int count;
        count = $urandom_range(5, RECORD_FIFO_DEPTH / NUM_SOURCES);
        inject(source, count);
        injected += count;
      end
      drain_all(100000);
    end
    for (int source = 0; source < NUM_SOURCES; source++) begin
      check(source_next_seen[source] == source_serial[source], $sformatf(
            "source %0d: last record %0d of %0d in the ring",
            source,
            source_next_seen[source],
            source_serial[source]
            ));
    end
    check(source_records_seen - seen_before == injected, $sformatf(
          "%0d of %0d records in the ring", source_records_seen - seen_before, injected));
    expect_reg(DROP_COUNT, 0);

    overflow_expected = -1;
    overflow_sum = 0;
    read_reg(DROP_COUNT, drops_before);
    seen_before = source_records_seen;
    injected = 0;
    for (int round = 0; round < 3; round++) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        int count;
        count = $urandom_range(60, 120);
        inject(source, count);
        injected += count;
      end
      drain_all(200000);
    end
    read_reg(DROP_COUNT, drops);
    drops = drops - drops_before;
    check(drops > 0, "heavy rounds dropped nothing");
    check(overflow_sum == int'(drops), $sformatf(
          "OVERFLOW records count %0d, DROP_COUNT %0d", overflow_sum, drops));
    check(source_records_seen - seen_before == injected - int'(drops), $sformatf(
          "%0d records in the ring, %0d sent, %0d dropped",
          source_records_seen - seen_before,
          injected,
          drops
          ));
    check(awlen_errors == 0, "burst shape errors");
    end_test();
  endtask

  task automatic test_ring_full_drain();
    int held;
    int drops;
    int first_index;
    int seen_before;
    logic [31:0] status;
    logic [31:0] drops_before;
    begin_test("ring_full_drain");
    first_index   = consumed;
    seen_before   = source_records_seen;
    overflow_seen = 0;
    read_reg(DROP_COUNT, drops_before);
    aw_ready_percent = 70;
    w_ready_percent = 70;
    b_latency_max = 10;
    write_reg(IRQ_STATUS, 32'h7F);

    // Fill the 16 ring slots, then the 64 FIFO entries; the rest are dropped
    held  = 16 + RECORD_FIFO_DEPTH;
    drops = 37;
    inject(0, 16);
    while (pending_total() > 0) @(posedge core_clk);
    repeat (400) @(posedge core_clk);
    expect_reg(RING_DONE, 32'(consumed + 16));
    for (int index = 0; index < RECORD_FIFO_DEPTH + drops; index++) inject(index % NUM_SOURCES, 1);
    while (pending_total() > 0) @(posedge core_clk);
    repeat (400) @(posedge core_clk);
    expect_reg(RING_DONE, 32'(consumed + 16));
    expect_reg(DROP_COUNT, drops_before + 32'(drops));
    read_reg(IRQ_STATUS, status);
    check(status[IRQ_RECORD_DROP], "RECORD_DROP interrupt not set");
    overflow_expected = drops;
    drain_all(100000);
    repeat (500) @(posedge core_clk);
    consume(1);
    check(overflow_seen == 1, $sformatf("%0d OVERFLOW records", overflow_seen));
    check(overflow_index == first_index + held, $sformatf(
          "OVERFLOW record at %0d, expected %0d", overflow_index, first_index + held));
    check(source_records_seen - seen_before == held, $sformatf(
          "%0d records in the ring, expected %0d", source_records_seen - seen_before, held));
    end_test();
  endtask

  task automatic test_write_error();
    int before_error;
    int error_done;
    int dropped;
    int drops_before;
    int seen_before;
    logic [31:0] value;
    begin_test("write_error");
    read_reg(DROP_COUNT, value);
    drops_before  = int'(value);
    seen_before   = source_records_seen;
    overflow_seen = 0;
    write_reg(IRQ_STATUS, 32'h7F);
    write_reg(IRQ_MASK, 32'(1 << IRQ_WRITE_ERROR));
    aw_ready_percent = 80;
    w_ready_percent = 90;
    b_latency_max = 30;
    before_error = 11;
    error_at_burst = bursts_paired + before_error;
    error_response_index = -1;
    inject(0, 30);
    inject(1, 30);
    while (pending_total() > 0 && !irq) @(posedge core_clk);
    repeat (400) @(posedge core_clk);
    check(irq, "irq not raised by the write error");
    read_reg(STATUS, value);
    check(value[1] && !value[2], $sformatf("STATUS 0x%08h after the error", value));
    expect_reg(RING_CTRL, 0);
    read_reg(RING_DONE, value);
    error_done = int'(value);
    check(error_done == consumed + before_error, $sformatf(
          "RING_DONE %0d, expected %0d", error_done, consumed + before_error));
    dropped = responses_sent - error_response_index;
    read_reg(DROP_COUNT, value);
    check(dropped >= 1 && dropped <= 4, $sformatf("%0d bursts outstanding at the error", dropped));
    check(value == 32'(drops_before + dropped), $sformatf(
          "DROP_COUNT %0d, expected %0d", value, drops_before + dropped));
    consume(1);

    // Writer restarts at slot RING_DONE, after the lost records
    error_at_burst = -1;
    seq_gap_at = error_done;
    seq_gap = dropped;
    overflow_expected = dropped;
    write_reg(STATUS, 32'h2);
    write_reg(IRQ_STATUS, 32'h7F);
    write_reg(RING_CTRL, 1);
    drain_all(100000);
    repeat (500) @(posedge core_clk);
    consume(1);
    check(overflow_seen == 1, $sformatf("%0d OVERFLOW records", overflow_seen));
    check(source_records_seen - seen_before == 60 - dropped, $sformatf(
          "%0d records in the ring, expected %0d", source_records_seen - seen_before, 60 - dropped
          ));
    write_reg(IRQ_MASK, 0);
    end_test();
  endtask

  task automatic test_watermark();
    logic [31:0] status;
    begin_test("ring_watermark");
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_latency_max = 5;
    write_reg(IRQ_STATUS, 32'h7F);
    write_reg(RING_WATERMARK, 5);
    inject(2, 4);
    while (pending_total() > 0) @(posedge core_clk);
    repeat (200) @(posedge core_clk);
    read_reg(IRQ_STATUS, status);
    check(!status[IRQ_RING_WATERMARK], "watermark raised at 4 unread records");
    inject(2, 1);
    while (pending_total() > 0) @(posedge core_clk);
    repeat (200) @(posedge core_clk);
    read_reg(IRQ_STATUS, status);
    check(status[IRQ_RING_WATERMARK], "watermark not raised at 5 unread records");
    consume(1);
    write_reg(IRQ_STATUS, 32'(1 << IRQ_RING_WATERMARK));
    repeat (20) @(posedge core_clk);
    read_reg(IRQ_STATUS, status);
    check(!status[IRQ_RING_WATERMARK], "watermark raised again after the ring was read");
    write_reg(RING_WATERMARK, 0);
    end_test();
  endtask

  task automatic test_reset_mid_traffic();
    logic [31:0] value;
    begin_test("reset_mid_traffic");
    aw_ready_percent = 50;
    w_ready_percent = 50;
    b_latency_max = 20;
    inject(0, 40);
    inject(2, 40);
    fork
      begin
        for (int index = 0; index < 6; index++) push_command(OP_STOP, 1);
      end
      begin
        repeat (150) @(posedge core_clk);
      end
    join_any
    disable fork;
    apply_reset(3);

    // Access in the first clock after reset
    reset_ring_model();
    next_cmd_id = 0;
    lite_gap = 0;
    write_reg(CMD_ARG0, 32'h1234_5678);
    lite_gap = 3;
    expect_reg(CMD_ARG0, 32'h1234_5678);
    expect_reg(CMD_STATUS, 0);
    expect_reg(RING_DONE, 0);
    expect_reg(DROP_COUNT, 0);
    expect_reg(RING_CTRL, 0);
    program_descriptors();
    setup_ring(40'h12_3456_0000, 5);
    inject(1, 20);
    push_command(OP_ACQ, 1);
    drain_all(100000);
    repeat (300) @(posedge core_clk);
    consume(1);
    check(source_records_seen == 20 && ack_records_seen == 1, $sformatf(
          "%0d records and %0d ACKs after reset", source_records_seen, ack_records_seen));
    read_reg(RING_DONE, value);
    check(value == 21, $sformatf("RING_DONE %0d after reset", value));
    end_test();
  endtask

  // ACQ_DONE follows the search's done pulse, SYNC_DONE a sync record taken
  // by the arbiter, and STATUS.SNAPSHOT_VALID the search's snapshot flag
  task automatic test_search_sync_events();
    logic [31:0] value;
    begin_test("search_sync_events");
    write_reg(IRQ_MASK, 0);
    write_reg(IRQ_STATUS, 32'h7F);
    read_reg(IRQ_STATUS, value);
    check(value[IRQ_SYNC_DONE:IRQ_ACQ_DONE] == 2'b00, "ACQ_DONE or SYNC_DONE set without an event");

    search_host_snapshot_valid <= 1'b1;
    repeat (2) @(posedge core_clk);
    read_reg(STATUS, value);
    check(value[STATUS_SNAPSHOT_VALID], "STATUS.SNAPSHOT_VALID clear with a valid snapshot");
    search_host_snapshot_valid <= 1'b0;
    repeat (2) @(posedge core_clk);
    read_reg(STATUS, value);
    check(!value[STATUS_SNAPSHOT_VALID], "STATUS.SNAPSHOT_VALID set without a snapshot");

    search_host_acq_done <= 1'b1;
    @(posedge core_clk);
    search_host_acq_done <= 1'b0;
    repeat (3) @(posedge core_clk);
    read_reg(IRQ_STATUS, value);
    check(value[IRQ_ACQ_DONE] && !value[IRQ_SYNC_DONE], $sformatf(
          "IRQ_STATUS 0x%02h after a search finished", value));
    check(!irq, "irq high with ACQ_DONE masked");
    write_reg(IRQ_MASK, 32'(1 << IRQ_ACQ_DONE));
    repeat (3) @(posedge core_clk);
    check(irq, "irq low with ACQ_DONE set and enabled");
    write_reg(IRQ_STATUS, 32'(1 << IRQ_ACQ_DONE));
    repeat (3) @(posedge core_clk);
    check(!irq, "irq high after ACQ_DONE was cleared");

    write_reg(IRQ_MASK, 32'(1 << IRQ_SYNC_DONE));
    inject(SOURCE_SYNC, 1);
    while (pending_total() > 0) @(posedge core_clk);
    repeat (3) @(posedge core_clk);
    read_reg(IRQ_STATUS, value);
    check(value[IRQ_SYNC_DONE] && !value[IRQ_ACQ_DONE], $sformatf(
          "IRQ_STATUS 0x%02h after a sync record", value));
    check(irq, "irq low with SYNC_DONE set and enabled");
    write_reg(IRQ_STATUS, 32'(1 << IRQ_SYNC_DONE));

    // A search record alone raises neither bit
    inject(SOURCE_SEARCH, 1);
    while (pending_total() > 0) @(posedge core_clk);
    repeat (3) @(posedge core_clk);
    read_reg(IRQ_STATUS, value);
    check(value[IRQ_SYNC_DONE:IRQ_ACQ_DONE] == 2'b00, $sformatf(
          "IRQ_STATUS 0x%02h after a search record without the done pulse", value));
    write_reg(IRQ_MASK, 0);
    drain_all(20000);
    end_test();
  endtask

  // Both acknowledgment inputs are offered an acknowledgment through a core
  // reset. Neither may be taken while the reset is asserted or in the first
  // clock after it is released, the same rule as for every AXI channel.
  logic reset_seen_q = 1'b0;
  int   probe_violations = 0;

  always @(posedge core_clk) reset_seen_q <= core_rst_n;

  always @(negedge core_clk) begin
    if (ack_probe && (!core_rst_n || !reset_seen_q) &&
        (host_mgr_ack_ready || host_search_ack_ready)) begin
      probe_violations++;
      if (probe_violations <= 3)
        $display("  ack taken with core_rst_n %0b at cycle %0d", core_rst_n, cycle);
    end
  end

  task automatic test_reset_ack_ports();
    ack_t probe_ack;
    begin_test("reset_ack_ports");
    probe_violations = 0;
    probe_ack = '0;
    probe_ack.cmd_id = 16'hBEEF;
    probe_ack.opcode = OP_TRK;
    probe_ack.status = ACK_OK;
    ack_probe = 1;
    @(posedge core_clk);
    mgr_host_ack_valid <= 1'b1;
    mgr_host_ack <= probe_ack;
    search_host_ack_valid <= 1'b1;
    search_host_ack <= probe_ack;
    apply_reset(4);
    @(posedge core_clk);
    mgr_host_ack_valid <= 1'b0;
    search_host_ack_valid <= 1'b0;
    mgr_received.delete();
    mgr_ack_queue.delete();
    search_received.delete();
    search_ack_queue.delete();
    search_busy_clocks = 0;
    @(posedge core_clk);
    ack_probe = 0;
    check(probe_violations == 0, $sformatf(
          "%0d clocks with an acknowledgment taken in or right after reset", probe_violations));

    // Nothing of the offered acknowledgment reaches the ring
    reset_ring_model();
    next_cmd_id = 0;
    program_descriptors();
    setup_ring(40'h00_4000_0000, 5);
    push_command(OP_LATCH, 1);
    wait_acks_written(20000);
    drain_all(20000);
    check(ack_records_seen == 1, $sformatf(
          "%0d ACK records after reset, expected 1", ack_records_seen));
    end_test();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    s_axil_awvalid = 0;
    s_axil_wvalid = 0;
    s_axil_bready = 0;
    s_axil_arvalid = 0;
    s_axil_rready = 0;
    s_axil_awaddr = 0;
    s_axil_araddr = 0;
    s_axil_wdata = 0;
    s_axil_wstrb = 0;
    code_host_write_ready = 0;
    sample_offset = 0;
    sample_count = 0;
    reset_ring_model();
    next_cmd_id = 0;
    apply_reset(5);
    @(posedge core_clk);

    test_reset_values();
    test_register_access();
    test_sample_time();
    test_code_load();
    setup_ring(40'h00_8000_0000, 6);
    test_commands();
    test_queue_full();
    test_ring_stream();
    write_reg(RING_CTRL, 0);
    repeat (50) @(posedge core_clk);
    ring_base = 40'hF0_0000_1000;
    ring_size_log2 = 4;
    write_reg(RING_BASE_LO, 32'h0000_1000);
    write_reg(RING_BASE_HI, 32'hF0);
    write_reg(RING_SIZE_LOG2, 4);
    write_reg(RING_CTRL, 1);
    test_ring_full_drain();
    test_write_error();
    test_watermark();
    test_search_sync_events();
    test_reset_mid_traffic();
    test_reset_ack_ports();

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
