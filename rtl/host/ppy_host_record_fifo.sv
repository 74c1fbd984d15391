// Record arbiter and record FIFO
//
// Sources are served round robin, one record a clock, and each record takes
// the next sequence number as it is written. The grant is chosen a clock
// ahead, and each ready is a register holding this clock's offer. A record that finds the FIFO full
// is accepted from its source and dropped. Drops are counted, and the first
// free entry after a drop goes to an OVERFLOW record carrying the count, ahead
// of any source. The FIFO is eight 64-bit banks, one per beat, so a record is
// written in one clock and the writer reads it beat by beat.
module ppy_host_record_fifo
  import ppy_pkg::*;
#(
    parameter int NUM_SOURCES = 4
) (
    input logic core_clk,
    input logic core_rst_n,

    input sample_time_t ingress_host_sample_time,

    // Sources
    input  logic    [NUM_SOURCES-1:0] source_fifo_valid,
    output logic    [NUM_SOURCES-1:0] fifo_source_ready,
    input  record_t [NUM_SOURCES-1:0] source_fifo_record,

    // Ring writer
    output logic                  fifo_writer_available,
    input  logic                  writer_fifo_read_en,
    input  logic [           2:0] writer_fifo_read_beat,
    output logic [AXI_DATA_W-1:0] fifo_writer_read_data,
    input  logic                  writer_fifo_release,
    input  logic [           2:0] writer_fifo_dropped,

    // Counters
    output logic                               fifo_regs_drop,
    output logic [                  SEQ_W-1:0] fifo_regs_drop_count,
    output logic [$clog2(RECORD_FIFO_DEPTH):0] fifo_level
);

  localparam int PTR_W = $clog2(RECORD_FIFO_DEPTH);

  // Each bank is made twice the FIFO depth and only its lower half is used.
  // The RAM wrapper maps only RAMs above 4,096 bits onto macros, and a bank of
  // exactly 64 words would otherwise be built from 4,096 flops.
  localparam int BANK_DEPTH = 2 * RECORD_FIFO_DEPTH;
  localparam int SOURCE_W = (NUM_SOURCES > 1) ? $clog2(NUM_SOURCES) : 1;

  logic alive_q;
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  logic [      PTR_W-1:0] head_q;
  logic [      PTR_W-1:0] tail_q;
  logic [        PTR_W:0] level_q;
  logic                   full;
  logic [NUM_SOURCES-1:0] ready_q;

  assign full = level_q == (PTR_W + 1)'(RECORD_FIFO_DEPTH);

  // Overflow record has priority over the sources
  logic [SEQ_W-1:0] overflow_pending_q;
  logic             overflow_pending_nonzero_q;
  logic             insert_overflow;

  assign insert_overflow = alive_q && overflow_pending_nonzero_q && !full;

  // Round robin grant for the next clock. The source granted in this clock is
  // left out, because its valid still shows the record being taken now.
  logic                   grant_valid_q;
  logic [   SOURCE_W-1:0] grant_q;
  logic [NUM_SOURCES-1:0] candidates;
  logic [   SOURCE_W-1:0] grant_index;
  logic                   grant_found;

  always_comb begin
    candidates = source_fifo_valid;
    if (grant_valid_q) candidates[grant_q] = 1'b0;
    grant_index = grant_q;
    grant_found = 1'b0;
    for (int offset = 1; offset <= NUM_SOURCES; offset++) begin
      int candidate;
      candidate = int'(grant_q) + offset;
      if (candidate >= NUM_SOURCES) candidate = candidate - NUM_SOURCES;
      if (!grant_found && candidates[candidate]) begin
        grant_found = 1'b1;
        grant_index = SOURCE_W'(candidate);
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      grant_valid_q <= 1'b0;
      grant_q <= SOURCE_W'(NUM_SOURCES - 1);
    end else begin
      grant_valid_q <= alive_q && grant_found;
      if (grant_found) grant_q <= grant_index;
    end
  end

  // Take the granted record
  logic offer;
  logic accept;
  logic store_source;
  logic drop_source;
  logic store;

  assign offer = alive_q && !insert_overflow && grant_valid_q;
  assign accept = offer && source_fifo_valid[grant_q];
  assign store_source = accept && !full;
  assign drop_source = accept && full;
  assign store = store_source || insert_overflow;

  assign fifo_source_ready = ready_q;

  // Record written this clock
  record_t overflow_record;
  record_t stored_record;
  logic [SEQ_W-1:0] seq_q;

  always_comb begin
    overflow_record = '0;
    overflow_record.rtype = REC_OVERFLOW;
    overflow_record.sample_time = ingress_host_sample_time;
    overflow_record.payload[SEQ_W-1:0] = overflow_pending_q;
    stored_record = insert_overflow ? overflow_record : source_fifo_record[grant_q];
    stored_record.seq = seq_q;
  end

  // Drop accounting
  logic [2:0] drops_now;

  assign drops_now = writer_fifo_dropped + {2'b0, drop_source};

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      overflow_pending_q <= '0;
      overflow_pending_nonzero_q <= 1'b0;
      fifo_regs_drop_count <= '0;
      fifo_regs_drop <= 1'b0;
    end else begin
      fifo_regs_drop <= drops_now != '0;
      fifo_regs_drop_count <= fifo_regs_drop_count + SEQ_W'(drops_now);
      if (insert_overflow) begin
        overflow_pending_q <= SEQ_W'(drops_now);
        overflow_pending_nonzero_q <= drops_now != '0;
      end else begin
        overflow_pending_q <= overflow_pending_q + SEQ_W'(drops_now);
        overflow_pending_nonzero_q <= overflow_pending_nonzero_q || drops_now != '0;
      end
    end
  end

  // Pointers
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      level_q <= '0;
      seq_q   <= '0;
    end else begin
      if (store) begin
        tail_q <= tail_q + 1'b1;
        seq_q  <= seq_q + 1'b1;
      end
      if (writer_fifo_release) head_q <= head_q + 1'b1;
      case ({
        store, writer_fifo_release
      })
        2'b10:   level_q <= level_q + 1'b1;
        2'b01:   level_q <= level_q - 1'b1;
        default: level_q <= level_q;
      endcase
    end
  end

  // Readies for the next clock. They repeat the offer decode on next-state
  // values, so a source's ready is a register and equals the offer above.
  logic [PTR_W:0] level_next;
  logic           overflow_nonzero_next;

  always_comb begin
    case ({
      store, writer_fifo_release
    })
      2'b10:   level_next = level_q + 1'b1;
      2'b01:   level_next = level_q - 1'b1;
      default: level_next = level_q;
    endcase
    if (insert_overflow) overflow_nonzero_next = drops_now != '0;
    else overflow_nonzero_next = overflow_pending_nonzero_q || drops_now != '0;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ready_q <= '0;
    end else begin
      ready_q <= '0;
      if (alive_q && grant_found &&
          !(overflow_nonzero_next && level_next != (PTR_W + 1)'(RECORD_FIFO_DEPTH))) begin
        ready_q[grant_index] <= 1'b1;
      end
    end
  end

  assign fifo_writer_available = level_q != '0;
  assign fifo_level = level_q;

  // One bank per beat
  logic [BURST_BEATS-1:0][AXI_DATA_W-1:0] bank_read_data;
  logic [2:0] read_beat_q;

  for (genvar beat = 0; beat < BURST_BEATS; beat++) begin : g_bank
    ppy_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(AXI_DATA_W)
    ) u_bank (
        .clk       (core_clk),
        .write_en  (store),
        .write_addr({1'b0, tail_q}),
        .write_data(stored_record[beat*AXI_DATA_W+:AXI_DATA_W]),
        .read_en   (writer_fifo_read_en && writer_fifo_read_beat == 3'(beat)),
        .read_addr ({1'b0, head_q}),
        .read_data (bank_read_data[beat])
    );
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) read_beat_q <= '0;
    else if (writer_fifo_read_en) read_beat_q <= writer_fifo_read_beat;
  end

  assign fifo_writer_read_data = bank_read_data[read_beat_q];

endmodule
