// Formal harness of the record path: arbiter, record FIFO and ring writer
//
// Two sources offer free records and hold them until taken, and a free AXI
// slave answers each burst once its last beat has gone, in order, with any
// response. The ring has four slots (two with RING_SIZE_LOG2 = 1) at a fixed
// base, and firmware's read pointer never passes RING_DONE. One stored
// record, picked at a free time, must come out as the burst whose count
// equals its sequence number, so every record leaves once and in order, with
// nothing lost or repeated between the FIFO and the bus. The beats sit in
// separate banks at one address, so in the bounded check one beat, picked at
// a free index, carries free data and the others are zero. Every RING_DONE
// step is matched to the OKAY response of the burst at that ring slot. The
// formal target builds a copy of the package with a 2-deep record FIFO and
// 2-beat bursts, so a full FIFO and both pointer wraps fall inside the
// bounded depth.
module ppy_host_records_formal
  import ppy_pkg::*;
#(
    parameter bit CHECK_DATA = 1'b0,
    parameter int RING_SIZE_LOG2 = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic         [           1:0] source_valid_free,
    input record_t      [           1:0] source_record_free,
    input sample_time_t                  sample_time,
    input logic                          enable,
    input logic         [AXI_ADDR_W-1:6] base,
    input logic         [           4:0] size_log2,
    input logic                          read_step,
    input logic                          awready,
    input logic                          wready,
    input logic                          bvalid_free,
    input logic         [           1:0] bresp,
    input logic                          pick,
    input logic         [           2:0] pick_beat
);

  localparam int NUM_SOURCES = 2;
  localparam int LEVEL_W = $clog2(RECORD_FIFO_DEPTH) + 1;
  localparam int COUNT_W = 8;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Sources hold a record until it is taken
  logic    [NUM_SOURCES-1:0] source_valid;
  logic    [NUM_SOURCES-1:0] source_ready;
  record_t [NUM_SOURCES-1:0] source_record;

  assign source_valid  = source_valid_free;
  assign source_record = source_record_free;

  // Design
  logic                  writer_available;
  logic                  read_en;
  logic [           2:0] read_beat;
  logic [AXI_DATA_W-1:0] read_data;
  logic                  release_record;
  logic [           2:0] dropped;
  logic                  drop;
  logic [     SEQ_W-1:0] drop_count;
  logic [   LEVEL_W-1:0] level;
  logic [     SEQ_W-1:0] read_pointer;
  logic [     SEQ_W-1:0] done;
  logic                  running;
  logic                  error;
  logic                  awvalid;
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic                  wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [           7:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [           2:0] outstanding;

  ppy_host_record_fifo #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_fifo (
      .core_clk                (clk),
      .core_rst_n              (rst_n),
      .ingress_host_sample_time(sample_time),
      .source_fifo_valid       (source_valid),
      .fifo_source_ready       (source_ready),
      .source_fifo_record      (source_record),
      .fifo_writer_available   (writer_available),
      .writer_fifo_read_en     (read_en),
      .writer_fifo_read_beat   (read_beat),
      .fifo_writer_read_data   (read_data),
      .writer_fifo_release     (release_record),
      .writer_fifo_dropped     (dropped),
      .fifo_regs_drop          (drop),
      .fifo_regs_drop_count    (drop_count),
      .fifo_level              (level)
  );

  ppy_host_ring_writer u_writer (
      .core_clk             (clk),
      .core_rst_n           (rst_n),
      .regs_writer_enable   (enable),
      .regs_writer_base     (base),
      .regs_writer_size_log2(size_log2),
      .regs_writer_read     (read_pointer),
      .writer_regs_done     (done),
      .writer_regs_running  (running),
      .writer_regs_error    (error),
      .fifo_writer_available(writer_available),
      .writer_fifo_read_en  (read_en),
      .writer_fifo_read_beat(read_beat),
      .fifo_writer_read_data(read_data),
      .writer_fifo_release  (release_record),
      .writer_fifo_dropped  (dropped),
      .m_axi_awvalid        (awvalid),
      .m_axi_awready        (awready),
      .m_axi_awid           (awid),
      .m_axi_awaddr         (awaddr),
      .m_axi_awlen          (awlen),
      .m_axi_awsize         (awsize),
      .m_axi_awburst        (awburst),
      .m_axi_awcache        (awcache),
      .m_axi_awprot         (awprot),
      .m_axi_wvalid         (wvalid),
      .m_axi_wready         (wready),
      .m_axi_wdata          (wdata),
      .m_axi_wstrb          (wstrb),
      .m_axi_wlast          (wlast),
      .m_axi_bvalid         (bvalid),
      .m_axi_bready         (bready),
      .m_axi_bresp          (bresp),
      .writer_outstanding   (outstanding)
  );

  // Reset first, then once more at any time
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  logic out_of_reset_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  // Free environment held to its rules
  logic    [NUM_SOURCES-1:0] held_valid_q;
  record_t [NUM_SOURCES-1:0] held_record_q;
  logic    [ AXI_ADDR_W-1:6] base_q;
  logic    [            4:0] size_log2_q;
  logic    [            2:0] pick_beat_q;
  logic    [      SEQ_W-1:0] read_pointer_q;

  always_ff @(posedge clk) begin
    held_valid_q  <= source_valid & ~source_ready & {NUM_SOURCES{rst_n}};
    held_record_q <= source_record;
    base_q        <= base;
    size_log2_q   <= size_log2;
    pick_beat_q   <= pick_beat;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_pointer_q <= '0;
    else if (read_step && read_pointer_q != done) read_pointer_q <= read_pointer_q + 1'b1;
  end

  assign read_pointer = read_pointer_q;

  // Bursts whose last beat has gone and that have no response yet
  logic [COUNT_W-1:0] aw_count_q;
  logic [COUNT_W-1:0] w_count_q;
  logic [COUNT_W-1:0] b_count_q;
  logic [        2:0] beat_q;
  logic               aw_fire;
  logic               w_fire;
  logic               b_fire;
  logic               b_error;

  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign b_fire = bvalid && bready;
  assign b_error = bresp == RESP_SLVERR || bresp == RESP_DECERR;
  assign bvalid  = bvalid_free && out_of_reset_q
      && b_count_q != aw_count_q && b_count_q != w_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      b_count_q  <= '0;
      beat_q     <= '0;
    end else begin
      if (aw_fire) aw_count_q <= aw_count_q + 1'b1;
      if (w_fire && wlast) w_count_q <= w_count_q + 1'b1;
      if (b_fire) b_count_q <= b_count_q + 1'b1;
      if (w_fire) beat_q <= wlast ? '0 : beat_q + 1'b1;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) begin
      assume ((held_valid_q & ~source_valid) == '0);
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (held_valid_q[source]) assume (source_record[source] == held_record_q[source]);
      end
      assume (base == base_q);
      assume (size_log2 == size_log2_q);
      assume (pick_beat == pick_beat_q);
    end
    assume (size_log2 == 5'(RING_SIZE_LOG2));
    if (CHECK_DATA) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        for (int beat = 0; beat < RECORD_W / AXI_DATA_W; beat++) begin
          if (beat != int'(pick_beat)) begin
            assume (source_record[source][beat*AXI_DATA_W+:AXI_DATA_W] == '0);
          end
        end
      end
      assume (sample_time == '0);
      assume (pick_beat < 3'(BURST_BEATS));
    end
    if (!rst_n) assume (source_valid == '0);
  end

  // Ring slot of every burst issued, oldest first
  logic [SEQ_W-1:0] slot_queue_q [4];
  logic [      2:0] slot_count_q;
  logic [SEQ_W-1:0] ring_mask;
  logic [SEQ_W-1:0] aw_slot;

  assign ring_mask = (SEQ_W'(1) << size_log2) - 1'b1;
  assign aw_slot   = SEQ_W'(awaddr[AXI_ADDR_W-1:6] - base) & ring_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= '0;
      for (int entry = 0; entry < 4; entry++) slot_queue_q[entry] <= '0;
    end else begin
      if (b_fire) begin
        for (int entry = 0; entry < 3; entry++) slot_queue_q[entry] <= slot_queue_q[entry+1];
      end
      if (aw_fire) slot_queue_q[2'(slot_count_q-3'(b_fire))] <= aw_slot;
      slot_count_q <= slot_count_q + 3'(aw_fire) - 3'(b_fire);
    end
  end

  // RING_DONE against the responses
  logic [SEQ_W-1:0] done_q;
  logic             done_step_allowed_q;
  logic [SEQ_W-1:0] responses_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
      done_step_allowed_q <= 1'b0;
      responses_q <= '0;
    end else begin
      done_q <= done;
      done_step_allowed_q <= b_fire && !b_error && slot_queue_q[0] == (done & ring_mask);
      if (b_fire) responses_q <= responses_q + 1'b1;
    end
  end

  // Records taken from the sources, stored and dropped
  logic             accepted;
  logic [SEQ_W-1:0] drops_q;
  logic [SEQ_W-1:0] stored_q;

  assign accepted = |(source_valid & source_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_q  <= '0;
      stored_q <= '0;
    end else begin
      drops_q <= drops_q + SEQ_W'(dropped) + SEQ_W'(u_fifo.drop_source);
      if (u_fifo.store) stored_q <= stored_q + 1'b1;
    end
  end

  // Followed record
  logic                  tracked_q;
  logic [     SEQ_W-1:0] tracked_seq_q;
  logic [AXI_DATA_W-1:0] tracked_beat_q;
  logic [     SEQ_W-1:0] bursts_q;
  logic                  tracked_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      tracked_seq_q <= '0;
      tracked_beat_q <= '0;
      bursts_q <= '0;
    end else begin
      if (u_fifo.store && pick && !tracked_q) begin
        tracked_q <= 1'b1;
        tracked_seq_q <= u_fifo.seq_q;
        tracked_beat_q <= u_fifo.stored_record[pick_beat*AXI_DATA_W+:AXI_DATA_W];
      end
      if (w_fire && wlast) bursts_q <= bursts_q + 1'b1;
    end
  end

  assign tracked_now = w_fire && tracked_q && bursts_q == tracked_seq_q && beat_q == pick_beat;

  // Sources are answered only from a live FIFO, one at a time
  records_one_source_taken :
  assert property (@(posedge clk) !out_of_reset_q || (source_ready & (source_ready - 1'b1)) == '0);

  // Every record taken is stored under the next sequence number, or dropped and counted
  records_stored_in_order :
  assert property (@(posedge clk) !out_of_reset_q || !u_fifo.store || u_fifo.seq_q == stored_q);

  records_drop_only_when_full :
  assert property (@(posedge clk) !out_of_reset_q || !u_fifo.drop_source ||
      level == LEVEL_W'(RECORD_FIFO_DEPTH));

  records_drops_counted :
  assert property (@(posedge clk) !out_of_reset_q || drop_count == drops_q);

  // Nothing lost, repeated or reordered between the FIFO and the bus
  records_tracked_beat :
  assert property (@(posedge clk) !(CHECK_DATA && out_of_reset_q && tracked_now) ||
      wdata == tracked_beat_q);

  records_written_after_stored :
  assert property (@(posedge clk) !out_of_reset_q || bursts_q <= stored_q);

  // RING_DONE moves one record at a time, on the OKAY of the burst at its slot
  records_done_on_response :
  assert property (@(posedge clk) !out_of_reset_q || done == done_q ||
      (done == done_q + 1'b1 && done_step_allowed_q));

  records_done_covers_responses :
  assert property (@(posedge clk) !out_of_reset_q || done <= responses_q);

  // Bookkeeping
  always_comb begin
    if (out_of_reset_q) begin
      assert (level <= LEVEL_W'(RECORD_FIFO_DEPTH));
      assert (slot_count_q == 3'(aw_count_q - b_count_q));
      assert (outstanding == 3'(aw_count_q - b_count_q) + 3'(awvalid));
      assert (u_fifo.level_q[LEVEL_W-2:0] == u_fifo.tail_q - u_fifo.head_q);
    end
  end

  // Reachability
  records_reach_full :
  cover property (@(posedge clk) out_of_reset_q && level == LEVEL_W'(RECORD_FIFO_DEPTH));

  records_reach_drop :
  cover property (@(posedge clk) out_of_reset_q && u_fifo.drop_source);

  records_reach_tail_wrap :
  cover property (@(posedge clk) out_of_reset_q && u_fifo.store && stored_q == SEQ_W'(RECORD_FIFO_DEPTH));

  records_reach_head_wrap :
  cover property (@(posedge clk) tracked_now && tracked_seq_q == SEQ_W'(RECORD_FIFO_DEPTH));

  records_reach_overflow_record :
  cover property (@(posedge clk) out_of_reset_q && u_fifo.insert_overflow);

  records_reach_done_wrap :
  cover property (@(posedge clk) out_of_reset_q && done != done_q &&
      (done_q & ring_mask) == ring_mask);

  records_reach_error :
  cover property (@(posedge clk) out_of_reset_q && b_fire && b_error && outstanding == 3'd2);

endmodule
