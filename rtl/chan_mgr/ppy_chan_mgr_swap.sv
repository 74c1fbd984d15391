// Channel manager SWAP record queue
module ppy_chan_mgr_swap
  import ppy_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    input logic         swap_write,
    input swap_report_t swap,
    input logic         swap_at_sec_epoch,

    output logic    mgr_host_record_valid,
    input  logic    host_mgr_record_ready,
    output record_t mgr_host_record,

    output logic swap_fifo_full
);

  localparam int SWAP_FIFO_DEPTH = 4;
  localparam int SWAP_FIFO_PTR_W = 2;

  typedef struct packed {
    logic [SHADOW_VERSION_W-1:0] shadow_version;
    logic                        at_sec_epoch;
    sample_time_t                epoch_time;
    generation_t                 generation;
    channel_t                    channel;
  } swap_entry_t;

  swap_entry_t                       swap_fifo      [SWAP_FIFO_DEPTH];
  logic        [SWAP_FIFO_PTR_W-1:0] swap_write_ptr;
  logic        [SWAP_FIFO_PTR_W-1:0] swap_read_ptr;
  logic        [  SWAP_FIFO_PTR_W:0] swap_count;
  logic                              swap_push;
  logic                              swap_pop;
  swap_entry_t                       swap_head;

  assign swap_fifo_full = swap_count == (SWAP_FIFO_PTR_W + 1)'(SWAP_FIFO_DEPTH);
  assign swap_push = swap_write && !swap_fifo_full;
  assign swap_pop = mgr_host_record_valid && host_mgr_record_ready;
  assign swap_head = swap_fifo[swap_read_ptr];

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      swap_write_ptr <= '0;
      swap_read_ptr <= '0;
      swap_count <= '0;
    end else begin
      if (swap_push) swap_write_ptr <= swap_write_ptr + 1'b1;
      if (swap_pop) swap_read_ptr <= swap_read_ptr + 1'b1;
      if (swap_push && !swap_pop) swap_count <= swap_count + 1'b1;
      else if (swap_pop && !swap_push) swap_count <= swap_count - 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (swap_push) begin
      swap_fifo[swap_write_ptr] <= '{
          shadow_version: swap.shadow_version,
          at_sec_epoch: swap_at_sec_epoch,
          epoch_time: swap.epoch_time,
          generation: swap.generation,
          channel: swap.channel
      };
    end
  end

  assign mgr_host_record_valid = swap_count != '0;

  always_comb begin
    mgr_host_record = '0;
    mgr_host_record.rtype = REC_SWAP;
    mgr_host_record.channel = 8'(swap_head.channel);
    mgr_host_record.generation = swap_head.generation;
    mgr_host_record.sample_time = swap_head.epoch_time;
    mgr_host_record.payload[SHADOW_VERSION_W-1:0] = swap_head.shadow_version;
    mgr_host_record.payload[4] = swap_head.at_sec_epoch;
  end

endmodule
