// Host unit
//
// Firmware programs the block through the AXI4-Lite register file and pushes
// commands into a queue that the dispatcher drains towards the channel
// manager and the search. Every record (acknowledgments, swaps, latches,
// dumps, updates, search and sync results) goes through one round-robin
// arbiter into the record FIFO, and the ring writer copies the FIFO into the
// DRAM ring over AXI4.
module ppy_host
  import ppy_pkg::*;
#(
    parameter int NUM_CHANNELS = 48,
    parameter int NUM_LANES = 512
) (
    input logic core_clk,
    input logic core_rst_n,

    // Register port
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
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
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Record master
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
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,

    output logic irq,

    // Configuration and sample time
    output host_cfg_t           host_cfg,
    input  sample_time_t        ingress_host_sample_time,
    input  logic                corr_host_block_done,
    input  logic         [13:0] corr_host_block_clocks,

    // Channel manager
    output logic    host_mgr_cmd_valid,
    input  logic    mgr_host_cmd_ready,
    output cmd_t    host_mgr_cmd,
    input  logic    mgr_host_ack_valid,
    output logic    host_mgr_ack_ready,
    input  ack_t    mgr_host_ack,
    input  logic    mgr_host_record_valid,
    output logic    host_mgr_record_ready,
    input  record_t mgr_host_record,

    // Search
    output logic    host_search_cmd_valid,
    input  logic    search_host_cmd_ready,
    output cmd_t    host_search_cmd,
    input  logic    search_host_ack_valid,
    output logic    host_search_ack_ready,
    input  ack_t    search_host_ack,
    input  logic    search_host_record_valid,
    output logic    host_search_record_ready,
    input  record_t search_host_record,
    input  logic    search_host_snapshot_valid,
    input  logic    search_host_acq_done,

    // Secondary sync records
    input  logic    sync_host_record_valid,
    output logic    host_sync_record_ready,
    input  record_t sync_host_record,

    // Correlator and loops records
    input  logic    corr_host_record_valid,
    output logic    host_corr_record_ready,
    input  record_t corr_host_record,
    input  logic    loops_host_record_valid,
    output logic    host_loops_record_ready,
    input  record_t loops_host_record,

    // Code table load
    output logic        host_code_write_valid,
    input  logic        code_host_write_ready,
    output code_write_t host_code_write
);

  // Record sources in arbiter order
  localparam int SOURCE_ACK = 0;
  localparam int SOURCE_MGR = 1;
  localparam int SOURCE_CORR = 2;
  localparam int SOURCE_LOOPS = 3;
  localparam int SOURCE_SEARCH = 4;
  localparam int SOURCE_SYNC = 5;
  localparam int NUM_SOURCES = 6;

  // Register file to the other blocks
  descriptor_t [        NUM_DESCRIPTORS-1:0]            regs_dispatch_descriptors;
  logic                                                 regs_queue_push;
  logic        [                        7:0]            regs_queue_opcode;
  logic        [               NUM_ARGS-1:0][ARG_W-1:0] regs_queue_args;
  logic                                                 queue_regs_full;
  logic        [                        4:0]            queue_regs_level;
  logic        [               CMD_ID_W-1:0]            queue_regs_last_id;
  logic                                                 regs_writer_enable;
  logic        [             AXI_ADDR_W-1:6]            regs_writer_base;
  logic        [                        4:0]            regs_writer_size_log2;
  logic        [                  SEQ_W-1:0]            regs_writer_read;
  logic        [                  SEQ_W-1:0]            writer_regs_done;
  logic                                                 writer_regs_running;
  logic                                                 writer_regs_error;
  logic                                                 ack_regs_rejected;
  logic                                                 fifo_regs_drop;
  logic        [                  SEQ_W-1:0]            fifo_regs_drop_count;
  logic                                                 sync_regs_done;

  // Queue to dispatcher
  logic                                                 dispatch_queue_pop;
  logic                                                 queue_dispatch_empty;
  logic        [                        7:0]            queue_dispatch_opcode;
  logic        [               NUM_ARGS-1:0][ARG_W-1:0] queue_dispatch_args;
  logic        [               CMD_ID_W-1:0]            queue_dispatch_cmd_id;

  // Acknowledgments
  logic                                                 dispatch_ack_valid;
  logic                                                 ack_dispatch_ready;
  ack_t                                                 dispatch_ack;
  logic                                                 ack_fifo_record_valid;
  logic                                                 fifo_ack_record_ready;
  record_t                                              ack_fifo_record;

  // Record FIFO
  logic        [            NUM_SOURCES-1:0]            source_fifo_valid;
  logic        [            NUM_SOURCES-1:0]            fifo_source_ready;
  record_t     [            NUM_SOURCES-1:0]            source_fifo_record;
  logic                                                 fifo_writer_available;
  logic                                                 writer_fifo_read_en;
  logic        [                        2:0]            writer_fifo_read_beat;
  logic        [             AXI_DATA_W-1:0]            fifo_writer_read_data;
  logic                                                 writer_fifo_release;
  logic        [                        2:0]            writer_fifo_dropped;
  logic        [$clog2(RECORD_FIFO_DEPTH):0]            fifo_level;
  logic        [                        2:0]            writer_outstanding;

  ppy_host_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_LANES   (NUM_LANES)
  ) u_regs (
      .core_clk                  (core_clk),
      .core_rst_n                (core_rst_n),
      .s_axil_awvalid            (s_axil_awvalid),
      .s_axil_awready            (s_axil_awready),
      .s_axil_awaddr             (s_axil_awaddr),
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
      .s_axil_rvalid             (s_axil_rvalid),
      .s_axil_rready             (s_axil_rready),
      .s_axil_rdata              (s_axil_rdata),
      .s_axil_rresp              (s_axil_rresp),
      .host_cfg                  (host_cfg),
      .regs_dispatch_descriptors (regs_dispatch_descriptors),
      .ingress_host_sample_time  (ingress_host_sample_time),
      .corr_host_block_done      (corr_host_block_done),
      .corr_host_block_clocks    (corr_host_block_clocks),
      .regs_queue_push           (regs_queue_push),
      .regs_queue_opcode         (regs_queue_opcode),
      .regs_queue_args           (regs_queue_args),
      .queue_regs_full           (queue_regs_full),
      .queue_regs_level          (queue_regs_level),
      .queue_regs_last_id        (queue_regs_last_id),
      .regs_writer_enable        (regs_writer_enable),
      .regs_writer_base          (regs_writer_base),
      .regs_writer_size_log2     (regs_writer_size_log2),
      .regs_writer_read          (regs_writer_read),
      .writer_regs_done          (writer_regs_done),
      .writer_regs_running       (writer_regs_running),
      .writer_regs_error         (writer_regs_error),
      .ack_regs_rejected         (ack_regs_rejected),
      .fifo_regs_drop            (fifo_regs_drop),
      .fifo_regs_drop_count      (fifo_regs_drop_count),
      .search_regs_acq_done      (search_host_acq_done),
      .sync_regs_done            (sync_regs_done),
      .search_regs_snapshot_valid(search_host_snapshot_valid),
      .host_code_write_valid     (host_code_write_valid),
      .code_host_write_ready     (code_host_write_ready),
      .host_code_write           (host_code_write),
      .irq                       (irq)
  );

  ppy_host_cmd_queue #(
      .ENTRY_MACROS(1'b1)
  ) u_cmd_queue (
      .core_clk             (core_clk),
      .core_rst_n           (core_rst_n),
      .regs_queue_push      (regs_queue_push),
      .regs_queue_opcode    (regs_queue_opcode),
      .regs_queue_args      (regs_queue_args),
      .queue_regs_full      (queue_regs_full),
      .queue_regs_level     (queue_regs_level),
      .queue_regs_last_id   (queue_regs_last_id),
      .dispatch_queue_pop   (dispatch_queue_pop),
      .queue_dispatch_empty (queue_dispatch_empty),
      .queue_dispatch_opcode(queue_dispatch_opcode),
      .queue_dispatch_args  (queue_dispatch_args),
      .queue_dispatch_cmd_id(queue_dispatch_cmd_id)
  );

  ppy_host_dispatch #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dispatch (
      .core_clk                 (core_clk),
      .core_rst_n               (core_rst_n),
      .regs_dispatch_descriptors(regs_dispatch_descriptors),
      .dispatch_queue_pop       (dispatch_queue_pop),
      .queue_dispatch_empty     (queue_dispatch_empty),
      .queue_dispatch_opcode    (queue_dispatch_opcode),
      .queue_dispatch_args      (queue_dispatch_args),
      .queue_dispatch_cmd_id    (queue_dispatch_cmd_id),
      .host_mgr_cmd_valid       (host_mgr_cmd_valid),
      .mgr_host_cmd_ready       (mgr_host_cmd_ready),
      .host_mgr_cmd             (host_mgr_cmd),
      .host_search_cmd_valid    (host_search_cmd_valid),
      .search_host_cmd_ready    (search_host_cmd_ready),
      .host_search_cmd          (host_search_cmd),
      .dispatch_ack_valid       (dispatch_ack_valid),
      .ack_dispatch_ready       (ack_dispatch_ready),
      .dispatch_ack             (dispatch_ack)
  );

  ppy_host_ack u_ack (
      .core_clk                (core_clk),
      .core_rst_n              (core_rst_n),
      .ingress_host_sample_time(ingress_host_sample_time),
      .mgr_host_ack_valid      (mgr_host_ack_valid),
      .host_mgr_ack_ready      (host_mgr_ack_ready),
      .mgr_host_ack            (mgr_host_ack),
      .search_host_ack_valid   (search_host_ack_valid),
      .host_search_ack_ready   (host_search_ack_ready),
      .search_host_ack         (search_host_ack),
      .dispatch_ack_valid      (dispatch_ack_valid),
      .ack_dispatch_ready      (ack_dispatch_ready),
      .dispatch_ack            (dispatch_ack),
      .ack_fifo_record_valid   (ack_fifo_record_valid),
      .fifo_ack_record_ready   (fifo_ack_record_ready),
      .ack_fifo_record         (ack_fifo_record),
      .ack_regs_rejected       (ack_regs_rejected)
  );

  // Record sources
  assign source_fifo_valid[SOURCE_ACK] = ack_fifo_record_valid;
  assign source_fifo_record[SOURCE_ACK] = ack_fifo_record;
  assign fifo_ack_record_ready = fifo_source_ready[SOURCE_ACK];
  assign source_fifo_valid[SOURCE_MGR] = mgr_host_record_valid;
  assign source_fifo_record[SOURCE_MGR] = mgr_host_record;
  assign host_mgr_record_ready = fifo_source_ready[SOURCE_MGR];
  assign source_fifo_valid[SOURCE_CORR] = corr_host_record_valid;
  assign source_fifo_record[SOURCE_CORR] = corr_host_record;
  assign host_corr_record_ready = fifo_source_ready[SOURCE_CORR];
  assign source_fifo_valid[SOURCE_LOOPS] = loops_host_record_valid;
  assign source_fifo_record[SOURCE_LOOPS] = loops_host_record;
  assign host_loops_record_ready = fifo_source_ready[SOURCE_LOOPS];
  assign source_fifo_valid[SOURCE_SEARCH] = search_host_record_valid;
  assign source_fifo_record[SOURCE_SEARCH] = search_host_record;
  assign host_search_record_ready = fifo_source_ready[SOURCE_SEARCH];
  assign source_fifo_valid[SOURCE_SYNC] = sync_host_record_valid;
  assign source_fifo_record[SOURCE_SYNC] = sync_host_record;
  assign host_sync_record_ready = fifo_source_ready[SOURCE_SYNC];

  // SYNC_DONE is raised when the sync unit's record is taken by the arbiter
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) sync_regs_done <= 1'b0;
    else sync_regs_done <= sync_host_record_valid && host_sync_record_ready;
  end

  ppy_host_record_fifo #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_record_fifo (
      .core_clk                (core_clk),
      .core_rst_n              (core_rst_n),
      .ingress_host_sample_time(ingress_host_sample_time),
      .source_fifo_valid       (source_fifo_valid),
      .fifo_source_ready       (fifo_source_ready),
      .source_fifo_record      (source_fifo_record),
      .fifo_writer_available   (fifo_writer_available),
      .writer_fifo_read_en     (writer_fifo_read_en),
      .writer_fifo_read_beat   (writer_fifo_read_beat),
      .fifo_writer_read_data   (fifo_writer_read_data),
      .writer_fifo_release     (writer_fifo_release),
      .writer_fifo_dropped     (writer_fifo_dropped),
      .fifo_regs_drop          (fifo_regs_drop),
      .fifo_regs_drop_count    (fifo_regs_drop_count),
      .fifo_level              (fifo_level)
  );

  ppy_host_ring_writer u_ring_writer (
      .core_clk             (core_clk),
      .core_rst_n           (core_rst_n),
      .regs_writer_enable   (regs_writer_enable),
      .regs_writer_base     (regs_writer_base),
      .regs_writer_size_log2(regs_writer_size_log2),
      .regs_writer_read     (regs_writer_read),
      .writer_regs_done     (writer_regs_done),
      .writer_regs_running  (writer_regs_running),
      .writer_regs_error    (writer_regs_error),
      .fifo_writer_available(fifo_writer_available),
      .writer_fifo_read_en  (writer_fifo_read_en),
      .writer_fifo_read_beat(writer_fifo_read_beat),
      .fifo_writer_read_data(fifo_writer_read_data),
      .writer_fifo_release  (writer_fifo_release),
      .writer_fifo_dropped  (writer_fifo_dropped),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_bresp          (m_axi_bresp),
      .writer_outstanding   (writer_outstanding)
  );

  // The protection bits are ignored, and every write response carries ID 0
  // because every burst is issued with ID 0.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, m_axi_bid};
  // verilator lint_on UNUSEDSIGNAL

endmodule
