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
    logic                   valid;
    logic [ACQ_TAG_W-1:0]   tag;
    sample_time_t           s0;
    logic [CODE_SLOT_W-1:0] code_slot;
    logic [CHIP_W-1:0]      code_len;
    logic [DESC_W-1:0]      desc_index;
    logic [NUM_PEAKS-1:0]   peak_valid;
  } table_entry_t;

  typedef struct packed {
    logic [FREQ_W-1:0]      doppler;
    logic [CHIP_W-1:0]      chip;
    logic [CODE_FRAC_W-1:0] frac;
  } handoff_t;

  handoff_t handoff_q[NUM_PEAKS];
  table_entry_t table_q[TABLE_DEPTH];
  handoff_t table_handoff_q[TABLE_DEPTH][NUM_PEAKS];
  logic [$clog2(TABLE_DEPTH)-1:0] table_next_q;
  logic table_write;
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

  always_ff @(posedge clk) begin
    if (handoff_write) begin
      handoff_q[handoff_peak] <= '{
          doppler: handoff_doppler,
          chip: handoff_chip,
          frac: handoff_frac
      };
    end
  end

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
      for (int entry = 0; entry < TABLE_DEPTH; entry++) table_q[entry].valid <= 1'b0;
      table_next_q <= '0;
    end else begin
      if (table_write) begin
        table_q[table_next_q] <= '{
            valid: 1'b1,
            tag: tag,
            s0: s0,
            code_slot: code_slot,
            code_len: code_len,
            desc_index: desc_index,
            peak_valid: {peaks[3].valid, peaks[2].valid, peaks[1].valid, peaks[0].valid}
        };
        table_next_q <= table_next_q + 1'b1;
      end
      if (gap) begin
        for (int entry = 0; entry < TABLE_DEPTH; entry++) table_q[entry].valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_write) table_handoff_q[table_next_q] <= handoff_q;
  end

  // Lookup, the newest entry wins a duplicate tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_mgr_lookup_valid <= 1'b0;
      search_mgr_lookup_found <= 1'b0;
      search_mgr_lookup <= '0;
    end else begin
      search_mgr_lookup_valid <= mgr_search_lookup_valid;
      if (mgr_search_lookup_valid) begin
        logic found;
        acq_handoff_t result;
        found  = 1'b0;
        result = '0;
        for (int age = 1; age <= TABLE_DEPTH; age++) begin
          logic [$clog2(TABLE_DEPTH)-1:0] entry;
          entry = table_next_q - ($clog2(TABLE_DEPTH))'(age);
          if (!found && table_q[entry].valid && table_q[entry].tag == mgr_search_lookup_tag &&
              table_q[entry].peak_valid[mgr_search_lookup_peak]) begin
            found = 1'b1;
            result = '{
                ref_time: table_q[entry].s0,
                code_slot: table_q[entry].code_slot,
                code_len: table_q[entry].code_len,
                desc_index: table_q[entry].desc_index,
                chip: table_handoff_q[entry][mgr_search_lookup_peak].chip,
                frac: table_handoff_q[entry][mgr_search_lookup_peak].frac,
                doppler: table_handoff_q[entry][mgr_search_lookup_peak].doppler
            };
          end
        end
        search_mgr_lookup_found <= found;
        search_mgr_lookup <= result;
      end
    end
  end

endmodule
