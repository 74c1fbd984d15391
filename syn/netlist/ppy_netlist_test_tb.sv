// Directed top-level test for the synthesized netlist (Icarus) and the RTL (Verilator)

`timescale 1ns / 1ps

module ppy_netlist_test_tb;

  localparam real CoreHalf = 1.222;
  localparam real FeHalf = 12.219;
  localparam real Drive = 0.3;
  localparam integer WatchdogClocks = 20000;

  localparam [15:0] RegId = 16'h0000;
  localparam [15:0] RegVersion = 16'h0004;
  localparam [15:0] RegParams = 16'h0008;
  localparam [15:0] RegSampleTimeLo = 16'h0018;
  localparam [15:0] RegSampleTimeHi = 16'h001C;
  localparam [15:0] RegIrqStatus = 16'h0020;
  localparam [15:0] RegIrqMask = 16'h0024;
  localparam [15:0] RegCmdArg0 = 16'h0030;
  localparam [15:0] RegCmdPush = 16'h0048;
  localparam [15:0] RegCmdStatus = 16'h004C;
  localparam [15:0] RegRingBaseLo = 16'h0060;
  localparam [15:0] RegRingBaseHi = 16'h0064;
  localparam [15:0] RegRingSizeLog2 = 16'h0068;
  localparam [15:0] RegRingDone = 16'h006C;
  localparam [15:0] RegRingCtrl = 16'h007C;
  localparam [15:0] RegSnapThreshold = 16'h0080;
  localparam [15:0] RegBlockClocks = 16'h0088;
  localparam [15:0] RegBocMaskLo = 16'h00A0;

  localparam [7:0] OpAbort = 8'h02;
  localparam [7:0] OpStop = 8'h06;
  localparam [7:0] OpUnknown = 8'h3F;
  localparam [7:0] AckOk = 8'h00;
  localparam [7:0] AckBadOpcode = 8'h10;
  localparam [7:0] AckBadState = 8'h18;
  localparam [7:0] RecAck = 8'h01;

  localparam [39:0] RingBase = 40'h5A_0001_2340;
  localparam integer Records = 3;
  localparam integer BlockBudget = 7000;
  localparam integer EndClock = 12000;

  reg core_clk = 1'b0;
  reg fe_clk = 1'b0;
  reg core_rst_n = 1'b0;
  reg fe_rst_n = 1'b0;
  reg fe_valid = 1'b0;
  reg [3:0] fe_i = 4'd0;
  reg [3:0] fe_q = 4'd0;

  reg s_axil_awvalid = 1'b0;
  wire s_axil_awready;
  reg [15:0] s_axil_awaddr = 16'd0;
  reg [2:0] s_axil_awprot = 3'd0;
  reg s_axil_wvalid = 1'b0;
  wire s_axil_wready;
  reg [31:0] s_axil_wdata = 32'd0;
  reg [3:0] s_axil_wstrb = 4'd0;
  wire s_axil_bvalid;
  reg s_axil_bready = 1'b0;
  wire [1:0] s_axil_bresp;
  reg s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  reg [15:0] s_axil_araddr = 16'd0;
  reg [2:0] s_axil_arprot = 3'd0;
  wire s_axil_rvalid;
  reg s_axil_rready = 1'b0;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;

  wire m_axi_awvalid;
  reg m_axi_awready = 1'b0;
  wire [3:0] m_axi_awid;
  wire [39:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_wvalid;
  reg m_axi_wready = 1'b0;
  wire [63:0] m_axi_wdata;
  wire [7:0] m_axi_wstrb;
  wire m_axi_wlast;
  reg m_axi_bvalid = 1'b0;
  wire m_axi_bready;
  reg [3:0] m_axi_bid = 4'd0;
  reg [1:0] m_axi_bresp = 2'd0;
  wire irq;

`ifdef PPY_RTL
  ppy_top #(
      .NUM_CHANNELS(8),
      .NUM_LANES(64)
  ) dut (
`else
  ppy_top dut (
`endif
      .fe_clk(fe_clk),
      .fe_rst_n(fe_rst_n),
      .fe_valid(fe_valid),
      .fe_i(fe_i),
      .fe_q(fe_q),
      .core_clk(core_clk),
      .core_rst_n(core_rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .irq(irq)
  );

  always #(CoreHalf) core_clk = ~core_clk;
  always #(FeHalf) fe_clk = ~fe_clk;

  integer transcript;
  integer errors = 0;
  integer clock_count = 0;

  always @(posedge core_clk) clock_count <= clock_count + 1;

  task automatic fail(input [8*80-1:0] what);
    begin
      errors = errors + 1;
      $display("ERROR at clock %0d: %0s", clock_count, what);
    end
  endtask

  // Front end: a fixed LFSR sample stream once the front end leaves reset
  reg [15:0] lfsr = 16'hACE1;
  always @(posedge fe_clk) begin
    #(Drive);
    if (fe_rst_n) begin
      lfsr = {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      fe_valid = 1'b1;
      fe_i = lfsr[3:0];
      fe_q = lfsr[7:4];
    end
  end

  // Record memory: accepts every address and beat at once and answers OKAY
  reg [63:0] beats[0:8*Records-1];
  reg [39:0] burst_addr[0:Records-1];
  integer bursts_seen = 0;
  integer beats_seen = 0;
  integer responses_owed = 0;
  reg aw_fire, w_fire, b_fire;

  always @(negedge core_clk) begin
    aw_fire = m_axi_awvalid === 1'b1 && m_axi_awready;
    w_fire = m_axi_wvalid === 1'b1 && m_axi_wready;
    b_fire = m_axi_bvalid && m_axi_bready === 1'b1;
    if (m_axi_awvalid !== 1'b0 && m_axi_awvalid !== 1'b1) fail("m_axi_awvalid unknown");
    if (m_axi_wvalid !== 1'b0 && m_axi_wvalid !== 1'b1) fail("m_axi_wvalid unknown");
    if (m_axi_bready !== 1'b0 && m_axi_bready !== 1'b1) fail("m_axi_bready unknown");
    if (irq !== 1'b0 && irq !== 1'b1) fail("irq unknown");
    if (core_rst_n && ^{s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid} === 1'bx)
      fail("host port control output unknown");
    if (aw_fire) begin
      $fwrite(transcript, "clock %0d aw id %h addr %h len %h size %h burst %h cache %h prot %h\n", clock_count,
              m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
              m_axi_awprot);
      if (bursts_seen < Records) burst_addr[bursts_seen] = m_axi_awaddr;
      if (m_axi_awid !== 4'd0 || m_axi_awlen !== 8'd7 || m_axi_awsize !== 3'd3 || m_axi_awburst !== 2'd1)
        fail("record burst is not ID 0, 8 beats of 8 bytes, INCR");
      bursts_seen = bursts_seen + 1;
    end
    if (w_fire) begin
      $fwrite(transcript, "clock %0d w data %h strb %h last %b\n", clock_count, m_axi_wdata, m_axi_wstrb,
              m_axi_wlast);
      if (beats_seen < 8 * Records) beats[beats_seen] = m_axi_wdata;
      if (m_axi_wstrb !== 8'hFF) fail("record beat without every byte strobe");
      if (m_axi_wlast !== (beats_seen % 8 == 7)) fail("wlast not on the eighth beat");
      beats_seen = beats_seen + 1;
    end
  end

  always @(posedge core_clk) begin
    #(Drive);
    if (core_rst_n) begin
      m_axi_awready = 1'b1;
      m_axi_wready = 1'b1;
    end
    if (b_fire) begin
      m_axi_bvalid = 1'b0;
      responses_owed = responses_owed - 1;
    end
    if (w_fire && m_axi_wlast === 1'b1) responses_owed = responses_owed + 1;
    if (responses_owed > 0) m_axi_bvalid = 1'b1;
  end

  // Host port
  task automatic write_register(input [15:0] address, input [31:0] data, input [1:0] expected_resp);
    reg aw_done, w_done, aw_take, w_take, b_done;
    begin
      s_axil_awaddr = address;
      s_axil_awvalid = 1'b1;
      s_axil_wdata = data;
      s_axil_wstrb = 4'hF;
      s_axil_wvalid = 1'b1;
      s_axil_bready = 1'b1;
      aw_done = 1'b0;
      w_done = 1'b0;
      b_done = 1'b0;
      while (!b_done) begin
        @(negedge core_clk);
        aw_take = s_axil_awvalid && s_axil_awready === 1'b1;
        w_take = s_axil_wvalid && s_axil_wready === 1'b1;
        if (s_axil_bvalid === 1'b1) begin
          b_done = 1'b1;
          $fwrite(transcript, "clock %0d write %h data %h resp %h\n", clock_count, address, data, s_axil_bresp);
          if (s_axil_bresp !== expected_resp) fail("unexpected write response");
          if (!(aw_done && w_done)) fail("write response before address and data");
        end
        @(posedge core_clk);
        #(Drive);
        if (aw_take) begin
          aw_done = 1'b1;
          s_axil_awvalid = 1'b0;
        end
        if (w_take) begin
          w_done = 1'b1;
          s_axil_wvalid = 1'b0;
        end
      end
      s_axil_bready = 1'b0;
    end
  endtask

  task automatic read_register(input [15:0] address, output [31:0] data);
    reg ar_take, r_done;
    begin
      s_axil_araddr = address;
      s_axil_arvalid = 1'b1;
      s_axil_rready = 1'b1;
      r_done = 1'b0;
      while (!r_done) begin
        @(negedge core_clk);
        ar_take = s_axil_arvalid && s_axil_arready === 1'b1;
        if (s_axil_rvalid === 1'b1) begin
          r_done = 1'b1;
          data = s_axil_rdata;
          $fwrite(transcript, "clock %0d read %h data %h resp %h\n", clock_count, address, s_axil_rdata,
                  s_axil_rresp);
          if (s_axil_rresp !== 2'd0) fail("read response not OKAY");
          if (^s_axil_rdata === 1'bx) fail("read data unknown");
        end
        @(posedge core_clk);
        #(Drive);
        if (ar_take) s_axil_arvalid = 1'b0;
      end
      s_axil_rready = 1'b0;
    end
  endtask

  task automatic expect_register(input [15:0] address, input [31:0] expected);
    reg [31:0] data;
    begin
      read_register(address, data);
      if (data !== expected) begin
        $display("register %h reads %h, expected %h", address, data, expected);
        fail("register value");
      end
    end
  endtask

  task automatic push_command(input [7:0] opcode, input [31:0] argument0);
    begin
      write_register(RegCmdArg0, argument0, 2'd0);
      write_register(RegCmdPush, {24'd0, opcode}, 2'd0);
    end
  endtask

  // Acknowledgment of command n, found by its ID
  task automatic check_ack(input integer id, input [7:0] opcode, input [7:0] status, input [7:0] channel);
    integer record;
    integer found;
    begin
      found = -1;
      for (record = 0; record < Records; record = record + 1)
        if (beats[8*record][7:0] == RecAck && beats[8*record+2][15:0] == id) found = record;
      if (found < 0) fail("no acknowledgment record for a command");
      else begin
        $fwrite(transcript, "ack of command %0d in record %0d\n", id, found);
        if (beats[8*found+2][23:16] !== opcode) fail("acknowledgment opcode");
        if (beats[8*found+2][31:24] !== status) begin
          $display("command %0d acknowledged with status %h, expected %h", id, beats[8*found+2][31:24], status);
          fail("acknowledgment status");
        end
        if (beats[8*found][15:8] !== channel) fail("acknowledgment channel");
      end
    end
  endtask

  integer record;
  integer wait_clocks;
  reg [31:0] data;
  reg [8*256-1:0] transcript_name;

  initial begin
    if (!$value$plusargs("transcript=%s", transcript_name)) transcript_name = "transcript.txt";
    transcript = $fopen(transcript_name, "w");

    // Reset from X, released through the synchronizers
    repeat (8) @(posedge core_clk);
    @(posedge fe_clk) #3 fe_rst_n = 1'b1;
    @(posedge core_clk) #(Drive) core_rst_n = 1'b1;
    repeat (20) @(posedge core_clk);
    #(Drive);

    // Identification
    expect_register(RegId, 32'h5050_5942);
    expect_register(RegVersion, 32'h0001_0000);
    expect_register(RegParams, 32'h0000_4008);

    // Register write and read back
    write_register(RegSnapThreshold, 32'h0000_1234, 2'd0);
    write_register(RegBocMaskLo, 32'hDEAD_BEEF, 2'd0);
    write_register(RegIrqMask, 32'h0000_0002, 2'd0);
    write_register(RegRingBaseLo, RingBase[31:0], 2'd0);
    write_register(RegRingBaseHi, {24'd0, RingBase[39:32]}, 2'd0);
    write_register(RegRingSizeLog2, 32'd4, 2'd0);
    expect_register(RegSnapThreshold, 32'h0000_1234);
    expect_register(RegBocMaskLo, 32'hDEAD_BEEF);
    expect_register(RegIrqMask, 32'h0000_0002);
    expect_register(RegRingBaseLo, RingBase[31:0]);
    expect_register(RegRingBaseHi, {24'd0, RingBase[39:32]});
    expect_register(RegRingSizeLog2, 32'd4);
    write_register(RegRingCtrl, 32'd1, 2'd0);

    // Three commands: STOP of an idle channel, an unknown opcode and ABORT
    if (irq !== 1'b0) fail("irq before any command");
    push_command(OpStop, 32'd2);
    push_command(OpUnknown, 32'd5);
    push_command(OpAbort, 32'd0);

    wait_clocks = 0;
    while (beats_seen < 8 * Records && wait_clocks < WatchdogClocks) begin
      @(posedge core_clk);
      wait_clocks = wait_clocks + 1;
    end
    if (beats_seen < 8 * Records) fail("records missing at the watchdog");
    repeat (20) @(posedge core_clk);
    #(Drive);

    // Records, in ring order
    for (record = 0; record < bursts_seen && record < Records; record = record + 1) begin
      if (burst_addr[record] !== RingBase + 64 * record) fail("record address");
      if (beats[8*record][63:32] !== record) fail("record sequence number");
    end
    if (bursts_seen != Records) fail("record count");
    check_ack(0, OpStop, AckBadState, 8'd2);
    check_ack(1, OpUnknown, AckBadOpcode, 8'd0);
    check_ack(2, OpAbort, AckOk, 8'd0);

    // Status after the records
    expect_register(RegRingDone, Records);
    expect_register(RegCmdStatus, 32'h0002_0000);
    read_register(RegIrqStatus, data);
    if (data[1] !== 1'b1) fail("CMD_REJECTED not set");
    if (irq !== 1'b1) fail("irq not raised by CMD_REJECTED");
    write_register(RegIrqStatus, 32'h0000_0002, 2'd0);
    read_register(RegIrqStatus, data);
    if (data[1] !== 1'b0) fail("CMD_REJECTED not cleared");
    repeat (2) @(posedge core_clk);
    if (irq !== 1'b0) fail("irq still raised after the clear");

    // First block through the correlator, with no channel running
    while (clock_count < EndClock) @(posedge core_clk);
    #(Drive);
    read_register(RegBlockClocks, data);
    if (data[13:0] == 0 || data[13:0] > BlockBudget || data[29:16] < data[13:0])
      fail("BLOCK_CLOCKS out of range after the first block");
    read_register(RegSampleTimeLo, data);
    if (data < 1024) fail("fewer samples than one block");
    read_register(RegSampleTimeHi, data);
    if (data !== 32'd0) fail("sample time above 32 bits");

    for (record = 0; record < 8 * Records; record = record + 1)
      $fwrite(transcript, "beat %0d %h\n", record, beats[record]);
    $fwrite(transcript, "irq %b errors %0d\n", irq, errors);
    $fclose(transcript);
    $display("clocks run: %0d, records: %0d, errors: %0d", clock_count, bursts_seen, errors);
    if (errors == 0) $display("NETLIST TEST PASSED");
    else $display("NETLIST TEST FAILED");
    $finish;
  end

  initial begin
    #(2.0 * CoreHalf * (WatchdogClocks + 5000));
    $display("watchdog: test still running after %0d clocks", WatchdogClocks + 5000);
    $display("NETLIST TEST FAILED");
    $finish;
  end

endmodule
