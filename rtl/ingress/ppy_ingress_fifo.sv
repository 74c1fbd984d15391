// Sample FIFO from fe_clk to core_clk
//
// A small flop FIFO with Gray pointers crossing through ppy_sync_cell. The
// front end never waits. A sample that finds the FIFO full or the core in
// reset is dropped, and we mark the next written sample with the gap bit.
// Each side clears its own pointer as soon as either reset is asserted, so a
// reset of one domain cannot leave stale entries behind for the other.
module ppy_ingress_fifo
  import ppy_pkg::*;
  import ppy_ingress_pkg::*;
(
    input  logic                           fe_clk,
    input  logic                           fe_rst_n,
    input  logic                           fe_valid,
    input  logic       [SAMPLE_CODE_W-1:0] fe_i,
    input  logic       [SAMPLE_CODE_W-1:0] fe_q,
    input  logic                           core_clk,
    input  logic                           core_rst_n,
    output logic                           core_sample_valid,
    output fe_sample_t                     core_sample,
    output logic                           core_fe_reset
);

  fe_sample_t storage[FIFO_DEPTH];

  // Reset crossings
  logic core_rst_fe_n;
  logic fe_rst_core_n;
  logic write_rst_n;
  logic read_rst_n;

  ppy_reset_sync u_core_reset_fe (
      .clk      (fe_clk),
      .rst_n_in (core_rst_n),
      .rst_n_out(core_rst_fe_n)
  );

  ppy_reset_sync u_fe_reset_core (
      .clk      (core_clk),
      .rst_n_in (fe_rst_n),
      .rst_n_out(fe_rst_core_n)
  );

  assign write_rst_n = fe_rst_n && core_rst_fe_n;
  assign read_rst_n  = core_rst_n && fe_rst_core_n;

  // Pointers
  logic [FIFO_PTR_W-1:0] read_bin;
  logic [FIFO_PTR_W-1:0] read_gray;
  logic [FIFO_PTR_W-1:0] write_gray_core;

  // Write side
  logic                  core_held_fe;
  logic [FIFO_PTR_W-1:0] write_bin;
  logic [FIFO_PTR_W-1:0] write_gray;
  logic [FIFO_PTR_W-1:0] read_gray_fe;
  logic [FIFO_PTR_W-1:0] write_bin_next;
  logic                  full;
  logic                  write_en;
  logic                  pending_gap;

  // We resynchronize the core reset into the fe_rst_n domain for the drop
  // decision. Samples in the two clocks before it arrives are lost without a
  // mark, which does no harm because they come before the core's sample time 0.
  ppy_sync_cell #(
      .WIDTH(1)
  ) u_core_held_sync (
      .clk  (fe_clk),
      .rst_n(fe_rst_n),
      .d    (!core_rst_fe_n),
      .q    (core_held_fe)
  );

  ppy_sync_cell #(
      .WIDTH(FIFO_PTR_W)
  ) u_read_gray_sync (
      .clk  (fe_clk),
      .rst_n(write_rst_n),
      .d    (read_gray),
      .q    (read_gray_fe)
  );

  assign full = write_gray == {~read_gray_fe[FIFO_PTR_W-1-:2], read_gray_fe[FIFO_PTR_W-3:0]};
  assign write_en = fe_valid && !full && !core_held_fe;
  assign write_bin_next = write_bin + 1'b1;

  always_ff @(posedge fe_clk or negedge write_rst_n) begin
    if (!write_rst_n) begin
      write_bin  <= '0;
      write_gray <= '0;
    end else if (write_en) begin
      write_bin  <= write_bin_next;
      write_gray <= write_bin_next ^ (write_bin_next >> 1);
    end
  end

  always_ff @(posedge fe_clk or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      pending_gap <= 1'b0;
    end else if (fe_valid) begin
      pending_gap <= !write_en;
    end
  end

  always_ff @(posedge fe_clk) begin
    if (write_en) begin
      storage[write_bin[FIFO_ADDR_W-1:0]] <= '{gap: pending_gap, q: fe_q, i: fe_i};
    end
  end

  // Read side
  logic [FIFO_PTR_W-1:0] read_bin_next;
  logic                  empty;
  logic                  read_en;


  ppy_sync_cell #(
      .WIDTH(FIFO_PTR_W)
  ) u_write_gray_sync (
      .clk  (core_clk),
      .rst_n(read_rst_n),
      .d    (write_gray),
      .q    (write_gray_core)
  );

  // Held high from the front-end reset until two clocks after its release,
  // which keeps the core from reading while the block logic flushes
  ppy_sync_cell #(
      .WIDTH(1)
  ) u_fe_reset_sync (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (!fe_rst_core_n),
      .q    (core_fe_reset)
  );

  assign empty = read_gray == write_gray_core;
  assign read_en = !empty && !core_fe_reset;
  assign read_bin_next = read_bin + 1'b1;

  always_ff @(posedge core_clk or negedge read_rst_n) begin
    if (!read_rst_n) begin
      read_bin  <= '0;
      read_gray <= '0;
    end else if (read_en) begin
      read_bin  <= read_bin_next;
      read_gray <= read_bin_next ^ (read_bin_next >> 1);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_sample_valid <= 1'b0;
    end else begin
      core_sample_valid <= read_en;
    end
  end

  always_ff @(posedge core_clk) begin
    if (read_en) core_sample <= storage[read_bin[FIFO_ADDR_W-1:0]];
  end

endmodule
