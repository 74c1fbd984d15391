// AXI4 write master that copies records from the FIFO into the DRAM ring
//
// A launch takes the head record, raises its AW and streams its eight beats
// from the FIFO banks through a two-entry skid buffer, so W never waits on a
// RAM read once the slave is ready. Up to four bursts are outstanding, and
// RING_DONE moves only on OKAY responses, which come back in order on ID 0.
// An error response stops launches, lets the bursts already issued finish,
// counts them as dropped, and rewinds the ring index to RING_DONE.
module ppy_host_ring_writer
  import ppy_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    // Ring registers
    input  logic                  regs_writer_enable,
    input  logic [AXI_ADDR_W-1:6] regs_writer_base,
    input  logic [           4:0] regs_writer_size_log2,
    input  logic [     SEQ_W-1:0] regs_writer_read,
    output logic [     SEQ_W-1:0] writer_regs_done,
    output logic                  writer_regs_running,
    output logic                  writer_regs_error,

    // Record FIFO
    input  logic                  fifo_writer_available,
    output logic                  writer_fifo_read_en,
    output logic [           2:0] writer_fifo_read_beat,
    input  logic [AXI_DATA_W-1:0] fifo_writer_read_data,
    output logic                  writer_fifo_release,
    output logic [           2:0] writer_fifo_dropped,

    // AXI4 write master
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [           7:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [           1:0] m_axi_bresp,

    output logic [2:0] writer_outstanding
);

  localparam int MAX_OUTSTANDING = 4;
  localparam int SLOT_INDEX_W = 20;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  logic alive_q;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  logic [       SEQ_W-1:0] ring_issue_q;
  logic [       SEQ_W-1:0] ring_done_q;
  logic [             2:0] outstanding_q;
  logic                    draining_q;
  logic [             1:0] settle_q;
  logic                    reading_q;
  logic [             2:0] read_beat_q;
  logic                    aw_valid_q;
  logic [  AXI_ADDR_W-1:6] aw_slot_q;
  logic                    w_valid_q;
  logic [  AXI_DATA_W-1:0] w_data_q;
  logic                    w_last_q;

  // Derived ring state. These lag their inputs by up to two clocks, and the
  // settle count keeps launches off until they have caught up.
  logic [SLOT_INDEX_W-1:0] index_mask_q;
  logic [       SEQ_W-1:0] high_mask_q;
  logic [       SEQ_W-1:0] ring_level_q;
  logic                    ring_full_q;
  logic [  AXI_ADDR_W-1:6] slot_addr_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      index_mask_q <= '0;
      high_mask_q  <= '1;
      ring_level_q <= '0;
      ring_full_q  <= 1'b1;
      slot_addr_q  <= '0;
    end else begin
      index_mask_q <= SLOT_INDEX_W'((SEQ_W'(1) << regs_writer_size_log2) - 1'b1);
      high_mask_q <= ~((SEQ_W'(1) << regs_writer_size_log2) - 1'b1);
      ring_level_q <= ring_issue_q - regs_writer_read;
      ring_full_q <= |(ring_level_q & high_mask_q);
      slot_addr_q <= regs_writer_base + (AXI_ADDR_W - 6)'(ring_issue_q[SLOT_INDEX_W-1:0] & index_mask_q);
    end
  end

  // Responses
  logic b_fire;
  logic b_error;
  logic b_error_resp;
  logic b_okay_in_order;
  logic drain_end;

  assign m_axi_bready = alive_q;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign b_error_resp = m_axi_bresp == RESP_SLVERR || m_axi_bresp == RESP_DECERR;
  assign b_error = b_fire && b_error_resp && !draining_q;
  assign b_okay_in_order = b_fire && !b_error_resp && !draining_q;
  assign drain_end = draining_q && outstanding_q == '0 && !reading_q && !aw_valid_q;

  // Launch
  logic launch;

  assign launch = alive_q && regs_writer_enable && !draining_q && !b_error && settle_q == '0
      && fifo_writer_available && !reading_q && !aw_valid_q
      && outstanding_q < 3'(MAX_OUTSTANDING) && !ring_full_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      settle_q <= 2'd2;
    end else if (launch || drain_end || !regs_writer_enable) begin
      settle_q <= 2'd2;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ring_issue_q <= '0;
      ring_done_q  <= '0;
      draining_q   <= 1'b0;
    end else begin
      if (drain_end) ring_issue_q <= ring_done_q;
      else if (launch) ring_issue_q <= ring_issue_q + 1'b1;
      if (b_okay_in_order) ring_done_q <= ring_done_q + 1'b1;
      if (b_error) draining_q <= 1'b1;
      else if (drain_end) draining_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      outstanding_q <= '0;
    end else begin
      case ({
        launch, b_fire
      })
        2'b10:   outstanding_q <= outstanding_q + 1'b1;
        2'b01:   outstanding_q <= outstanding_q - 1'b1;
        default: outstanding_q <= outstanding_q;
      endcase
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      writer_regs_error   <= 1'b0;
      writer_fifo_dropped <= '0;
    end else begin
      writer_regs_error   <= b_error;
      writer_fifo_dropped <= b_error ? outstanding_q : '0;
    end
  end

  // Address channel
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      aw_valid_q <= 1'b0;
      aw_slot_q  <= '0;
    end else if (launch) begin
      aw_valid_q <= 1'b1;
      aw_slot_q  <= slot_addr_q;
    end else if (m_axi_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  // Beat reads, limited by the free skid entries
  logic                  skid_valid_q;
  logic [AXI_DATA_W-1:0] skid_data_q;
  logic                  skid_last_q;
  logic                  inflight_q;
  logic                  inflight_last_q;
  logic                  w_fire;
  logic [           1:0] entries_after;
  logic                  read_issue;

  assign w_fire = w_valid_q && m_axi_wready;
  assign entries_after = 2'(w_valid_q) + 2'(skid_valid_q) + 2'(inflight_q) - 2'(w_fire);
  assign read_issue = reading_q && entries_after < 2'd2;

  assign writer_fifo_read_en = read_issue;
  assign writer_fifo_read_beat = read_beat_q;
  assign writer_fifo_release = read_issue && read_beat_q == 3'(BURST_BEATS - 1);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      reading_q <= 1'b0;
      read_beat_q <= '0;
      inflight_q <= 1'b0;
      inflight_last_q <= 1'b0;
    end else begin
      if (launch) begin
        reading_q   <= 1'b1;
        read_beat_q <= '0;
      end else if (read_issue) begin
        read_beat_q <= read_beat_q + 1'b1;
        if (writer_fifo_release) reading_q <= 1'b0;
      end
      inflight_q <= read_issue;
      inflight_last_q <= writer_fifo_release;
    end
  end

  // Data channel with skid entry
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      w_valid_q <= 1'b0;
      w_data_q <= '0;
      w_last_q <= 1'b0;
      skid_valid_q <= 1'b0;
      skid_data_q <= '0;
      skid_last_q <= 1'b0;
    end else if (!w_valid_q || m_axi_wready) begin
      if (skid_valid_q) begin
        w_valid_q <= 1'b1;
        w_data_q <= skid_data_q;
        w_last_q <= skid_last_q;
        skid_valid_q <= inflight_q;
        skid_data_q <= fifo_writer_read_data;
        skid_last_q <= inflight_last_q;
      end else begin
        w_valid_q <= inflight_q;
        w_data_q  <= fifo_writer_read_data;
        w_last_q  <= inflight_last_q;
      end
    end else if (inflight_q) begin
      skid_valid_q <= 1'b1;
      skid_data_q  <= fifo_writer_read_data;
      skid_last_q  <= inflight_last_q;
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid = '0;
  assign m_axi_awaddr = {aw_slot_q, 6'b0};
  assign m_axi_awlen = 8'(BURST_BEATS - 1);
  assign m_axi_awsize = 3'd3;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_wvalid = w_valid_q;
  assign m_axi_wdata = w_data_q;
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = w_last_q;

  assign writer_regs_done = ring_done_q;
  assign writer_regs_running = regs_writer_enable || draining_q || outstanding_q != '0;
  assign writer_outstanding = outstanding_q;

endmodule
