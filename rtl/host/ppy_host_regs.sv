// AXI4-Lite register file and interrupt block
//
// AW and W are taken into one-entry holding registers on their own, and a
// write executes once both are held and no B response is waiting. A read that
// meets an executing write waits one clock, so it returns the written value.
// A CODE_DATA_HI write is held until the code memory takes the word, and only
// then does its B response go out. The code memory's ready only reaches two
// flops here, and the rest of the write path sees the handshake a clock later.
module ppy_host_regs
  import ppy_pkg::*;
#(
    parameter int NUM_CHANNELS = 48,
    parameter int NUM_LANES = 512
) (
    input logic core_clk,
    input logic core_rst_n,

    // AXI4-Lite slave
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Configuration
    output host_cfg_t                          host_cfg,
    output descriptor_t  [NUM_DESCRIPTORS-1:0] regs_dispatch_descriptors,
    input  sample_time_t                       ingress_host_sample_time,
    input  logic                               corr_host_block_done,
    input  logic         [               13:0] corr_host_block_clocks,

    // Command queue
    output logic                           regs_queue_push,
    output logic [         7:0]            regs_queue_opcode,
    output logic [NUM_ARGS-1:0][ARG_W-1:0] regs_queue_args,
    input  logic                           queue_regs_full,
    input  logic [         4:0]            queue_regs_level,
    input  logic [CMD_ID_W-1:0]            queue_regs_last_id,

    // Ring writer
    output logic                  regs_writer_enable,
    output logic [AXI_ADDR_W-1:6] regs_writer_base,
    output logic [           4:0] regs_writer_size_log2,
    output logic [     SEQ_W-1:0] regs_writer_read,
    input  logic [     SEQ_W-1:0] writer_regs_done,
    input  logic                  writer_regs_running,
    input  logic                  writer_regs_error,

    // Events
    input logic             ack_regs_rejected,
    input logic             fifo_regs_drop,
    input logic [SEQ_W-1:0] fifo_regs_drop_count,
    input logic             search_regs_acq_done,
    input logic             sync_regs_done,
    input logic             search_regs_snapshot_valid,

    // Code table load
    output logic        host_code_write_valid,
    input  logic        code_host_write_ready,
    output code_write_t host_code_write,

    output logic irq
);

  localparam logic [31:0] ID_VALUE = 32'h5050_5942;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int IRQ_W = 7;
  localparam int IRQ_RING_WATERMARK = 0;
  localparam int IRQ_CMD_REJECTED = 1;
  localparam int IRQ_QUEUE_OVERFLOW = 2;
  localparam int IRQ_WRITE_ERROR = 3;
  localparam int IRQ_RECORD_DROP = 4;
  localparam int IRQ_ACQ_DONE = 5;
  localparam int IRQ_SYNC_DONE = 6;
  localparam logic [4:0] RING_SIZE_MIN = 5'd4;
  localparam logic [4:0] RING_SIZE_MAX = 5'd20;

  typedef enum logic [5:0] {
    REG_UNMAPPED,
    REG_RESERVED,
    REG_ID,
    REG_VERSION,
    REG_PARAMS,
    REG_CTRL,
    REG_STATUS,
    REG_SAMPLE_TIME_LO,
    REG_SAMPLE_TIME_HI,
    REG_IRQ_STATUS,
    REG_IRQ_MASK,
    REG_CMD_ARG,
    REG_CMD_PUSH,
    REG_CMD_STATUS,
    REG_RING_BASE_LO,
    REG_RING_BASE_HI,
    REG_RING_SIZE_LOG2,
    REG_RING_DONE,
    REG_RING_READ,
    REG_RING_WATERMARK,
    REG_DROP_COUNT,
    REG_RING_CTRL,
    REG_SNAP_THRESHOLD,
    REG_BLOCK_CLOCKS,
    REG_CODE_ADDR,
    REG_CODE_DATA_LO,
    REG_CODE_DATA_HI,
    REG_BOC_MASK_LO,
    REG_BOC_MASK_HI,
    REG_DESC_CFG,
    REG_DESC_CHIP_RATE,
    REG_DESC_IF,
    REG_DESC_RATIO,
    REG_DESC_SUBCARRIER
  } reg_e;

  // Address decode, shared by the write and read paths
  function automatic reg_e decode(input logic [AXIL_ADDR_W-1:2] addr);
    reg_e selected;
    selected = REG_UNMAPPED;
    if (addr[15:8] == 8'h01) begin
      case (addr[4:2])
        3'd0: selected = REG_DESC_CFG;
        3'd1: selected = REG_DESC_CHIP_RATE;
        3'd2: selected = REG_DESC_IF;
        3'd3: selected = REG_DESC_RATIO;
        3'd4: selected = REG_DESC_SUBCARRIER;
        default: selected = REG_RESERVED;
      endcase
    end else if (addr[15:8] == 8'h00) begin
      case ({
        addr[7:2], 2'b00
      })
        8'h00: selected = REG_ID;
        8'h04: selected = REG_VERSION;
        8'h08: selected = REG_PARAMS;
        8'h10: selected = REG_CTRL;
        8'h14: selected = REG_STATUS;
        8'h18: selected = REG_SAMPLE_TIME_LO;
        8'h1C: selected = REG_SAMPLE_TIME_HI;
        8'h20: selected = REG_IRQ_STATUS;
        8'h24: selected = REG_IRQ_MASK;
        8'h30, 8'h34, 8'h38, 8'h3C, 8'h40, 8'h44: selected = REG_CMD_ARG;
        8'h48: selected = REG_CMD_PUSH;
        8'h4C: selected = REG_CMD_STATUS;
        8'h60: selected = REG_RING_BASE_LO;
        8'h64: selected = REG_RING_BASE_HI;
        8'h68: selected = REG_RING_SIZE_LOG2;
        8'h6C: selected = REG_RING_DONE;
        8'h70: selected = REG_RING_READ;
        8'h74: selected = REG_RING_WATERMARK;
        8'h78: selected = REG_DROP_COUNT;
        8'h7C: selected = REG_RING_CTRL;
        8'h80: selected = REG_SNAP_THRESHOLD;
        8'h88: selected = REG_BLOCK_CLOCKS;
        8'h90: selected = REG_CODE_ADDR;
        8'h94: selected = REG_CODE_DATA_LO;
        8'h98: selected = REG_CODE_DATA_HI;
        8'hA0: selected = REG_BOC_MASK_LO;
        8'hA4: selected = REG_BOC_MASK_HI;
        default: selected = REG_UNMAPPED;
      endcase
    end
    return selected;
  endfunction

  // CMD_ARG0 sits at word 12
  function automatic logic [2:0] arg_index(input logic [7:2] addr);
    return 3'(addr - 6'd12);
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Ready only once out of reset
  logic alive_q;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  // Write channels
  logic                   aw_full_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic                   w_full_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic [            3:0] w_strb_q;
  logic                   b_valid_q;
  logic [            1:0] b_resp_q;
  logic                   code_pending_q;
  logic                   code_taken_q;
  logic                   code_handshake;
  logic                   write_go;
  logic                   code_done;
  logic                   write_exec;
  logic                   write_done;
  reg_e                   write_reg;
  logic [           31:0] write_mask;
  logic [      IRQ_W-1:0] write_bits;

  assign s_axil_awready = alive_q && !aw_full_q;
  assign s_axil_wready = alive_q && !w_full_q;
  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp = b_resp_q;

  assign write_reg = decode(aw_addr_q[AXIL_ADDR_W-1:2]);
  assign write_mask = {{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};
  assign write_bits = w_data_q[IRQ_W-1:0] & write_mask[IRQ_W-1:0];
  assign write_go = aw_full_q && w_full_q && !b_valid_q && !code_pending_q && !code_taken_q;
  assign code_handshake = code_pending_q && code_host_write_ready;
  assign code_done = code_taken_q;
  assign write_done = (write_go && write_reg != REG_CODE_DATA_HI) || code_done;
  assign write_exec = write_go || code_done;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      aw_full_q <= 1'b0;
      aw_addr_q <= '0;
    end else if (s_axil_awvalid && s_axil_awready) begin
      aw_full_q <= 1'b1;
      aw_addr_q <= s_axil_awaddr;
    end else if (write_done) begin
      aw_full_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      w_full_q <= 1'b0;
      w_data_q <= '0;
      w_strb_q <= '0;
    end else if (s_axil_wvalid && s_axil_wready) begin
      w_full_q <= 1'b1;
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end else if (write_done) begin
      w_full_q <= 1'b0;
    end
  end

  // B response
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else if (write_done) begin
      b_valid_q <= 1'b1;
      if (code_done) b_resp_q <= RESP_OKAY;
      else if (write_reg == REG_UNMAPPED) b_resp_q <= RESP_SLVERR;
      else if (write_reg == REG_CMD_PUSH && queue_regs_full) b_resp_q <= RESP_SLVERR;
      else b_resp_q <= RESP_OKAY;
    end else if (s_axil_bready) begin
      b_valid_q <= 1'b0;
    end
  end

  function automatic logic writes(input reg_e target);
    return write_go && write_reg == target;
  endfunction

  // Control and status
  logic ctrl_two_bit_q;
  logic ctrl_update_records_q;
  logic status_queue_overflow_q;
  logic status_write_error_q;
  logic queue_overflow;

  assign queue_overflow = writes(REG_CMD_PUSH) && queue_regs_full;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ctrl_two_bit_q <= 1'b0;
      ctrl_update_records_q <= 1'b0;
    end else if (writes(REG_CTRL) && w_strb_q[0]) begin
      ctrl_two_bit_q <= w_data_q[0];
      ctrl_update_records_q <= w_data_q[1];
    end
  end

  // An event in the clock of the clearing write wins, so the bit stays set.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      status_queue_overflow_q <= 1'b0;
      status_write_error_q <= 1'b0;
    end else begin
      if (queue_overflow) status_queue_overflow_q <= 1'b1;
      else if (writes(REG_STATUS) && write_bits[0]) status_queue_overflow_q <= 1'b0;

      if (writer_regs_error) status_write_error_q <= 1'b1;
      else if (writes(REG_STATUS) && write_bits[1]) status_write_error_q <= 1'b0;
    end
  end

  // Command arguments and push
  logic [NUM_ARGS-1:0][ARG_W-1:0] cmd_args_q;

  // Byte enables per word, so no multiplexer reads the old word back
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cmd_args_q <= '0;
    end else begin
      for (int a = 0; a < NUM_ARGS; a++) begin
        for (int b = 0; b < 4; b++) begin
          if (writes(REG_CMD_ARG) && arg_index(aw_addr_q[7:2]) == 3'(a) && w_strb_q[b])
            cmd_args_q[a][8*b+:8] <= w_data_q[8*b+:8];
        end
      end
    end
  end

  assign regs_queue_push   = writes(REG_CMD_PUSH) && !queue_regs_full;
  assign regs_queue_opcode = w_data_q[7:0];
  assign regs_queue_args   = cmd_args_q;

  // Ring configuration
  logic [AXI_ADDR_W-1:6] ring_base_q;
  logic [           4:0] ring_size_log2_q;
  logic [     SEQ_W-1:0] ring_read_q;
  logic [     SEQ_W-1:0] ring_watermark_q;
  logic                  ring_enable_q;
  logic                  ring_locked;
  logic [           4:0] size_written;

  assign ring_locked  = ring_enable_q || writer_regs_running;
  assign size_written = w_data_q[4:0];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ring_base_q <= '0;
      ring_size_log2_q <= RING_SIZE_MIN;
    end else if (!ring_locked) begin
      if (writes(REG_RING_BASE_LO)) begin
        ring_base_q[31:6] <= 26'(merge({ring_base_q[31:6], 6'b0}, w_data_q, write_mask) >> 6);
      end
      if (writes(REG_RING_BASE_HI) && w_strb_q[0]) begin
        ring_base_q[39:32] <= w_data_q[7:0];
      end
      if (writes(REG_RING_SIZE_LOG2) && w_strb_q[0]) begin
        if (size_written < RING_SIZE_MIN) ring_size_log2_q <= RING_SIZE_MIN;
        else if (size_written > RING_SIZE_MAX) ring_size_log2_q <= RING_SIZE_MAX;
        else ring_size_log2_q <= size_written;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ring_read_q <= '0;
      ring_watermark_q <= '0;
    end else begin
      if (writes(REG_RING_READ)) ring_read_q <= merge(ring_read_q, w_data_q, write_mask);
      if (writes(REG_RING_WATERMARK)) begin
        ring_watermark_q <= merge(ring_watermark_q, w_data_q, write_mask);
      end
    end
  end

  // A write error in the clock of an enabling write leaves the writer off.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) ring_enable_q <= 1'b0;
    else if (writer_regs_error) ring_enable_q <= 1'b0;
    else if (writes(REG_RING_CTRL) && w_strb_q[0]) ring_enable_q <= w_data_q[0];
  end

  assign regs_writer_enable    = ring_enable_q;
  assign regs_writer_base      = ring_base_q;
  assign regs_writer_size_log2 = ring_size_log2_q;
  assign regs_writer_read      = ring_read_q;

  // Watermark, one subtract and one compare stage
  logic [SEQ_W-1:0] ring_level_q;
  logic             ring_done_moved_q;
  logic             ring_done_moved_d2_q;
  logic [SEQ_W-1:0] ring_done_prev_q;
  logic             watermark_above_q;
  logic             watermark_above_prev_q;
  logic             watermark_event;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ring_level_q <= '0;
      ring_done_prev_q <= '0;
      ring_done_moved_q <= 1'b0;
      ring_done_moved_d2_q <= 1'b0;
      watermark_above_q <= 1'b0;
      watermark_above_prev_q <= 1'b0;
    end else begin
      ring_level_q <= writer_regs_done - ring_read_q;
      ring_done_prev_q <= writer_regs_done;
      ring_done_moved_q <= writer_regs_done != ring_done_prev_q;
      ring_done_moved_d2_q <= ring_done_moved_q;
      watermark_above_q <= ring_watermark_q != '0 && ring_level_q >= ring_watermark_q;
      watermark_above_prev_q <= watermark_above_q;
    end
  end

  assign watermark_event = watermark_above_q && (!watermark_above_prev_q || ring_done_moved_d2_q);

  // Interrupts
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_mask_q;
  logic [IRQ_W-1:0] irq_events;
  logic [IRQ_W-1:0] irq_clear;
  logic             irq_q;

  always_comb begin
    irq_events = '0;
    irq_events[IRQ_RING_WATERMARK] = watermark_event;
    irq_events[IRQ_CMD_REJECTED] = ack_regs_rejected;
    irq_events[IRQ_QUEUE_OVERFLOW] = queue_overflow;
    irq_events[IRQ_WRITE_ERROR] = writer_regs_error;
    irq_events[IRQ_RECORD_DROP] = fifo_regs_drop;
    irq_events[IRQ_ACQ_DONE] = search_regs_acq_done;
    irq_events[IRQ_SYNC_DONE] = sync_regs_done;
  end

  assign irq_clear = writes(REG_IRQ_STATUS) ? write_bits[IRQ_W-1:0] : '0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      irq_status_q <= '0;
      irq_mask_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
      if (writes(REG_IRQ_MASK) && w_strb_q[0]) irq_mask_q <= w_data_q[IRQ_W-1:0];
      irq_q <= |(irq_status_q & irq_mask_q);
    end
  end

  assign irq = irq_q;

  // Snapshot threshold and BOC mask
  logic [THRESHOLD_W-1:0] snap_threshold_q;
  logic [ BOC_MASK_W-1:0] boc_mask_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      snap_threshold_q <= '0;
      boc_mask_q <= '0;
    end else begin
      if (writes(REG_SNAP_THRESHOLD)) begin
        snap_threshold_q <= THRESHOLD_W'(merge(32'(snap_threshold_q), w_data_q, write_mask));
      end
      if (writes(REG_BOC_MASK_LO))
        boc_mask_q[31:0] <= merge(boc_mask_q[31:0], w_data_q, write_mask);
      if (writes(REG_BOC_MASK_HI) && w_strb_q[0]) boc_mask_q[32] <= w_data_q[0];
    end
  end

  assign host_cfg.update_records = ctrl_update_records_q;
  assign host_cfg.two_bit_samples = ctrl_two_bit_q;
  assign host_cfg.boc_mask = boc_mask_q;
  assign host_cfg.snapshot_threshold = snap_threshold_q;

  // Code table load window
  logic        [PRIMARY_ADDR_W-1:0] code_addr_q;
  logic                             code_secondary_q;
  logic        [              31:0] code_data_lo_q;
  code_write_t                      code_write_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      code_addr_q <= '0;
      code_secondary_q <= 1'b0;
      code_data_lo_q <= '0;
    end else begin
      if (code_done) begin
        code_addr_q <= code_addr_q + 1'b1;
      end else if (writes(REG_CODE_ADDR)) begin
        code_addr_q <= PRIMARY_ADDR_W'(merge(32'(code_addr_q), w_data_q, write_mask));
        if (w_strb_q[2]) code_secondary_q <= w_data_q[16];
      end
      if (writes(REG_CODE_DATA_LO)) code_data_lo_q <= merge(code_data_lo_q, w_data_q, write_mask);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) code_taken_q <= 1'b0;
    else code_taken_q <= code_handshake;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      code_pending_q <= '0;
      code_write_q   <= '0;
    end else if (writes(REG_CODE_DATA_HI)) begin
      code_pending_q <= 1'b1;
      code_write_q.data <= {w_data_q, code_data_lo_q};
      code_write_q.addr <= code_addr_q;
      code_write_q.secondary <= code_secondary_q;
    end else if (code_handshake) begin
      code_pending_q <= 1'b0;
    end
  end

  assign host_code_write_valid = code_pending_q;
  assign host_code_write = code_write_q;

  // Signal descriptors
  descriptor_t [NUM_DESCRIPTORS-1:0] descriptors_q;
  logic        [         DESC_W-1:0] write_desc;

  assign write_desc = aw_addr_q[7:5];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      descriptors_q <= '0;
    end else begin
      for (int d = 0; d < NUM_DESCRIPTORS; d++) begin
        if (write_desc == DESC_W'(d)) begin
          if (writes(REG_DESC_CFG)) begin
            if (w_strb_q[0]) descriptors_q[d].samples_per_chip <= w_data_q[5:0];
            if (w_strb_q[1]) begin
              descriptors_q[d].modulation <= modulation_e'(w_data_q[9:8]);
              descriptors_q[d].pilot <= w_data_q[12];
            end
          end
          for (int b = 0; b < 4; b++) begin
            if (w_strb_q[b]) begin
              if (writes(REG_DESC_CHIP_RATE))
                descriptors_q[d].chip_rate_word[8*b+:8] <= w_data_q[8*b+:8];
              if (writes(REG_DESC_IF)) descriptors_q[d].if_word[8*b+:8] <= w_data_q[8*b+:8];
              if (writes(REG_DESC_RATIO))
                descriptors_q[d].carrier_ratio[8*b+:8] <= w_data_q[8*b+:8];
              if (writes(REG_DESC_SUBCARRIER))
                descriptors_q[d].subcarrier_word[8*b+:8] <= w_data_q[8*b+:8];
            end
          end
        end
      end
    end
  end

  assign regs_dispatch_descriptors = descriptors_q;

  // Correlator load
  logic [13:0] block_clocks_last_q;
  logic [13:0] block_clocks_max_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      block_clocks_last_q <= '0;
      block_clocks_max_q  <= '0;
    end else if (corr_host_block_done) begin
      block_clocks_last_q <= corr_host_block_clocks;
      if (corr_host_block_clocks > block_clocks_max_q) block_clocks_max_q <= corr_host_block_clocks;
    end
  end

  // Read channels
  logic                          ar_full_q;
  logic        [AXIL_ADDR_W-1:0] ar_addr_q;
  logic                          r_valid_q;
  logic        [AXIL_DATA_W-1:0] r_data_q;
  logic        [            1:0] r_resp_q;
  logic                          read_go;
  reg_e                          read_reg;
  logic        [AXIL_DATA_W-1:0] read_value;
  logic        [           15:0] sample_time_hi_q;
  descriptor_t                   read_descriptor;

  assign s_axil_arready = alive_q && !ar_full_q;
  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = r_resp_q;

  assign read_reg = decode(ar_addr_q[AXIL_ADDR_W-1:2]);
  assign read_go = ar_full_q && !r_valid_q && !write_exec;
  assign read_descriptor = descriptors_q[ar_addr_q[7:5]];

  always_comb begin
    read_value = '0;
    case (read_reg)
      REG_ID: read_value = ID_VALUE;
      REG_VERSION: read_value = VERSION_VALUE;
      REG_PARAMS: read_value = {8'b0, 16'(NUM_LANES), 8'(NUM_CHANNELS)};
      REG_CTRL: read_value = {30'b0, ctrl_update_records_q, ctrl_two_bit_q};
      REG_STATUS: begin
        read_value = {
          28'b0,
          search_regs_snapshot_valid,
          writer_regs_running,
          status_write_error_q,
          status_queue_overflow_q
        };
      end
      REG_SAMPLE_TIME_LO: read_value = ingress_host_sample_time[31:0];
      REG_SAMPLE_TIME_HI: read_value = {16'b0, sample_time_hi_q};
      REG_IRQ_STATUS: read_value = 32'(irq_status_q);
      REG_IRQ_MASK: read_value = 32'(irq_mask_q);
      REG_CMD_ARG: read_value = cmd_args_q[arg_index(ar_addr_q[7:2])];
      REG_CMD_STATUS: read_value = {queue_regs_last_id, 11'b0, queue_regs_level};
      REG_RING_BASE_LO: read_value = {ring_base_q[31:6], 6'b0};
      REG_RING_BASE_HI: read_value = {24'b0, ring_base_q[39:32]};
      REG_RING_SIZE_LOG2: read_value = {27'b0, ring_size_log2_q};
      REG_RING_DONE: read_value = writer_regs_done;
      REG_RING_READ: read_value = ring_read_q;
      REG_RING_WATERMARK: read_value = ring_watermark_q;
      REG_DROP_COUNT: read_value = fifo_regs_drop_count;
      REG_RING_CTRL: read_value = {31'b0, ring_enable_q};
      REG_SNAP_THRESHOLD: read_value = 32'(snap_threshold_q);
      REG_BLOCK_CLOCKS: read_value = {2'b0, block_clocks_max_q, 2'b0, block_clocks_last_q};
      REG_CODE_ADDR: read_value = {15'b0, code_secondary_q, 3'b0, code_addr_q};
      REG_CODE_DATA_LO: read_value = code_data_lo_q;
      REG_BOC_MASK_LO: read_value = boc_mask_q[31:0];
      REG_BOC_MASK_HI: read_value = {31'b0, boc_mask_q[32]};
      REG_DESC_CFG: begin
        read_value = {
          19'b0,
          read_descriptor.pilot,
          2'b0,
          read_descriptor.modulation,
          2'b0,
          read_descriptor.samples_per_chip
        };
      end
      REG_DESC_CHIP_RATE: read_value = read_descriptor.chip_rate_word;
      REG_DESC_IF: read_value = read_descriptor.if_word;
      REG_DESC_RATIO: read_value = read_descriptor.carrier_ratio;
      REG_DESC_SUBCARRIER: read_value = read_descriptor.subcarrier_word;
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ar_full_q <= 1'b0;
      ar_addr_q <= '0;
    end else if (s_axil_arvalid && s_axil_arready) begin
      ar_full_q <= 1'b1;
      ar_addr_q <= s_axil_araddr;
    end else if (read_go) begin
      ar_full_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      r_valid_q <= 1'b0;
      r_data_q <= '0;
      r_resp_q <= RESP_OKAY;
      sample_time_hi_q <= '0;
    end else if (read_go) begin
      r_valid_q <= 1'b1;
      r_data_q  <= read_value;
      r_resp_q  <= (read_reg == REG_UNMAPPED) ? RESP_SLVERR : RESP_OKAY;
      if (read_reg == REG_SAMPLE_TIME_LO) sample_time_hi_q <= ingress_host_sample_time[47:32];
    end else if (s_axil_rready) begin
      r_valid_q <= 1'b0;
    end
  end

  // Registers are decoded by word, so the byte offset is ignored.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_byte_offsets;
  assign unused_byte_offsets = ^{aw_addr_q[1:0], ar_addr_q[1:0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
