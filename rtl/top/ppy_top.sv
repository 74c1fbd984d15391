// Popayan-BB top level
//
// One band's acquisition and tracking engine. The ingress turns front-end
// samples into 1,024-sample blocks and snapshots, the search finds signals in
// a snapshot, the correlator serves every channel once per block, the loops
// close the carrier and code loops, the secondary sync finds the pilot's
// secondary code phase, and the host dumps every record to a DRAM ring.
module ppy_top
  import ppy_pkg::*;
#(
    parameter int NUM_CHANNELS = 48,
    parameter int NUM_LANES = 512
) (
    // Front end
    input logic       fe_clk,
    input logic       fe_rst_n,
    input logic       fe_valid,
    input logic [3:0] fe_i,
    input logic [3:0] fe_q,

    // Core
    input logic core_clk,
    input logic core_rst_n,

    // Host register port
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

    // Interrupt
    output logic irq
);

  // Host configuration
  host_cfg_t                            host_cfg;
  sample_time_t                         ingress_host_sample_time;

  // Ingress to correlator
  logic                                 ingress_corr_block_valid;
  block_info_t                          ingress_corr_block;
  logic                                 corr_ingress_read_en;
  logic                                 corr_ingress_read_buffer;
  logic          [                 6:0] corr_ingress_read_addr;
  logic          [                63:0] ingress_corr_read_data;

  // Ingress to search
  logic                                 ingress_search_capture_started;
  sample_time_t                         ingress_search_capture_s0;
  logic                                 ingress_search_snap_valid;
  logic          [                63:0] ingress_search_snap_data;
  logic                                 ingress_search_capture_done;
  logic                                 ingress_search_capture_aborted;
  logic                                 ingress_search_gap;

  // Correlator and channel manager
  logic                                 corr_mgr_slot_read;
  channel_t                             corr_mgr_slot_channel;
  chan_slot_t                           mgr_corr_slot;
  logic                                 corr_mgr_slot_busy;
  channel_t                             corr_mgr_slot_busy_channel;
  logic                                 corr_mgr_block_valid;
  block_index_t                         corr_mgr_block;
  logic                                 corr_mgr_swap_valid;
  swap_report_t                         corr_mgr_swap;

  // Correlator and code memory
  logic                                 corr_code_prime_valid;
  code_prime_t                          corr_code_prime;
  logic                                 corr_code_group_valid;
  logic                                 corr_code_group_start;
  code_group_t                          corr_code_group;
  logic                                 code_corr_replica_valid;
  logic          [                 7:0] code_corr_replica;

  // Dumps and loop updates
  logic                                 corr_loops_dump_valid;
  logic                                 loops_corr_dump_ready;
  dump_t                                corr_loops_dump;
  logic                                 loops_mgr_update_valid;
  logic                                 mgr_loops_update_ready;
  nco_update_t                          loops_mgr_update;
  logic                                 corr_sync_prompt_valid;
  epoch_prompt_t                        corr_sync_prompt;

  // Commands and records
  logic                                 host_mgr_cmd_valid;
  logic                                 mgr_host_cmd_ready;
  cmd_t                                 host_mgr_cmd;
  logic                                 mgr_host_ack_valid;
  logic                                 host_mgr_ack_ready;
  ack_t                                 mgr_host_ack;
  logic                                 mgr_host_record_valid;
  logic                                 host_mgr_record_ready;
  record_t                              mgr_host_record;
  logic                                 corr_host_record_valid;
  logic                                 host_corr_record_ready;
  record_t                              corr_host_record;
  logic                                 loops_host_record_valid;
  logic                                 host_loops_record_ready;
  record_t                              loops_host_record;
  logic                                 corr_host_block_done;
  logic          [                13:0] corr_host_block_clocks;

  // Code table writes
  logic                                 host_code_write_valid;
  logic                                 code_host_write_ready;
  code_write_t                          host_code_write;

  // Code reads of the secondary sync and search units
  logic                                 sync_code_read_valid;
  logic                                 code_sync_read_ready;
  logic          [SECONDARY_ADDR_W-1:0] sync_code_read_addr;
  logic                                 code_sync_read_data_valid;
  logic          [          WORD_W-1:0] code_sync_read_data;
  logic                                 search_code_read_valid;
  logic                                 code_search_read_ready;
  logic          [  PRIMARY_ADDR_W-1:0] search_code_read_addr;
  logic                                 code_search_read_data_valid;
  logic          [          WORD_W-1:0] code_search_read_data;

  // Search capture
  logic                                 search_ingress_capture_start;
  capture_cfg_t                         search_ingress_capture_cfg;
  logic                                 search_ingress_capture_abort;

  // Host and search
  logic                                 host_search_cmd_valid;
  logic                                 search_host_cmd_ready;
  cmd_t                                 host_search_cmd;
  logic                                 search_host_ack_valid;
  logic                                 host_search_ack_ready;
  ack_t                                 search_host_ack;
  logic                                 search_host_record_valid;
  logic                                 host_search_record_ready;
  record_t                              search_host_record;
  logic                                 search_host_snapshot_valid;
  logic                                 search_host_acq_done;

  // Handoff lookups
  logic                                 mgr_search_lookup_valid;
  logic          [       ACQ_TAG_W-1:0] mgr_search_lookup_tag;
  logic          [                 1:0] mgr_search_lookup_peak;
  logic                                 search_mgr_lookup_valid;
  logic                                 search_mgr_lookup_found;
  acq_handoff_t                         search_mgr_lookup;

  // Secondary sync
  logic                                 mgr_sync_job_valid;
  logic                                 sync_mgr_job_ready;
  sync_job_t                            mgr_sync_job;
  logic                                 sync_mgr_long_busy;
  logic                                 sync_mgr_result_valid;
  logic                                 mgr_sync_result_ready;
  sync_result_t                         sync_mgr_result;
  logic                                 sync_host_record_valid;
  logic                                 host_sync_record_ready;
  record_t                              sync_host_record;

  ppy_ingress u_ingress (
      .fe_clk                        (fe_clk),
      .fe_rst_n                      (fe_rst_n),
      .fe_valid                      (fe_valid),
      .fe_i                          (fe_i),
      .fe_q                          (fe_q),
      .core_clk                      (core_clk),
      .core_rst_n                    (core_rst_n),
      .host_ingress_two_bit          (host_cfg.two_bit_samples),
      .ingress_host_sample_time      (ingress_host_sample_time),
      .ingress_corr_block_valid      (ingress_corr_block_valid),
      .ingress_corr_block            (ingress_corr_block),
      .corr_ingress_read_en          (corr_ingress_read_en),
      .corr_ingress_read_buffer      (corr_ingress_read_buffer),
      .corr_ingress_read_addr        (corr_ingress_read_addr),
      .ingress_corr_read_data        (ingress_corr_read_data),
      .search_ingress_capture_start  (search_ingress_capture_start),
      .search_ingress_capture_cfg    (search_ingress_capture_cfg),
      .search_ingress_capture_abort  (search_ingress_capture_abort),
      .ingress_search_capture_started(ingress_search_capture_started),
      .ingress_search_capture_s0     (ingress_search_capture_s0),
      .ingress_search_snap_valid     (ingress_search_snap_valid),
      .ingress_search_snap_data      (ingress_search_snap_data),
      .ingress_search_capture_done   (ingress_search_capture_done),
      .ingress_search_capture_aborted(ingress_search_capture_aborted),
      .ingress_search_gap            (ingress_search_gap)
  );

  ppy_code_mem u_code_mem (
      .core_clk                   (core_clk),
      .core_rst_n                 (core_rst_n),
      .host_code_boc_mask         (host_cfg.boc_mask),
      .corr_code_prime_valid      (corr_code_prime_valid),
      .corr_code_prime            (corr_code_prime),
      .corr_code_group_valid      (corr_code_group_valid),
      .corr_code_group_start      (corr_code_group_start),
      .corr_code_group            (corr_code_group),
      .code_corr_replica_valid    (code_corr_replica_valid),
      .code_corr_replica          (code_corr_replica),
      .sync_code_read_valid       (sync_code_read_valid),
      .code_sync_read_ready       (code_sync_read_ready),
      .sync_code_read_addr        (sync_code_read_addr),
      .code_sync_read_data_valid  (code_sync_read_data_valid),
      .code_sync_read_data        (code_sync_read_data),
      .search_code_read_valid     (search_code_read_valid),
      .code_search_read_ready     (code_search_read_ready),
      .search_code_read_addr      (search_code_read_addr),
      .code_search_read_data_valid(code_search_read_data_valid),
      .code_search_read_data      (code_search_read_data),
      .host_code_write_valid      (host_code_write_valid),
      .code_host_write_ready      (code_host_write_ready),
      .host_code_write            (host_code_write)
  );

  ppy_correlator #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_correlator (
      .core_clk                  (core_clk),
      .core_rst_n                (core_rst_n),
      .ingress_corr_block_valid  (ingress_corr_block_valid),
      .ingress_corr_block        (ingress_corr_block),
      .corr_ingress_read_en      (corr_ingress_read_en),
      .corr_ingress_read_buffer  (corr_ingress_read_buffer),
      .corr_ingress_read_addr    (corr_ingress_read_addr),
      .ingress_corr_read_data    (ingress_corr_read_data),
      .corr_mgr_slot_read        (corr_mgr_slot_read),
      .corr_mgr_slot_channel     (corr_mgr_slot_channel),
      .mgr_corr_slot             (mgr_corr_slot),
      .corr_mgr_slot_busy        (corr_mgr_slot_busy),
      .corr_mgr_slot_busy_channel(corr_mgr_slot_busy_channel),
      .corr_mgr_block_valid      (corr_mgr_block_valid),
      .corr_mgr_block            (corr_mgr_block),
      .corr_mgr_swap_valid       (corr_mgr_swap_valid),
      .corr_mgr_swap             (corr_mgr_swap),
      .corr_code_prime_valid     (corr_code_prime_valid),
      .corr_code_prime           (corr_code_prime),
      .corr_code_group_valid     (corr_code_group_valid),
      .corr_code_group_start     (corr_code_group_start),
      .corr_code_group           (corr_code_group),
      .code_corr_replica_valid   (code_corr_replica_valid),
      .code_corr_replica         (code_corr_replica),
      .corr_loops_dump_valid     (corr_loops_dump_valid),
      .loops_corr_dump_ready     (loops_corr_dump_ready),
      .corr_loops_dump           (corr_loops_dump),
      .corr_sync_prompt_valid    (corr_sync_prompt_valid),
      .corr_sync_prompt          (corr_sync_prompt),
      .corr_host_record_valid    (corr_host_record_valid),
      .host_corr_record_ready    (host_corr_record_ready),
      .corr_host_record          (corr_host_record),
      .corr_host_block_done      (corr_host_block_done),
      .corr_host_block_clocks    (corr_host_block_clocks)
  );

  ppy_loops #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_loops (
      .core_clk                 (core_clk),
      .core_rst_n               (core_rst_n),
      .host_loops_update_records(host_cfg.update_records),
      .corr_loops_dump_valid    (corr_loops_dump_valid),
      .loops_corr_dump_ready    (loops_corr_dump_ready),
      .corr_loops_dump          (corr_loops_dump),
      .loops_mgr_update_valid   (loops_mgr_update_valid),
      .mgr_loops_update_ready   (mgr_loops_update_ready),
      .loops_mgr_update         (loops_mgr_update),
      .loops_host_record_valid  (loops_host_record_valid),
      .host_loops_record_ready  (host_loops_record_ready),
      .loops_host_record        (loops_host_record)
  );

  ppy_chan_mgr #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_chan_mgr (
      .core_clk                  (core_clk),
      .core_rst_n                (core_rst_n),
      .host_mgr_cmd_valid        (host_mgr_cmd_valid),
      .mgr_host_cmd_ready        (mgr_host_cmd_ready),
      .host_mgr_cmd              (host_mgr_cmd),
      .mgr_host_ack_valid        (mgr_host_ack_valid),
      .host_mgr_ack_ready        (host_mgr_ack_ready),
      .mgr_host_ack              (mgr_host_ack),
      .mgr_host_record_valid     (mgr_host_record_valid),
      .host_mgr_record_ready     (host_mgr_record_ready),
      .mgr_host_record           (mgr_host_record),
      .corr_mgr_slot_read        (corr_mgr_slot_read),
      .corr_mgr_slot_channel     (corr_mgr_slot_channel),
      .mgr_corr_slot             (mgr_corr_slot),
      .corr_mgr_slot_busy        (corr_mgr_slot_busy),
      .corr_mgr_slot_busy_channel(corr_mgr_slot_busy_channel),
      .corr_mgr_block_valid      (corr_mgr_block_valid),
      .corr_mgr_block            (corr_mgr_block),
      .corr_mgr_swap_valid       (corr_mgr_swap_valid),
      .corr_mgr_swap             (corr_mgr_swap),
      .loops_mgr_update_valid    (loops_mgr_update_valid),
      .mgr_loops_update_ready    (mgr_loops_update_ready),
      .loops_mgr_update          (loops_mgr_update),
      .mgr_search_lookup_valid   (mgr_search_lookup_valid),
      .mgr_search_lookup_tag     (mgr_search_lookup_tag),
      .mgr_search_lookup_peak    (mgr_search_lookup_peak),
      .search_mgr_lookup_valid   (search_mgr_lookup_valid),
      .search_mgr_lookup_found   (search_mgr_lookup_found),
      .search_mgr_lookup         (search_mgr_lookup),
      .mgr_sync_job_valid        (mgr_sync_job_valid),
      .sync_mgr_job_ready        (sync_mgr_job_ready),
      .mgr_sync_job              (mgr_sync_job),
      .sync_mgr_long_busy        (sync_mgr_long_busy),
      .sync_mgr_result_valid     (sync_mgr_result_valid),
      .mgr_sync_result_ready     (mgr_sync_result_ready),
      .sync_mgr_result           (sync_mgr_result)
  );

  ppy_search #(
      .NUM_LANES(NUM_LANES)
  ) u_search (
      .core_clk                      (core_clk),
      .core_rst_n                    (core_rst_n),
      .host_search_cmd_valid         (host_search_cmd_valid),
      .search_host_cmd_ready         (search_host_cmd_ready),
      .host_search_cmd               (host_search_cmd),
      .search_host_ack_valid         (search_host_ack_valid),
      .host_search_ack_ready         (host_search_ack_ready),
      .search_host_ack               (search_host_ack),
      .search_host_record_valid      (search_host_record_valid),
      .host_search_record_ready      (host_search_record_ready),
      .search_host_record            (search_host_record),
      .host_search_threshold         (host_cfg.snapshot_threshold),
      .search_host_snapshot_valid    (search_host_snapshot_valid),
      .search_host_acq_done          (search_host_acq_done),
      .search_ingress_capture_start  (search_ingress_capture_start),
      .search_ingress_capture_cfg    (search_ingress_capture_cfg),
      .search_ingress_capture_abort  (search_ingress_capture_abort),
      .ingress_search_capture_started(ingress_search_capture_started),
      .ingress_search_capture_s0     (ingress_search_capture_s0),
      .ingress_search_snap_valid     (ingress_search_snap_valid),
      .ingress_search_snap_data      (ingress_search_snap_data),
      .ingress_search_capture_done   (ingress_search_capture_done),
      .ingress_search_capture_aborted(ingress_search_capture_aborted),
      .ingress_search_gap            (ingress_search_gap),
      .search_code_read_valid        (search_code_read_valid),
      .code_search_read_ready        (code_search_read_ready),
      .search_code_read_addr         (search_code_read_addr),
      .code_search_read_data_valid   (code_search_read_data_valid),
      .code_search_read_data         (code_search_read_data),
      .mgr_search_lookup_valid       (mgr_search_lookup_valid),
      .mgr_search_lookup_tag         (mgr_search_lookup_tag),
      .mgr_search_lookup_peak        (mgr_search_lookup_peak),
      .search_mgr_lookup_valid       (search_mgr_lookup_valid),
      .search_mgr_lookup_found       (search_mgr_lookup_found),
      .search_mgr_lookup             (search_mgr_lookup)
  );

  ppy_sec_sync #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_sec_sync (
      .core_clk                 (core_clk),
      .core_rst_n               (core_rst_n),
      .corr_sync_prompt_valid   (corr_sync_prompt_valid),
      .corr_sync_prompt         (corr_sync_prompt),
      .mgr_sync_job_valid       (mgr_sync_job_valid),
      .sync_mgr_job_ready       (sync_mgr_job_ready),
      .mgr_sync_job             (mgr_sync_job),
      .sync_mgr_long_busy       (sync_mgr_long_busy),
      .sync_mgr_result_valid    (sync_mgr_result_valid),
      .mgr_sync_result_ready    (mgr_sync_result_ready),
      .sync_mgr_result          (sync_mgr_result),
      .sync_code_read_valid     (sync_code_read_valid),
      .code_sync_read_ready     (code_sync_read_ready),
      .sync_code_read_addr      (sync_code_read_addr),
      .code_sync_read_data_valid(code_sync_read_data_valid),
      .code_sync_read_data      (code_sync_read_data),
      .sync_host_record_valid   (sync_host_record_valid),
      .host_sync_record_ready   (host_sync_record_ready),
      .sync_host_record         (sync_host_record)
  );

  ppy_host #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_LANES   (NUM_LANES)
  ) u_host (
      .core_clk                  (core_clk),
      .core_rst_n                (core_rst_n),
      .s_axil_awvalid            (s_axil_awvalid),
      .s_axil_awready            (s_axil_awready),
      .s_axil_awaddr             (s_axil_awaddr),
      .s_axil_awprot             (s_axil_awprot),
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
      .s_axil_arprot             (s_axil_arprot),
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
      .ingress_host_sample_time  (ingress_host_sample_time),
      .corr_host_block_done      (corr_host_block_done),
      .corr_host_block_clocks    (corr_host_block_clocks),
      .host_mgr_cmd_valid        (host_mgr_cmd_valid),
      .mgr_host_cmd_ready        (mgr_host_cmd_ready),
      .host_mgr_cmd              (host_mgr_cmd),
      .mgr_host_ack_valid        (mgr_host_ack_valid),
      .host_mgr_ack_ready        (host_mgr_ack_ready),
      .mgr_host_ack              (mgr_host_ack),
      .mgr_host_record_valid     (mgr_host_record_valid),
      .host_mgr_record_ready     (host_mgr_record_ready),
      .mgr_host_record           (mgr_host_record),
      .corr_host_record_valid    (corr_host_record_valid),
      .host_corr_record_ready    (host_corr_record_ready),
      .corr_host_record          (corr_host_record),
      .loops_host_record_valid   (loops_host_record_valid),
      .host_loops_record_ready   (host_loops_record_ready),
      .loops_host_record         (loops_host_record),
      .host_search_cmd_valid     (host_search_cmd_valid),
      .search_host_cmd_ready     (search_host_cmd_ready),
      .host_search_cmd           (host_search_cmd),
      .search_host_ack_valid     (search_host_ack_valid),
      .host_search_ack_ready     (host_search_ack_ready),
      .search_host_ack           (search_host_ack),
      .search_host_record_valid  (search_host_record_valid),
      .host_search_record_ready  (host_search_record_ready),
      .search_host_record        (search_host_record),
      .search_host_snapshot_valid(search_host_snapshot_valid),
      .search_host_acq_done      (search_host_acq_done),
      .sync_host_record_valid    (sync_host_record_valid),
      .host_sync_record_ready    (host_sync_record_ready),
      .sync_host_record          (sync_host_record),
      .host_code_write_valid     (host_code_write_valid),
      .code_host_write_ready     (code_host_write_ready),
      .host_code_write           (host_code_write)
  );


endmodule
