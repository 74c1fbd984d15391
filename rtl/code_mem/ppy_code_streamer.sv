// Chip streamer for one code table and one streamer set
//
// A prime loads the code's base address and start position, and the streamer
// then fetches three words: the current word, the one after it and the code's
// first word. The first word stays for the whole slot, so a wrap back to
// position 0 always hits without knowing the code length. Each step moves the
// current word to the word of the step's last position and asks for the word
// after it, which has at least 15 steps to arrive because a step advances by
// at most 4 positions.
module ppy_code_streamer #(
    parameter int POSITION_W = 14,
    parameter int ADDR_W = 13,
    parameter int NUM_LOOKUPS = 8
) (
    input logic clk,
    input logic rst_n,

    // Prime and retire
    input logic                  prime_valid,
    input logic                  prime_enable,
    input logic [    ADDR_W-1:0] prime_base,
    input logic [POSITION_W-1:0] prime_position,
    input logic                  retire,

    // Group lookups
    input  logic                                   step_valid,
    input  logic [NUM_LOOKUPS-1:0]                 step_use,
    input  logic [NUM_LOOKUPS-1:0][POSITION_W-1:0] step_position,
    input  logic [ POSITION_W-1:0]                 step_end_position,
    output logic [NUM_LOOKUPS-1:0]                 step_bits,

    // Table reads
    output logic              read_request,
    output logic [ADDR_W-1:0] read_addr,
    input  logic              read_grant,
    input  logic [      63:0] read_data
);

  localparam int BIT_W = 6;
  localparam int INDEX_W = POSITION_W - BIT_W;

  typedef enum logic [1:0] {
    TARGET_CURRENT = 2'd0,
    TARGET_NEXT    = 2'd1,
    TARGET_HEAD    = 2'd2
  } target_e;

  logic                  enabled_q;
  logic    [ ADDR_W-1:0] base_q;

  logic    [       63:0] head_word_q;
  logic                  head_valid_q;
  logic    [       63:0] current_word_q;
  logic    [INDEX_W-1:0] current_index_q;
  logic                  current_valid_q;
  logic    [       63:0] next_word_q;
  logic    [INDEX_W-1:0] next_index_q;
  logic                  next_valid_q;
  logic    [INDEX_W-1:0] want_index_q;

  logic                  fetch_valid_q;
  target_e               fetch_target_q;
  logic    [INDEX_W-1:0] fetch_index_q;

  logic    [INDEX_W-1:0] prime_index;
  logic    [INDEX_W-1:0] end_index;
  logic    [INDEX_W-1:0] end_want_index;
  logic                  end_moves;
  logic                  end_to_head;

  logic                  need_current;
  logic                  need_next;
  logic                  need_head;
  target_e               request_target;
  logic    [INDEX_W-1:0] request_index;
  logic    [ ADDR_W-1:0] current_addr;
  logic    [ ADDR_W-1:0] want_addr;

  // Prime decode
  assign prime_index = INDEX_W'(prime_position >> BIT_W);

  // Word lookups
  for (genvar n = 0; n < NUM_LOOKUPS; n++) begin : g_lookup
    logic [INDEX_W-1:0] word_index;
    logic [  BIT_W-1:0] bit_index;
    logic               hit_current;
    logic               hit_head;
    logic               chip;

    assign word_index  = step_position[n][POSITION_W-1:BIT_W];
    assign bit_index   = step_position[n][BIT_W-1:0];
    assign hit_current = (word_index == current_index_q);
    assign hit_head    = (word_index == '0);

    always_comb begin
      if (hit_current) chip = current_word_q[bit_index];
      else if (hit_head) chip = head_word_q[bit_index];
      else chip = next_word_q[bit_index];
    end

    assign step_bits[n] = step_use[n] & chip;
  end

  // Window movement
  assign end_index = INDEX_W'(step_end_position >> BIT_W);
  assign end_moves = step_valid && (end_index != current_index_q);
  assign end_to_head = (end_index == '0);
  assign end_want_index = end_index + INDEX_W'(1);

  // Fetch requests
  assign need_current = enabled_q && !current_valid_q &&
      !(fetch_valid_q && fetch_target_q == TARGET_CURRENT);
  assign need_next = enabled_q &&
      !(next_valid_q && next_index_q == want_index_q) &&
      !(fetch_valid_q && fetch_target_q == TARGET_NEXT && fetch_index_q == want_index_q);
  assign need_head = enabled_q && !head_valid_q &&
      !(fetch_valid_q && fetch_target_q == TARGET_HEAD);

  always_comb begin
    if (need_current) begin
      request_target = TARGET_CURRENT;
      request_index  = current_index_q;
    end else if (need_next) begin
      request_target = TARGET_NEXT;
      request_index  = want_index_q;
    end else begin
      request_target = TARGET_HEAD;
      request_index  = '0;
    end
  end

  // Both sums are formed ahead of the request select to keep the add off the
  // compare path.
  assign current_addr = base_q + ADDR_W'(current_index_q);
  assign want_addr    = base_q + ADDR_W'(want_index_q);

  always_comb begin
    case (request_target)
      TARGET_CURRENT: read_addr = current_addr;
      TARGET_NEXT: read_addr = want_addr;
      default: read_addr = base_q;
    endcase
  end

  assign read_request = need_current || need_next || need_head;

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_q       <= 1'b0;
      base_q          <= '0;
      head_valid_q    <= 1'b0;
      current_index_q <= '0;
      current_valid_q <= 1'b0;
      next_index_q    <= '0;
      next_valid_q    <= 1'b0;
      want_index_q    <= '0;
      fetch_valid_q   <= 1'b0;
      fetch_target_q  <= TARGET_CURRENT;
      fetch_index_q   <= '0;
    end else if (prime_valid) begin
      enabled_q       <= prime_enable;
      base_q          <= prime_base;
      head_valid_q    <= 1'b0;
      current_index_q <= prime_index;
      current_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
      want_index_q    <= prime_index + INDEX_W'(1);
      fetch_valid_q   <= 1'b0;
    end else begin
      if (retire) enabled_q <= 1'b0;

      fetch_valid_q <= read_grant;
      if (read_grant) begin
        fetch_target_q <= request_target;
        fetch_index_q  <= request_index;
      end

      // Returned word
      if (fetch_valid_q) begin
        case (fetch_target_q)
          TARGET_CURRENT: current_valid_q <= 1'b1;
          TARGET_NEXT: begin
            next_index_q <= fetch_index_q;
            next_valid_q <= 1'b1;
          end
          default: head_valid_q <= 1'b1;
        endcase
      end

      if (step_valid) begin
        current_index_q <= end_index;
        want_index_q    <= end_want_index;
      end
      if (end_moves) begin
        current_valid_q <= end_to_head ? head_valid_q : next_valid_q;
      end
    end
  end

  // Word registers
  always_ff @(posedge clk) begin
    if (fetch_valid_q && !prime_valid) begin
      case (fetch_target_q)
        TARGET_CURRENT: current_word_q <= read_data;
        TARGET_NEXT: next_word_q <= read_data;
        default: head_word_q <= read_data;
      endcase
    end
    if (end_moves && !prime_valid) begin
      current_word_q <= end_to_head ? head_word_q : next_word_q;
    end
  end

endmodule
