// REC_ACQ record, the table of the last four results and the handoff lookup
module ppy_search_results
  import ppy_pkg::*;
  import ppy_search_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Search that finishes
    input logic                             record_issue,
    input logic         [    ACQ_TAG_W-1:0] tag,
    input logic         [  CODE_SLOT_W-1:0] code_slot,
    input logic         [       CHIP_W-1:0] code_len,
    input logic         [       DESC_W-1:0] desc_index,
    input sample_time_t                     s0,
    input logic                             truncated,
    input logic                             gap_flag,
    input peak_t        [    NUM_PEAKS-1:0] peaks,
    input logic         [      NOISE_W-1:0] noise_sum,
    input logic         [ CELL_COUNT_W-1:0] cell_count,
    input logic         [ PASS_COUNT_W-1:0] pass_count,
    input logic         [CYCLE_COUNT_W-1:0] cycle_count,

    // Post-pass results, and the handoff values one peak at a time
    input logic [PHASE_SAMPLES_W-1:0] resolved_phase [NUM_PEAKS],
    input logic [       OFFSET_W-1:0] offset         [NUM_PEAKS],
    input logic [  CODE_REFINE_W-1:0] code_refine    [NUM_PEAKS],
    input logic                       handoff_write,
    input logic [                1:0] handoff_peak,
    input logic [         CHIP_W-1:0] handoff_chip,
    input logic [    CODE_FRAC_W-1:0] handoff_frac,
    input logic [         FREQ_W-1:0] handoff_doppler,

    input logic gap,

    output logic    search_host_record_valid,
    input  logic    host_search_record_ready,
    output record_t search_host_record,
    output logic    acq_done,

    input  logic                         mgr_search_lookup_valid,
    input  logic         [ACQ_TAG_W-1:0] mgr_search_lookup_tag,
    input  logic         [          1:0] mgr_search_lookup_peak,
    output logic                         search_mgr_lookup_valid,
    output logic                         search_mgr_lookup_found,
    output acq_handoff_t                 search_mgr_lookup
);

  typedef struct packed {
    logic                 valid;
    logic [ACQ_TAG_W-1:0] tag;
    logic [NUM_PEAKS-1:0] peak_valid;
  } table_entry_t;

  localparam int SLOTS = TABLE_DEPTH + 1;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int STORE_ADDR_W = SLOT_W + 2;

  table_entry_t table_q[TABLE_DEPTH];
  logic [SLOT_W-1:0] entry_slot_q[TABLE_DEPTH];
  logic [SLOT_W-1:0] free_slot_q;
  logic [$clog2(TABLE_DEPTH)-1:0] table_next_q;
  logic table_write;
  logic lookup_hit;
  logic lookup_found;
  logic [$clog2(TABLE_DEPTH)-1:0] lookup_entry;
  logic lookup_read;
  logic [STORE_ADDR_W-1:0] lookup_addr;
  acq_handoff_t store_read;
  acq_handoff_t store_write;
  logic lookup_found_q;
  logic record_valid_q;
  record_t record_q;

  function automatic logic [15:0] value_field(logic [NONCOHERENT_W-1:0] value);
    int length;
    int exponent;
    length = 0;
    for (int bit_index = 0; bit_index < NONCOHERENT_W; bit_index++) begin
      if (value[bit_index]) length = bit_index + 1;
    end
    exponent = (length > VALUE_MANTISSA_W) ? length - VALUE_MANTISSA_W : 0;
    return {VALUE_EXPONENT_W'(exponent), VALUE_MANTISSA_W'(value >> exponent)};
  endfunction

  // Handoff store of five slots of four peaks, each word the whole lookup
  // answer. The table entries own four of them and the running search writes
  // its handoff into the free one, which a table write hands to the new entry
  // in exchange for the oldest entry's slot. A result thus enters the table
  // without a copy, and a truncated search only leaves data in the free slot.
  // S0 and the job fields hold from the capture to the record.
  assign store_write = '{
          ref_time: s0,
          code_slot: code_slot,
          code_len: code_len,
          desc_index: desc_index,
          chip: handoff_chip,
          frac: handoff_frac,
          doppler: handoff_doppler
      };

  ppy_ram_1r1w #(
      .DEPTH       (SLOTS * NUM_PEAKS),
      .WIDTH       ($bits(acq_handoff_t)),
      .SMALL_MACROS(1'b1)
  ) u_handoff (
      .clk       (clk),
      .write_en  (handoff_write),
      .write_addr({free_slot_q, handoff_peak}),
      .write_data(store_write),
      .read_en   (lookup_read),
      .read_addr (lookup_addr),
      .read_data (store_read)
  );

  // Record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
      acq_done <= 1'b0;
    end else begin
      acq_done <= record_issue;
      if (record_issue) record_valid_q <= 1'b1;
      else if (host_search_record_ready) record_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (record_issue) begin
      record_q <= '0;
      record_q.rtype <= REC_ACQ;
      record_q.sample_time <= s0;
      record_q.flags <= FLAGS_W'({gap_flag, truncated, 1'b0});
      for (int peak = 0; peak < NUM_PEAKS; peak++) begin
        logic valid;
        valid = peaks[peak].valid && !truncated;
        record_q.payload[64*peak+:64] <= valid ? {value_field(
            peaks[peak].value
        ), code_refine[peak], 1'b1, offset[peak], peaks[peak].bin, peaks[peak].phase,
            resolved_phase[peak]} : 64'h0;
      end
      record_q.payload[256+:64] <= {cell_count, noise_sum};
      record_q.payload[320+:64] <= {30'(cycle_count >> 6), pass_count, tag};
    end
  end

  assign search_host_record_valid = record_valid_q;
  assign search_host_record = record_q;

  // Result table
  assign table_write = record_issue && !truncated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < TABLE_DEPTH; entry++) begin
        table_q[entry].valid <= 1'b0;
        entry_slot_q[entry]  <= SLOT_W'(entry);
      end
      free_slot_q  <= SLOT_W'(TABLE_DEPTH);
      table_next_q <= '0;
    end else begin
      if (table_write) begin
        entry_slot_q[table_next_q] <= free_slot_q;
        free_slot_q <= entry_slot_q[table_next_q];
        table_q[table_next_q] <= '{
            valid: 1'b1,
            tag: tag,
            peak_valid: {peaks[3].valid, peaks[2].valid, peaks[1].valid, peaks[0].valid}
        };
        table_next_q <= table_next_q + 1'b1;
      end
      if (gap) begin
        for (int entry = 0; entry < TABLE_DEPTH; entry++) table_q[entry].valid <= 1'b0;
      end
    end
  end

  // Lookup. The newest entry of the tag is picked on the tag alone, and its
  // valid bit for the named peak then decides found, so an older entry of the
  // same tag is never answered. The store is read in the request clock, so
  // the answer still comes one clock later.
  always_comb begin
    logic [$clog2(TABLE_DEPTH)-1:0] entry;
    lookup_hit   = 1'b0;
    lookup_entry = '0;
    for (int age = TABLE_DEPTH; age >= 1; age--) begin
      entry = table_next_q - ($clog2(TABLE_DEPTH))'(age);
      if (table_q[entry].valid && table_q[entry].tag == mgr_search_lookup_tag) begin
        lookup_hit   = 1'b1;
        lookup_entry = entry;
      end
    end
  end

  assign lookup_found = lookup_hit && table_q[lookup_entry].peak_valid[mgr_search_lookup_peak];
  assign lookup_read  = mgr_search_lookup_valid && lookup_found;
  assign lookup_addr  = {entry_slot_q[lookup_entry], mgr_search_lookup_peak};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_mgr_lookup_valid <= 1'b0;
      lookup_found_q <= 1'b0;
    end else begin
      search_mgr_lookup_valid <= mgr_search_lookup_valid;
      if (mgr_search_lookup_valid) lookup_found_q <= lookup_found;
    end
  end

  // The answer is read in the clock of search_mgr_lookup_valid
  assign search_mgr_lookup = lookup_found_q ? store_read : '0;
  assign search_mgr_lookup_found = lookup_found_q;

endmodule
