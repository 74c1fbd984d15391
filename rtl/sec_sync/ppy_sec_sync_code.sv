// Secondary code bit stream for the sync engine
//
// Streams the bits of one secondary code as an endless circle, one bit per
// take, starting at bit 0 when start pulses. Words are fetched from the code
// memory in order into a ring of four, so a short last word never starves the
// stream. Responses to requests made before a start or stop are dropped.
module ppy_sec_sync_code
  import ppy_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    input logic                  start,
    input logic                  stop,
    input logic [SEC_SLOT_W-1:0] start_slot,
    input logic [ SEC_LEN_W-1:0] start_len,

    output logic bit_valid,
    output logic bit_value,
    input  logic bit_take,

    output logic                        sync_code_read_valid,
    input  logic                        code_sync_read_ready,
    output logic [SECONDARY_ADDR_W-1:0] sync_code_read_addr,
    input  logic                        code_sync_read_data_valid,
    input  logic [          WORD_W-1:0] code_sync_read_data
);

  localparam int RING_DEPTH = 4;
  localparam int WORD_INDEX_W = SEC_LEN_W - 6;
  localparam int COUNT_W = 3;

  logic                        active_q;
  logic [      SEC_SLOT_W-1:0] slot_q;
  logic [    WORD_INDEX_W-1:0] last_word_q;
  logic [                 5:0] last_bit_q;
  logic [    WORD_INDEX_W-1:0] fetch_word_q;
  logic [    WORD_INDEX_W-1:0] read_word_q;
  logic [                 5:0] read_bit_q;

  logic                        request_valid_q;
  logic                        request_stale_q;
  logic [SECONDARY_ADDR_W-1:0] request_addr_q;
  logic [         COUNT_W-1:0] outstanding_q;
  logic [         COUNT_W-1:0] stale_q;

  logic [          WORD_W-1:0] ring_q           [RING_DEPTH];
  logic [                 1:0] ring_write_q;
  logic [                 1:0] ring_read_q;
  logic [         COUNT_W-1:0] ring_count_q;

  logic                        flush;
  logic                        accept;
  logic                        response_live;
  logic                        pop;
  logic                        word_end;
  logic                        issue;
  logic [         COUNT_W-1:0] live_outstanding;
  logic [           COUNT_W:0] credits_used;
  logic [         COUNT_W-1:0] outstanding_next;
  logic [       SEC_LEN_W-1:0] last_index;

  assign flush = start || stop;
  assign accept = request_valid_q && code_sync_read_ready;
  assign response_live = code_sync_read_data_valid && (stale_q == '0);
  assign last_index = start_len - SEC_LEN_W'(1);

  assign sync_code_read_valid = request_valid_q;
  assign sync_code_read_addr = request_addr_q;

  // Consumer side
  assign bit_valid = active_q && (ring_count_q != '0);
  assign bit_value = ring_q[ring_read_q][read_bit_q];
  assign word_end = (read_bit_q == 6'd63) || ((read_word_q == last_word_q) && (read_bit_q == last_bit_q));
  assign pop = bit_valid && bit_take && word_end;

  // Fetch credits count stored words, live requests in flight and a live
  // request still waiting for ready. New requests wait until every stale
  // response has returned, which bounds the counters at four.
  assign live_outstanding = outstanding_q - stale_q;
  assign credits_used = {1'b0, ring_count_q} + {1'b0, live_outstanding}
      + {{COUNT_W{1'b0}}, request_valid_q && !request_stale_q};
  assign issue = active_q && !flush && (!request_valid_q || accept)
      && (stale_q == '0) && !request_stale_q
      && (credits_used < (COUNT_W + 1)'(RING_DEPTH));

  assign outstanding_next = outstanding_q + COUNT_W'(accept) - COUNT_W'(code_sync_read_data_valid);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      active_q        <= 1'b0;
      slot_q          <= '0;
      last_word_q     <= '0;
      last_bit_q      <= '0;
      fetch_word_q    <= '0;
      read_word_q     <= '0;
      read_bit_q      <= '0;
      request_valid_q <= 1'b0;
      request_stale_q <= 1'b0;
      request_addr_q  <= '0;
      outstanding_q   <= '0;
      stale_q         <= '0;
      ring_write_q    <= '0;
      ring_read_q     <= '0;
      ring_count_q    <= '0;
    end else begin
      outstanding_q <= outstanding_next;

      // Request register
      if (issue) begin
        request_valid_q <= 1'b1;
        request_stale_q <= 1'b0;
        request_addr_q  <= {slot_q, 1'b0} + SECONDARY_ADDR_W'(fetch_word_q);
        fetch_word_q    <= (fetch_word_q == last_word_q) ? '0 : fetch_word_q + WORD_INDEX_W'(1);
      end else if (accept) begin
        request_valid_q <= 1'b0;
        request_stale_q <= 1'b0;
      end

      // Stale accounting
      if (flush) begin
        stale_q <= outstanding_next;
        if (request_valid_q && !accept) request_stale_q <= 1'b1;
      end else begin
        stale_q <= stale_q - COUNT_W'(code_sync_read_data_valid && (stale_q != '0))
            + COUNT_W'(accept && request_stale_q);
      end

      // Ring
      if (flush) begin
        ring_write_q <= '0;
        ring_read_q  <= '0;
        ring_count_q <= '0;
      end else begin
        if (response_live) ring_write_q <= ring_write_q + 2'd1;
        if (pop) ring_read_q <= ring_read_q + 2'd1;
        ring_count_q <= ring_count_q + COUNT_W'(response_live) - COUNT_W'(pop);
      end

      // Bit position
      if (flush) begin
        read_word_q <= '0;
        read_bit_q  <= '0;
      end else if (bit_valid && bit_take) begin
        if (pop) begin
          read_bit_q  <= '0;
          read_word_q <= (read_word_q == last_word_q) ? '0 : read_word_q + WORD_INDEX_W'(1);
        end else begin
          read_bit_q <= read_bit_q + 6'd1;
        end
      end

      // Job
      if (start) begin
        active_q     <= 1'b1;
        slot_q       <= start_slot;
        last_word_q  <= last_index[SEC_LEN_W-1:6];
        last_bit_q   <= last_index[5:0];
        fetch_word_q <= '0;
      end else if (stop) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk) begin
    if (response_live && !flush) ring_q[ring_write_q] <= code_sync_read_data;
  end

endmodule
