// Sample time, block packing and the ping-pong block buffers
//
// Each sample from the FIFO is converted to a 4-bit code pair, numbered with
// the 48-bit sample time and packed eight to a word into the buffer being
// filled. When its 128th word is written the buffer is announced to the
// correlator and filling moves to the other one. A front-end reset throws
// away the partial block, and the same block number and buffer are refilled
// and marked as a gap block.
module ppy_ingress_blocks
  import ppy_pkg::*;
  import ppy_ingress_pkg::*;
(
    input  logic                                 core_clk,
    input  logic                                 core_rst_n,
    input  logic                                 host_ingress_two_bit,
    input  logic                                 sample_valid,
    input  fe_sample_t                           sample,
    input  logic                                 fe_reset,
    output sample_time_t                         ingress_host_sample_time,
    output logic                                 ingress_corr_block_valid,
    output block_info_t                          ingress_corr_block,
    input  logic                                 corr_ingress_read_en,
    input  logic                                 corr_ingress_read_buffer,
    input  logic         [BLOCK_WORD_ADDR_W-1:0] corr_ingress_read_addr,
    output logic         [           WORD_W-1:0] ingress_corr_read_data,
    output logic                                 tap_valid,
    output sample_tap_t                          tap,
    output logic                                 tap_fe_reset,
    output logic                                 ingress_search_gap
);

  // Code conversion
  sample_code_t code;

  always_comb begin
    if (host_ingress_two_bit) begin
      code.i = {sample.i[1], 2'b00, sample.i[0]};
      code.q = {sample.q[1], 2'b00, sample.q[0]};
    end else begin
      code.i = sample.i;
      code.q = sample.q;
    end
  end

  // Block position
  logic         [SAMPLE_INDEX_W-1:0] sample_index;
  block_index_t                      block_index;
  logic                              write_buffer;
  logic                              block_gap;
  logic                              fe_reset_q;
  logic                              fe_reset_seen;
  logic                              block_last;

  assign block_last = sample_index == SAMPLE_INDEX_W'(SAMPLES_PER_BLOCK - 1);
  assign fe_reset_seen = fe_reset && !fe_reset_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fe_reset_q <= 1'b0;
    end else begin
      fe_reset_q <= fe_reset;
    end
  end

  // The FIFO holds back samples while fe_reset is high, so the flush and a
  // new sample never meet in one clock.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sample_index <= '0;
      block_index  <= '0;
      write_buffer <= 1'b0;
      block_gap    <= 1'b0;
    end else if (fe_reset) begin
      sample_index <= '0;
      block_gap    <= 1'b1;
    end else if (sample_valid) begin
      sample_index <= sample_index + 1'b1;
      if (block_last) begin
        block_index  <= block_index + 1'b1;
        write_buffer <= !write_buffer;
        block_gap    <= 1'b0;
      end else if (sample.gap) begin
        block_gap <= 1'b1;
      end
    end
  end

  assign ingress_host_sample_time = {block_index, sample_index};

  // Word packing
  logic [WORD_W-1:0] word;
  logic [WORD_W-1:0] word_complete;
  logic              word_last;

  assign word_last = sample_index[$clog2(SAMPLES_PER_WORD)-1:0] == '1;

  always_comb begin
    word_complete = word;
    word_complete[SAMPLE_W*sample_index[$clog2(SAMPLES_PER_WORD)-1:0]+:SAMPLE_W] = code;
  end

  always_ff @(posedge core_clk) begin
    if (sample_valid) word <= word_complete;
  end

  // Block buffers
  logic                         buffer_write_en;
  logic [BLOCK_WORD_ADDR_W-1:0] buffer_write_addr;
  logic [           WORD_W-1:0] buffer_read_data  [2];
  logic                         read_buffer_q;
  logic                         read_issued_q;

  assign buffer_write_en   = sample_valid && word_last && !fe_reset;
  assign buffer_write_addr = sample_index[SAMPLE_INDEX_W-1-:BLOCK_WORD_ADDR_W];

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    ppy_ram_1r1w #(
        .DEPTH(BLOCK_WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk       (core_clk),
        .write_en  (buffer_write_en && (write_buffer == 1'(b))),
        .write_addr(buffer_write_addr),
        .write_data(word_complete),
        .read_en   (corr_ingress_read_en && (corr_ingress_read_buffer == 1'(b))),
        .read_addr (corr_ingress_read_addr),
        .read_data (buffer_read_data[b])
    );
  end

  // The word leaves from a register, so the correlator's wipe arithmetic
  // does not sit behind the buffer macros and their select.
  always_ff @(posedge core_clk) begin
    if (corr_ingress_read_en) read_buffer_q <= corr_ingress_read_buffer;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) read_issued_q <= 1'b0;
    else read_issued_q <= corr_ingress_read_en;
  end

  always_ff @(posedge core_clk) begin
    if (read_issued_q) ingress_corr_read_data <= buffer_read_data[read_buffer_q];
  end

  // Block announcement, one clock after the last word is written
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ingress_corr_block_valid <= 1'b0;
    end else begin
      ingress_corr_block_valid <= sample_valid && block_last && !fe_reset;
    end
  end

  always_ff @(posedge core_clk) begin
    if (sample_valid && block_last) begin
      ingress_corr_block <= '{
          gap: block_gap || sample.gap,
          buffer: write_buffer,
          index: block_index
      };
    end
  end

  // Tap for the snapshot writer
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tap_valid          <= 1'b0;
      tap_fe_reset       <= 1'b0;
      ingress_search_gap <= 1'b0;
    end else begin
      tap_valid          <= sample_valid && !fe_reset;
      tap_fe_reset       <= fe_reset_seen;
      ingress_search_gap <= fe_reset_seen || (sample_valid && sample.gap);
    end
  end

  always_ff @(posedge core_clk) begin
    if (sample_valid) begin
      tap <= '{
          time_stamp: {block_index, sample_index},
          block_start: sample_index == '0,
          gap: sample.gap,
          code: code
      };
    end
  end

endmodule
