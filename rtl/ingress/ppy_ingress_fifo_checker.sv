// Assertions on the sample FIFO pointers, bound into ppy_ingress_fifo

// The assertions use the resets in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset net
/* verilator lint_off SYNCASYNCNET */
module ppy_ingress_fifo_checker
  import ppy_pkg::*;
  import ppy_ingress_pkg::*;
(
    input logic                           fe_clk,
    input logic                           core_clk,
    input logic                           fe_rst_n,
    input logic                           fe_valid,
    input logic                           pending_gap,
    input logic                           write_rst_n,
    input logic                           read_rst_n,
    input logic                           write_en,
    input logic                           full,
    input logic                           read_en,
    input logic                           empty,
    input logic       [   FIFO_PTR_W-1:0] write_bin,
    input logic       [   FIFO_PTR_W-1:0] write_gray,
    input logic       [   FIFO_PTR_W-1:0] read_bin,
    input logic       [   FIFO_PTR_W-1:0] read_gray,
    input logic       [   FIFO_PTR_W-1:0] read_gray_fe,
    input logic       [   FIFO_PTR_W-1:0] write_gray_core,
    input logic       [SAMPLE_CODE_W-1:0] fe_i,
    input logic       [SAMPLE_CODE_W-1:0] fe_q,
    input logic                           core_sample_valid,
    input fe_sample_t                     core_sample,
    input fe_sample_t                     storage          [FIFO_DEPTH]
);

  function automatic logic [FIFO_PTR_W-1:0] gray_to_bin(logic [FIFO_PTR_W-1:0] gray);
    logic [FIFO_PTR_W-1:0] bin;
    bin[FIFO_PTR_W-1] = gray[FIFO_PTR_W-1];
    for (int bit_index = FIFO_PTR_W - 2; bit_index >= 0; bit_index--) begin
      bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    end
    return bin;
  endfunction

  // Write side
  fifo_no_write_when_full :
  assert property (@(posedge fe_clk) disable iff (!write_rst_n) write_en |-> !full);

  fifo_occupancy_in_range :
  assert property (@(posedge fe_clk) disable iff (!write_rst_n) FIFO_PTR_W'(write_bin - gray_to_bin(
      read_gray_fe
  )) <= FIFO_PTR_W'(FIFO_DEPTH));

  fifo_write_gray_one_bit :
  assert property (@(posedge fe_clk) disable iff (!write_rst_n) $countones(
      write_gray ^ $past(write_gray)
  ) <= 1);

  fifo_read_gray_fe_one_bit :
  assert property (@(posedge fe_clk) disable iff (!write_rst_n) $countones(
      read_gray_fe ^ $past(read_gray_fe)
  ) <= 1);

  // Read side
  fifo_no_read_when_empty :
  assert property (@(posedge core_clk) disable iff (!read_rst_n) read_en |-> !empty);

  fifo_read_gray_one_bit :
  assert property (@(posedge core_clk) disable iff (!read_rst_n) $countones(
      read_gray ^ $past(read_gray)
  ) <= 1);

  fifo_write_gray_core_one_bit :
  assert property (@(posedge core_clk) disable iff (!read_rst_n) $countones(
      write_gray_core ^ $past(write_gray_core)
  ) <= 1);

  // No slot written over before it is read, none read before it is written
  fifo_write_to_free_slot :
  assert property (@(posedge fe_clk) disable iff (!write_rst_n)
      write_en |-> FIFO_PTR_W'(write_bin - read_bin) < FIFO_PTR_W'(FIFO_DEPTH));

  fifo_read_of_written_slot :
  assert property (@(posedge core_clk) disable iff (!read_rst_n) read_en |-> write_bin != read_bin);

  // A sample offered and not stored marks the next stored one. A sample lost
  // while the write side is held in reset carries no mark, so the check skips
  // the first store after such a loss.
  logic gap_expected_q;
  logic unmarked_loss_q;

  always_ff @(posedge fe_clk or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      gap_expected_q  <= 1'b0;
      unmarked_loss_q <= 1'b0;
    end else if (fe_valid) begin
      gap_expected_q  <= !(write_en && write_rst_n);
      unmarked_loss_q <= write_en && !write_rst_n;
    end
  end

  fifo_gap_marked :
  assert property (@(posedge fe_clk) disable iff (!write_rst_n)
      write_en && !unmarked_loss_q |-> pending_gap == gap_expected_q);

  // Progress. The oldest stored sample waits at most PROGRESS_CLOCKS core
  // clocks, through the pointer crossing and the read side's reset release.
  // A write-side reset discards the stored samples and restarts the count.
  localparam int PROGRESS_CLOCKS = 4;

  logic [3:0] waiting_q;

  always_ff @(posedge core_clk or negedge write_rst_n) begin
    if (!write_rst_n) waiting_q <= '0;
    else if (write_bin == read_bin || read_en) waiting_q <= '0;
    else if (waiting_q != '1) waiting_q <= waiting_q + 1'b1;
  end

  fifo_progress :
  assert property (@(posedge core_clk) disable iff (!write_rst_n) waiting_q <= 4'(PROGRESS_CLOCKS));

  // Samples end to end. Every stored sample is numbered, waits in its slot
  // until it is read and leaves in order with its gap bit. A write-side reset
  // empties the whole FIFO, while a read-side reset alone leaves the written
  // samples behind, so the checks pause from such a reset to the next
  // write-side reset.
  localparam int INDEX_W = FIFO_PTR_W + 2;

  fe_sample_t               written_model      [2**INDEX_W];
  logic       [INDEX_W-1:0] written_q;
  logic       [INDEX_W-1:0] emitted_q;
  logic                     read_alone_reset_q;
  logic                     samples_checked;
  logic                     slots_hold_samples;

  always_ff @(posedge fe_clk or negedge write_rst_n) begin
    if (!write_rst_n) begin
      written_q <= '0;
    end else if (write_en) begin
      written_model[written_q] <= '{gap: pending_gap, q: fe_q, i: fe_i};
      written_q <= written_q + 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge write_rst_n) begin
    if (!write_rst_n) begin
      emitted_q <= '0;
      read_alone_reset_q <= 1'b0;
    end else begin
      if (core_sample_valid) emitted_q <= emitted_q + 1'b1;
      if (!read_rst_n) read_alone_reset_q <= 1'b1;
    end
  end

  assign samples_checked = write_rst_n && read_rst_n && !read_alone_reset_q;

  always_comb begin
    logic [INDEX_W-1:0] index;
    slots_hold_samples = 1'b1;
    for (int ahead = 0; ahead < FIFO_DEPTH; ahead++) begin
      index = emitted_q + INDEX_W'(core_sample_valid) + INDEX_W'(ahead);
      if (INDEX_W'(index - emitted_q) < INDEX_W'(written_q - emitted_q) &&
          storage[FIFO_ADDR_W'(index)] != written_model[index]) begin
        slots_hold_samples = 1'b0;
      end
    end
  end

  fifo_write_count_matches :
  assert property (@(posedge core_clk) disable iff (!samples_checked)
      write_bin == FIFO_PTR_W'(written_q));

  fifo_read_count_matches :
  assert property (@(posedge core_clk) disable iff (!samples_checked)
      read_bin == FIFO_PTR_W'(emitted_q) + FIFO_PTR_W'(core_sample_valid));

  fifo_in_flight_matches :
  assert property (@(posedge core_clk) disable iff (!samples_checked)
      INDEX_W'(written_q - emitted_q) ==
      INDEX_W'(FIFO_PTR_W'(write_bin - read_bin)) + INDEX_W'(core_sample_valid));

  fifo_slots_hold_samples :
  assert property (@(posedge core_clk) disable iff (!samples_checked) slots_hold_samples);

  fifo_sample_in_order :
  assert property (@(posedge core_clk) disable iff (!samples_checked)
      core_sample_valid |-> core_sample == written_model[emitted_q]);

endmodule

bind ppy_ingress_fifo ppy_ingress_fifo_checker u_fifo_checker (
    .fe_clk           (fe_clk),
    .core_clk         (core_clk),
    .fe_rst_n         (fe_rst_n),
    .fe_valid         (fe_valid),
    .pending_gap      (pending_gap),
    .write_rst_n      (write_rst_n),
    .read_rst_n       (read_rst_n),
    .write_en         (write_en),
    .full             (full),
    .read_en          (read_en),
    .empty            (empty),
    .write_bin        (write_bin),
    .write_gray       (write_gray),
    .read_bin         (read_bin),
    .read_gray        (read_gray),
    .read_gray_fe     (read_gray_fe),
    .write_gray_core  (write_gray_core),
    .fe_i             (fe_i),
    .fe_q             (fe_q),
    .core_sample_valid(core_sample_valid),
    .core_sample      (core_sample),
    .storage          (storage)
);

/* verilator lint_on SYNCASYNCNET */
