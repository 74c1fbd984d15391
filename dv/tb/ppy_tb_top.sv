// Top-level testbench: clocks, interfaces, the block and the selected tests
module ppy_tb_top;
  import ppy_pkg::*;
  import ppy_tb_pkg::*;

  parameter int NUM_CHANNELS = 8;
  parameter int NUM_LANES = 64;

  // 409.2 MHz core and 40.92 MHz front end, exactly 10:1 unless +fe_ppm is given
  localparam real CoreHalfPeriodNs = 1.221896;

  logic core_clk;
  logic fe_clk;
  real  fe_half_period_ns;
  real  fe_ppm;
  real  fe_start_ns;

  initial begin
    fe_ppm = 0.0;
    void'($value$plusargs("fe_ppm=%f", fe_ppm));
    fe_half_period_ns = 10.0 * CoreHalfPeriodNs / (1.0 + fe_ppm * 1e-6);
    fe_start_ns = 0.0;
    void'($value$plusargs("fe_start_ns=%f", fe_start_ns));
  end

  initial begin
    core_clk = 0;
    forever #(CoreHalfPeriodNs) core_clk = ~core_clk;
  end

  initial begin
    fe_clk = 0;
    #(0.5 + fe_start_ns);
    forever #(fe_half_period_ns) fe_clk = ~fe_clk;
  end

  ppy_tb_core_if core_if (.clk(core_clk));
  ppy_tb_fe_if fe_if (.clk(fe_clk));
  ppy_tb_axil_if axil_if (
      .clk  (core_clk),
      .rst_n(core_if.rst_n)
  );
  ppy_tb_axi_if axi_if (
      .clk  (core_clk),
      .rst_n(core_if.rst_n)
  );

  ppy_top #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_LANES   (NUM_LANES)
  ) dut (
      .fe_clk        (fe_clk),
      .fe_rst_n      (fe_if.rst_n),
      .fe_valid      (fe_if.valid),
      .fe_i          (fe_if.i),
      .fe_q          (fe_if.q),
      .core_clk      (core_clk),
      .core_rst_n    (core_if.rst_n),
      .s_axil_awvalid(axil_if.awvalid),
      .s_axil_awready(axil_if.awready),
      .s_axil_awaddr (axil_if.awaddr),
      .s_axil_awprot (axil_if.awprot),
      .s_axil_wvalid (axil_if.wvalid),
      .s_axil_wready (axil_if.wready),
      .s_axil_wdata  (axil_if.wdata),
      .s_axil_wstrb  (axil_if.wstrb),
      .s_axil_bvalid (axil_if.bvalid),
      .s_axil_bready (axil_if.bready),
      .s_axil_bresp  (axil_if.bresp),
      .s_axil_arvalid(axil_if.arvalid),
      .s_axil_arready(axil_if.arready),
      .s_axil_araddr (axil_if.araddr),
      .s_axil_arprot (axil_if.arprot),
      .s_axil_rvalid (axil_if.rvalid),
      .s_axil_rready (axil_if.rready),
      .s_axil_rdata  (axil_if.rdata),
      .s_axil_rresp  (axil_if.rresp),
      .m_axi_awvalid (axi_if.awvalid),
      .m_axi_awready (axi_if.awready),
      .m_axi_awid    (axi_if.awid),
      .m_axi_awaddr  (axi_if.awaddr),
      .m_axi_awlen   (axi_if.awlen),
      .m_axi_awsize  (axi_if.awsize),
      .m_axi_awburst (axi_if.awburst),
      .m_axi_awcache (axi_if.awcache),
      .m_axi_awprot  (axi_if.awprot),
      .m_axi_wvalid  (axi_if.wvalid),
      .m_axi_wready  (axi_if.wready),
      .m_axi_wdata   (axi_if.wdata),
      .m_axi_wstrb   (axi_if.wstrb),
      .m_axi_wlast   (axi_if.wlast),
      .m_axi_bvalid  (axi_if.bvalid),
      .m_axi_bready  (axi_if.bready),
      .m_axi_bid     (axi_if.bid),
      .m_axi_bresp   (axi_if.bresp),
      .irq           (core_if.irq)
  );

  ppy_tb_port_checker port_checker (
      .axil(axil_if),
      .axi (axi_if)
  );

  // Per-clock work of the running test's environment. An always block costs far less than a
  // forked task that wakes on every clock. It runs after the processes woken by the same edge
  // and sees the ports as they were before the edge.
  ppy_tb_env clocked_env;

  always @(posedge core_clk) begin
    if (clocked_env != null && clocked_env.clocked) begin
      clocked_env.memory.clock(axi_if.rst_n, axi_if.awvalid, axi_if.awaddr, axi_if.wvalid,
                               axi_if.wdata, axi_if.wlast, axi_if.bready);
      axi_if.awready <= clocked_env.memory.awready;
      axi_if.wready  <= clocked_env.memory.wready;
      axi_if.bvalid  <= clocked_env.memory.bvalid;
      axi_if.bresp   <= clocked_env.memory.bresp;
      clocked_env.core_clock(core_if.rst_n);
    end
  end

  // Front-end samples as the driver's process left them at this edge
  always @(posedge fe_clk) begin
    if (clocked_env != null && clocked_env.clocked) begin
      fe_if.valid <= clocked_env.fe.drive_valid;
      fe_if.i     <= clocked_env.fe.drive_i;
      fe_if.q     <= clocked_env.fe.drive_q;
    end
  end

  // Tests named in +test=a,b,... run in turn, each from both resets
  initial run_tests();

  task automatic run_tests();
    string names;
    string queue[$];
    longint unsigned seed = 1;
    int passed = 0;
    int failed = 0;
    ppy_tb_env env;

    ppy_tb_error_limit(1_000_000);
    if (!$value$plusargs("test=%s", names)) names = "smoke";
    void'($value$plusargs("seed=%d", seed));
    split(names, queue);
    $display("tb: %0d channels, %0d lanes, seed %0d, fe offset %.1f ppm", NUM_CHANNELS, NUM_LANES,
             seed, fe_ppm);

    foreach (queue[n]) begin
      ppy_tb_test test;
      int errors_before = ppy_tb_error_count();
      int unsigned model_before;
      realtime started = $realtime;
      env = new(core_if, fe_if, axil_if, axi_if, NUM_CHANNELS, NUM_LANES, seed + 64'(n));
      env.test_name = queue[n];
      test = make_test(queue[n], env);
      if (test == null) begin
        $error("no test named %s", queue[n]);
        failed++;
        continue;
      end
      model_before = env.model.error_count();
      clocked_env = env;
      env.start();
      test.run();
      env.summary();
      env.model.report();
      if (ppy_tb_error_count() == errors_before && env.model.error_count() == model_before) begin
        $display("test %s passed (%.3f ms simulated)", queue[n], ($realtime - started) / 1e6);
        passed++;
      end else begin
        $display("test %s FAILED: %0d errors, %0d model mismatches", queue[n],
                 ppy_tb_error_count() - errors_before, env.model.error_count() - model_before);
        failed++;
      end
      disable fork;
      clocked_env = null;
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb: %0d tests failed", failed);
    $finish;
  endtask

  function automatic void split(string text, ref string parts[$]);
    string part = "";
    for (int k = 0; k < text.len(); k++) begin
      if (text[k] == ",") begin
        if (part.len() > 0) parts.push_back(part);
        part = "";
      end else begin
        part = {part, string'(text[k])};
      end
    end
    if (part.len() > 0) parts.push_back(part);
  endfunction
endmodule
