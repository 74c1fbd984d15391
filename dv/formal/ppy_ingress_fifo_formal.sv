// Formal harness of the ingress sample FIFO, both clocks free
//
// fe_clk and core_clk are free inputs, so every ratio and phase of the two
// clocks is covered. Both resets start asserted. The unbounded proof covers
// the pointers across the crossing with either reset free to assert again at
// any time: a sample is never written over before it is read, and never read
// before it is written. The sample proof releases each reset once, follows
// one stored sample, picked at a free time, and checks that the output with
// its index carries its data and the gap bit that the samples dropped before
// it call for. The progress proof leaves both resets free and bounds the
// wait of the oldest stored sample in core clocks.
module ppy_ingress_fifo_formal
  import ppy_pkg::*;
  import ppy_ingress_pkg::*;
#(
    parameter bit CHECK_DATA = 1'b0,
    parameter bit CHECK_PROGRESS = 1'b0
) (
    input logic                     fe_clk,
    input logic                     fe_rst_n,
    input logic                     fe_valid,
    input logic [SAMPLE_CODE_W-1:0] fe_i,
    input logic [SAMPLE_CODE_W-1:0] fe_q,
    input logic                     core_clk,
    input logic                     core_rst_n,
    input logic                     pick
);

  localparam int INDEX_W = FIFO_PTR_W + 2;

  function automatic logic [FIFO_PTR_W-1:0] gray_to_bin(logic [FIFO_PTR_W-1:0] gray);
    logic [FIFO_PTR_W-1:0] bin;
    bin[FIFO_PTR_W-1] = gray[FIFO_PTR_W-1];
    for (int bit_index = FIFO_PTR_W - 2; bit_index >= 0; bit_index--) begin
      bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    end
    return bin;
  endfunction

  function automatic logic [31:0] distance(logic [FIFO_PTR_W-1:0] ahead,
                                           logic [FIFO_PTR_W-1:0] behind);
    return 32'(FIFO_PTR_W'(ahead - behind));
  endfunction

  logic       core_sample_valid;
  fe_sample_t core_sample;
  logic       core_fe_reset;

  ppy_ingress_fifo u_fifo (
      .fe_clk           (fe_clk),
      .fe_rst_n         (fe_rst_n),
      .fe_valid         (fe_valid),
      .fe_i             (fe_i),
      .fe_q             (fe_q),
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_n),
      .core_sample_valid(core_sample_valid),
      .core_sample      (core_sample),
      .core_fe_reset    (core_fe_reset)
  );

  // Each reset is asserted first, and released once for the bounded check
  logic fe_released_q = 1'b0;
  logic core_released_q = 1'b0;

  always_ff @(posedge fe_rst_n) fe_released_q <= 1'b1;
  always_ff @(posedge core_rst_n) core_released_q <= 1'b1;

  // A sample offered while the write side is held in reset is lost without a
  // gap mark, before the core's sample time 0, so the front end is kept quiet
  // there.
  always_comb begin
    assume (fe_released_q || !fe_rst_n);
    assume (!CHECK_DATA || !fe_released_q || fe_rst_n);
    assume (core_released_q || !core_rst_n);
    assume (!CHECK_DATA || !core_released_q || core_rst_n);
    assume (!fe_valid || u_fifo.write_rst_n);
  end

  // Write side reference
  logic                     stored;
  logic       [INDEX_W-1:0] written_q;
  logic                     gap_pending_q;
  logic                     tracked_q;
  logic       [INDEX_W-1:0] tracked_index_q;
  fe_sample_t               tracked_sample_q;

  assign stored = u_fifo.write_en && u_fifo.write_rst_n;

  always_ff @(posedge fe_clk or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      written_q <= '0;
      gap_pending_q <= 1'b0;
      tracked_q <= 1'b0;
      tracked_index_q <= '0;
      tracked_sample_q <= '0;
    end else begin
      if (stored) written_q <= written_q + 1'b1;
      if (fe_valid) gap_pending_q <= !stored;
      if (stored && pick && !tracked_q) begin
        tracked_q <= 1'b1;
        tracked_index_q <= written_q;
        tracked_sample_q <= '{gap: gap_pending_q, q: fe_q, i: fe_i};
      end
    end
  end

  // Read side reference
  logic [INDEX_W-1:0] emitted_q;
  logic [INDEX_W-1:0] in_flight;
  logic               tracked_now;

  // The followed sample is checked once, because the index count wraps and
  // would meet the followed index again 64 samples later.
  logic               tracked_gone_q;

  assign in_flight = written_q - emitted_q;
  assign tracked_now = core_sample_valid && tracked_q && !tracked_gone_q
      && emitted_q == tracked_index_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      emitted_q <= '0;
      tracked_gone_q <= 1'b0;
    end else begin
      if (core_sample_valid) emitted_q <= emitted_q + 1'b1;
      if (tracked_now) tracked_gone_q <= 1'b1;
    end
  end

  // Pointers as seen in each domain, oldest last
  logic [FIFO_PTR_W-1:0] write_bin;
  logic [FIFO_PTR_W-1:0] read_bin;
  logic [FIFO_PTR_W-1:0] write_seen_1;
  logic [FIFO_PTR_W-1:0] write_seen_2;
  logic [FIFO_PTR_W-1:0] read_seen_1;
  logic [FIFO_PTR_W-1:0] read_seen_2;

  assign write_bin = u_fifo.write_bin;
  assign read_bin = u_fifo.read_bin;
  assign write_seen_1 = gray_to_bin(u_fifo.u_write_gray_sync.stage[0]);
  assign write_seen_2 = gray_to_bin(u_fifo.u_write_gray_sync.stage[1]);
  assign read_seen_1 = gray_to_bin(u_fifo.u_read_gray_sync.stage[0]);
  assign read_seen_2 = gray_to_bin(u_fifo.u_read_gray_sync.stage[1]);

  // No overflow and no underflow
  ingress_fifo_write_to_free_slot :
  assert property (@(posedge fe_clk) !stored || distance(write_bin, read_bin) < FIFO_DEPTH);

  ingress_fifo_read_of_written_slot :
  assert property (@(posedge core_clk) !u_fifo.read_en || distance(write_bin, read_bin) != '0);

  // Gap mark as written
  ingress_fifo_gap_written :
  assert property (@(posedge fe_clk) !stored || u_fifo.pending_gap == gap_pending_q);

  // Induction strengthening across the crossing
  always_comb begin
    assert (u_fifo.write_gray == (write_bin ^ (write_bin >> 1)));
    assert (u_fifo.read_gray == (read_bin ^ (read_bin >> 1)));
    assert (distance(
        write_bin, write_seen_1
    ) + distance(
        write_seen_1, write_seen_2
    ) + distance(
        write_seen_2, read_bin
    ) <= FIFO_DEPTH);
    assert (distance(
        write_bin, read_bin
    ) + distance(
        read_bin, read_seen_1
    ) + distance(
        read_seen_1, read_seen_2
    ) <= FIFO_DEPTH);
    assert (u_fifo.u_core_reset_fe.stage != 2'b10);
    assert (u_fifo.u_fe_reset_core.stage != 2'b10);
    assert (u_fifo.write_rst_n || (write_bin == '0 && read_bin == '0 &&
            u_fifo.u_write_gray_sync.stage == '0 && u_fifo.u_read_gray_sync.stage == '0));
    assert (u_fifo.read_rst_n || (read_bin == '0 && u_fifo.u_write_gray_sync.stage == '0));
    assert (u_fifo.pending_gap == gap_pending_q);
  end

  // Order, contents and gap marking
  ingress_fifo_tracked_sample :
  assert property (@(posedge core_clk) !(CHECK_DATA && tracked_now) ||
      core_sample == tracked_sample_q);

  ingress_fifo_nothing_extra :
  assert property (@(posedge core_clk) !(CHECK_DATA && core_sample_valid) || in_flight != '0);

  // Progress. The oldest stored sample waits at most PROGRESS_CLOCKS core
  // clocks, through the pointer crossing and the read side's reset release.
  // A write-side reset discards the stored samples and restarts the count.
  localparam int PROGRESS_CLOCKS = 4;

  logic [3:0] waiting_q;

  always_ff @(posedge core_clk or negedge u_fifo.write_rst_n) begin
    if (!u_fifo.write_rst_n) waiting_q <= '0;
    else if (u_fifo.write_bin == u_fifo.read_bin || u_fifo.read_en) waiting_q <= '0;
    else if (waiting_q != '1) waiting_q <= waiting_q + 1'b1;
  end

  ingress_fifo_progress :
  assert property (@(posedge core_clk) !CHECK_PROGRESS || !u_fifo.write_rst_n ||
      waiting_q <= 4'(PROGRESS_CLOCKS));

  // Reachability of the checked cases
  ingress_fifo_reach_full :
  cover property (@(posedge fe_clk) stored && distance(write_bin, read_bin) == FIFO_DEPTH - 1);

  ingress_fifo_reach_tracked_gap :
  cover property (@(posedge core_clk) tracked_now && tracked_sample_q.gap);

  ingress_fifo_reach_address_wrap :
  cover property (@(posedge core_clk) tracked_now && tracked_index_q == INDEX_W'(FIFO_DEPTH));

  ingress_fifo_reach_slot_reuse :
  cover property (@(posedge fe_clk) stored && written_q == INDEX_W'(FIFO_DEPTH));

  ingress_fifo_reach_longest_wait :
  cover property (@(posedge core_clk) waiting_q == 4'(PROGRESS_CLOCKS));

  // Induction strengthening of the followed sample. The index counts match
  // the pointers, and until it leaves, the followed sample sits in its slot
  // or, in the clock it is presented, in the output register.
  fe_sample_t stored_sample[FIFO_DEPTH];
  logic [INDEX_W-1:0] tracked_ahead;
  logic tracked_inside;
  logic tracked_at_output;

  assign tracked_ahead = tracked_index_q - emitted_q;
  assign tracked_inside = tracked_q && !tracked_gone_q;
  assign tracked_at_output = core_sample_valid && tracked_ahead == '0;

  always_comb begin
    for (int slot = 0; slot < FIFO_DEPTH; slot++) stored_sample[slot] = u_fifo.storage[slot];
    if (CHECK_DATA) begin
      assert (write_bin == FIFO_PTR_W'(written_q));
      assert (read_bin == FIFO_PTR_W'(emitted_q) + FIFO_PTR_W'(core_sample_valid));
      assert (in_flight == INDEX_W'(distance(write_bin, read_bin)) + INDEX_W'(core_sample_valid));
      assert (tracked_q || !tracked_gone_q);
      if (tracked_inside) begin
        assert (tracked_ahead < in_flight);
        if (tracked_at_output) assert (core_sample == tracked_sample_q);
      end
      for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
        if (tracked_inside && !tracked_at_output && FIFO_ADDR_W'(tracked_index_q) == slot) begin
          assert (stored_sample[slot] == tracked_sample_q);
        end
      end
    end
  end

  ingress_fifo_in_flight_bounded :
  assert property (@(posedge core_clk) !CHECK_DATA || in_flight <= INDEX_W'(FIFO_DEPTH + 1));

endmodule
