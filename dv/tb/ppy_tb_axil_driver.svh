// AXI4-Lite master with random valid delays and independent AW and W
class ppy_tb_axil_driver;
  virtual ppy_tb_axil_if vif;
  ppy_tb_rng             rng;
  semaphore              write_lock;
  semaphore              read_lock;
  int unsigned           max_delay;
  int unsigned           ready_percent;

  function new(virtual ppy_tb_axil_if port, ppy_tb_rng delays);
    vif = port;
    rng = delays;
    write_lock = new(1);
    read_lock = new(1);
    max_delay = 3;
    ready_percent = 60;
  endfunction

  // Master side of ARESETn: drop every request at once
  function void clear();
    vif.awvalid = 0;
    vif.wvalid  = 0;
    vif.bready  = 0;
    vif.arvalid = 0;
    vif.rready  = 0;
    vif.awaddr  = '0;
    vif.wdata   = '0;
    vif.araddr  = '0;
    vif.awprot  = '0;
    vif.arprot  = '0;
    vif.wstrb   = '0;
  endfunction

  local task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge vif.clk);
  endtask

  local task automatic send_aw(bit [15:0] addr, int unsigned delay, ref bit aborted);
    idle(delay);
    if (!vif.rst_n) begin
      aborted = 1;
      return;
    end
    vif.awaddr  <= addr;
    vif.awprot  <= 3'(rng.below(8));
    vif.awvalid <= 1;
    do begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        aborted = 1;
        return;
      end
    end while (!vif.awready);
    vif.awvalid <= 0;
  endtask

  local task automatic send_w(bit [31:0] data, int unsigned delay, ref bit aborted);
    idle(delay);
    if (!vif.rst_n) begin
      aborted = 1;
      return;
    end
    vif.wdata  <= data;
    vif.wstrb  <= 4'hf;
    vif.wvalid <= 1;
    do begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        aborted = 1;
        return;
      end
    end while (!vif.wready);
    vif.wvalid <= 0;
  endtask

  // Returns 0 when a core reset cut the access off
  task automatic write(input bit [15:0] addr, input bit [31:0] data, output bit [1:0] resp,
                       output bit done, input bit first_cycle = 0);
    bit aw_aborted = 0;
    bit w_aborted = 0;
    int unsigned aw_delay = first_cycle ? 0 : rng.below(max_delay + 1);
    int unsigned w_delay = first_cycle ? 0 : rng.below(max_delay + 1);
    write_lock.get(1);
    done = 0;
    resp = 2'b11;
    fork
      send_aw(addr, aw_delay, aw_aborted);
      send_w(data, w_delay, w_aborted);
    join
    if (!aw_aborted && !w_aborted) begin
      vif.bready <= rng.percent(50);
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) break;
        if (vif.bvalid && vif.bready) begin
          resp = vif.bresp;
          done = 1;
          break;
        end
        vif.bready <= rng.percent(ready_percent);
      end
      vif.bready <= 0;
    end
    write_lock.put(1);
  endtask

  task automatic read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp,
                      output bit done, input bit first_cycle = 0);
    bit aborted = 0;
    read_lock.get(1);
    done = 0;
    data = '0;
    resp = 2'b11;
    if (!first_cycle) idle(rng.below(max_delay + 1));
    if (vif.rst_n) begin
      vif.araddr  <= addr;
      vif.arprot  <= 3'(rng.below(8));
      vif.arvalid <= 1;
      do begin
        @(posedge vif.clk);
        if (!vif.rst_n) aborted = 1;
      end while (!aborted && !vif.arready);
      vif.arvalid <= 0;
      if (!aborted) begin
        vif.rready <= rng.percent(50);
        forever begin
          @(posedge vif.clk);
          if (!vif.rst_n) break;
          if (vif.rvalid && vif.rready) begin
            data = vif.rdata;
            resp = vif.rresp;
            done = 1;
            break;
          end
          vif.rready <= rng.percent(ready_percent);
        end
        vif.rready <= 0;
      end
    end
    read_lock.put(1);
  endtask
endclass
