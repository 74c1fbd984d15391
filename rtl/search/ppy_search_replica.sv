// Replica streams for the lane array
//
// Two stream units take turns. The running unit feeds the active replica
// register one value a clock, and the other one fills the shadow register for
// the next pass, either from a fresh start phase (a new bin) or from a copy of
// the running unit (the next group of the same bin), and then holds until the
// pass boundary swaps the roles. Each unit has up to four fold sub-streams,
// each with its current and next code word, and the first word of the code is
// held once for all of them, so the word after the last one is always there
// however few chips the last one has. A post-pass loads every sub-stream with
// its own phase and rate and hands the four values out separately.
module ppy_search_replica
  import ppy_pkg::*;
  import ppy_search_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic restart,

    // Setup shared by both units for the whole search
    input logic [CODE_SLOT_W-1:0] code_slot,
    input logic [     CHIP_W-1:0] code_len,
    input logic [            1:0] fold_log,
    input logic [CODE_FRAC_W-1:0] main_frac,
    input logic                   boc,
    input logic                   post,
    input logic                   post_boc,
    input logic                   post_refine,

    // Preload of the idle unit
    input  logic                              preload_fresh,
    input  logic                              preload_copy,
    input  logic        [         CHIP_W-1:0] preload_chip,
    input  logic        [         RATE_W-1:0] preload_rate,
    input  logic        [PHASE_SAMPLES_W-1:0] preload_count,
    input  logic        [         CHIP_W-1:0] post_chip    [NUM_STREAMS],
    input  logic        [    CODE_FRAC_W-1:0] post_frac    [NUM_STREAMS],
    input  logic        [         RATE_W-1:0] post_rate    [NUM_STREAMS],
    output logic                              shadow_shift,
    output logic signed [      REPLICA_W-1:0] shadow_value [NUM_STREAMS],
    output logic                              preload_done,

    // Running unit
    input  logic                        swap,
    input  logic                        advance,
    output logic                        running_ready,
    output logic signed [REPLICA_W-1:0] running_value[NUM_STREAMS],

    // Code table reads
    output logic                      search_code_read_valid,
    input  logic                      code_search_read_ready,
    output logic [PRIMARY_ADDR_W-1:0] search_code_read_addr,
    input  logic                      code_search_read_data_valid,
    input  logic [        WORD_W-1:0] code_search_read_data
);

  localparam int UNITS = 2;
  localparam int WORD_INDEX_W = CHIP_W - 6;
  localparam int SUB_W = $clog2(MAX_FOLD);
  localparam int UNIT_REQUESTS = 2 * MAX_FOLD;
  localparam int REQUEST_INDEX_W = $clog2(UNIT_REQUESTS);

  typedef struct packed {
    logic [CODE_FRAC_W-1:0] frac;
    logic [CODE_FRAC_W-1:0] ahead_frac;
    logic [1:0]             ahead_carry;
    logic [RATE_W-1:0]      rate;
    logic [CHIP_W-1:0]      chip;
    logic [WORD_W-1:0]      current_word;
    logic [WORD_W-1:0]      next_word;
  } sub_stream_t;

  typedef struct packed {
    logic current_ok;
    logic next_ok;
    logic current_pending;
    logic next_pending;
  } word_status_t;

  typedef struct packed {sub_stream_t [MAX_FOLD-1:0] sub;} unit_t;

  // A code word request: the first word of the code, or the current or next
  // word of one sub-stream
  typedef struct packed {
    logic             head;
    logic             unit;
    logic [SUB_W-1:0] sub;
    logic             next;
  } pick_t;

  unit_t units_q[UNITS];
  word_status_t status_q[UNITS][MAX_FOLD];
  logic running_q;
  logic [UNITS-1:0] live_q;
  logic preload_active_q;
  logic preload_full_q;
  logic [PHASE_SAMPLES_W-1:0] preload_left_q;
  logic preload_done_q;

  logic [WORD_W-1:0] head_word_q;
  logic head_ok_q;
  logic head_pending_q;
  logic head_live_q;

  logic [CHIP_W-1:0] fold_chips;
  logic [CHIP_W-1:0] main_start_chip_q[MAX_FOLD];
  logic [WORD_INDEX_W-1:0] last_word_index_q;
  logic [MAX_FOLD-1:0] sub_used;

  logic [UNITS-1:0] unit_step;
  logic [UNITS-1:0] settle_q;
  logic [UNITS-1:0] unit_primed;
  logic signed [REPLICA_W-1:0] unit_value[UNITS][NUM_STREAMS];
  logic [UNIT_REQUESTS-1:0] unit_request[UNITS];
  logic boc_now;

  logic head_request;
  logic request_any;
  pick_t request_pick;
  logic [WORD_INDEX_W-1:0] request_index;
  logic load;
  logic issue;
  logic granted;
  logic issue_valid_q;
  logic issue_stale_q;
  pick_t issue_pick_q;
  logic [PRIMARY_ADDR_W-1:0] issue_addr_q;
  logic issue_load;
  pick_t return_pick_q;
  logic return_stale_q;
  logic [UNITS-1:0] unit_load;
  logic fill_head;

  assign fold_chips = code_len >> fold_log;

  for (genvar m = 0; m < MAX_FOLD; m++) begin : g_used
    assign sub_used[m] = (post && post_refine) || m < (1 << fold_log);
  end

  assign boc_now = post ? post_boc : boc;

  function automatic logic [WORD_INDEX_W-1:0] word_of(logic [CHIP_W-1:0] chip);
    return WORD_INDEX_W'(chip >> 6);
  endfunction

  // Lowest set request, the current word of sub-stream 0 first
  function automatic logic [REQUEST_INDEX_W-1:0] lowest(logic [UNIT_REQUESTS-1:0] requests);
    logic [REQUEST_INDEX_W-1:0] first;
    first = '0;
    for (int index = UNIT_REQUESTS - 1; index >= 0; index--) begin
      if (requests[index]) first = REQUEST_INDEX_W'(index);
    end
    return first;
  endfunction

  function automatic logic [CHIP_W-1:0] wrap_chip(logic [CHIP_W:0] chip, logic [CHIP_W-1:0] len);
    return (chip >= {1'b0, len}) ? CHIP_W'(chip - {1'b0, len}) : CHIP_W'(chip);
  endfunction

  // Main-pass start chips of the sub-streams and the last word of the code,
  // fixed for the whole search. Each start is the one before plus len / L, so
  // one wrap is enough, and they settle three clocks after the job changes,
  // long before its first preload.
  always_ff @(posedge clk) begin
    last_word_index_q <= WORD_INDEX_W'((code_len - 1'b1) >> 6);
    main_start_chip_q[0] <= preload_chip;
    for (int m = 1; m < MAX_FOLD; m++) begin
      main_start_chip_q[m] <=
          wrap_chip({1'b0, main_start_chip_q[m-1]} + {1'b0, fold_chips}, code_len);
    end
  end

  // Replica values, the fold sum on stream 0 or one value per post stream.
  // A unit is primed when every used sub-stream has its current word and,
  // within two chips of the end of that word or anywhere in the last word of
  // the code, the word after it. A step moves at most two chips, so a primed
  // unit always steps into a word it holds.
  for (genvar u = 0; u < UNITS; u++) begin : g_value
    always_comb begin
      logic signed [REPLICA_W-1:0] sum;
      logic signed [REPLICA_W-1:0] chip_value;
      logic in_last_word;
      logic near_end;
      logic next_ready;
      logic primed;
      sum = '0;
      primed = 1'b1;
      for (int m = 0; m < MAX_FOLD; m++) begin
        chip_value = units_q[u].sub[m].current_word[units_q[u].sub[m].chip[5:0]] ?
            -REPLICA_W'(1) : REPLICA_W'(1);
        if (boc_now && units_q[u].sub[m].frac[CODE_FRAC_W-1]) chip_value = -chip_value;
        in_last_word = word_of(units_q[u].sub[m].chip) == last_word_index_q;
        near_end = &units_q[u].sub[m].chip[5:1];
        next_ready = in_last_word ? head_ok_q : status_q[u][m].next_ok;
        if (sub_used[m]) begin
          sum = sum + chip_value;
          primed = primed && status_q[u][m].current_ok &&
              (!(in_last_word || near_end) || next_ready);
        end
        unit_value[u][m] = chip_value;
      end
      if (!post) unit_value[u][0] = sum;
      unit_primed[u] = primed;
    end
  end

  assign running_value = unit_value[running_q];
  assign running_ready = unit_primed[running_q];
  assign shadow_value = unit_value[!running_q];
  assign shadow_shift = preload_active_q && unit_primed[!running_q];
  assign preload_done = preload_done_q;

  assign unit_step = running_q ? {advance, shadow_shift} : {shadow_shift, advance};

  // Preload count and roles. Once the count is shifted in, the preload is
  // done only when the unit is primed, so a pass never starts on a stream
  // that may still have to wait for a word.
  assign load = preload_fresh || preload_copy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      preload_active_q <= 1'b0;
      preload_full_q <= 1'b0;
      preload_left_q <= '0;
      preload_done_q <= 1'b0;
    end else if (flush) begin
      preload_active_q <= 1'b0;
      preload_full_q   <= 1'b0;
      preload_done_q   <= 1'b0;
    end else begin
      if (swap) running_q <= !running_q;
      if (load) begin
        preload_active_q <= 1'b1;
        preload_full_q   <= 1'b0;
        preload_left_q   <= preload_count;
        preload_done_q   <= 1'b0;
      end else if (shadow_shift) begin
        preload_left_q <= preload_left_q - 1'b1;
        if (preload_left_q == 1) begin
          preload_active_q <= 1'b0;
          preload_full_q   <= 1'b1;
        end
      end else if (preload_full_q && unit_primed[!running_q]) begin
        preload_full_q <= 1'b0;
        preload_done_q <= 1'b1;
      end else if (swap) begin
        preload_done_q <= 1'b0;
      end
    end
  end

  // A unit asks for words from its load until it is swapped out, and the
  // first word of the code is fetched once for each search
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      head_live_q <= 1'b0;
    end else if (flush) begin
      live_q <= '0;
      head_live_q <= 1'b0;
    end else if (restart) begin
      live_q <= '0;
      head_live_q <= 1'b1;
    end else begin
      for (int u = 0; u < UNITS; u++) begin
        if (load && u != 32'(running_q)) live_q[u] <= 1'b1;
        else if (swap && u == 32'(running_q)) live_q[u] <= 1'b0;
      end
    end
  end

  // Word requests: the running unit first, then the first word of the code,
  // then the shadow unit
  assign head_request = head_live_q && !head_ok_q && !head_pending_q;

  always_comb begin
    logic [  UNIT_REQUESTS-1:0] running_requests;
    logic [  UNIT_REQUESTS-1:0] shadow_requests;
    logic [REQUEST_INDEX_W-1:0] first;
    running_requests = unit_request[running_q];
    shadow_requests = unit_request[!running_q];
    first = lowest((running_requests != '0) ? running_requests : shadow_requests);
    request_any = 1'b1;
    request_pick = '0;
    if (running_requests != '0) begin
      request_pick = '{head: 1'b0, unit: running_q, sub: first[1+:SUB_W], next: first[0]};
    end else if (head_request) begin
      request_pick.head = 1'b1;
    end else if (shadow_requests != '0) begin
      request_pick = '{head: 1'b0, unit: !running_q, sub: first[1+:SUB_W], next: first[0]};
    end else begin
      request_any = 1'b0;
    end
  end

  // The request leaves through a register, so the code memory's address path
  // starts at a flop. A request that waits there while its unit is loaded or
  // flushed, or while a new search starts, still goes out, because valid is
  // never withdrawn, but its word is dropped on return. No request is taken
  // in a load clock, so a word picked before the load cannot land in the
  // freshly loaded unit.
  assign unit_load = {UNITS{flush}} | ({UNITS{load}} & {!running_q, running_q});
  assign issue_load = issue_pick_q.head ? (flush || restart) : unit_load[issue_pick_q.unit];
  assign issue = request_any && !flush && !restart && !load &&
      (!issue_valid_q || code_search_read_ready);
  assign granted = issue_valid_q && code_search_read_ready;
  assign search_code_read_valid = issue_valid_q;
  assign search_code_read_addr = issue_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q  <= 1'b0;
      issue_stale_q  <= 1'b0;
      issue_pick_q   <= '0;
      return_pick_q  <= '0;
      return_stale_q <= 1'b0;
    end else begin
      if (issue) begin
        issue_valid_q <= 1'b1;
        issue_stale_q <= 1'b0;
        issue_pick_q  <= request_pick;
      end else if (granted) begin
        issue_valid_q <= 1'b0;
      end else if (issue_load) begin
        issue_stale_q <= 1'b1;
      end
      if (granted) begin
        return_pick_q  <= issue_pick_q;
        return_stale_q <= issue_stale_q || issue_load;
      end
    end
  end

  // Word of the picked request. The next word of a sub-stream is never asked
  // for in the last word of the code, so it needs no wrap.
  assign request_index = word_of(units_q[request_pick.unit].sub[request_pick.sub].chip);

  always_ff @(posedge clk) begin
    if (issue) begin
      issue_addr_q <= {code_slot, 5'b0} +
          PRIMARY_ADDR_W'(request_pick.head ? '0 : request_index) +
          PRIMARY_ADDR_W'(!request_pick.head && request_pick.next);
    end
  end

  // First word of the code
  assign fill_head = code_search_read_data_valid && !return_stale_q && return_pick_q.head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ok_q <= 1'b0;
      head_pending_q <= 1'b0;
    end else if (flush || restart) begin
      head_ok_q <= 1'b0;
      head_pending_q <= 1'b0;
    end else begin
      if (issue && request_pick.head) head_pending_q <= 1'b1;
      if (fill_head) begin
        head_ok_q <= 1'b1;
        head_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_head) head_word_q <= code_search_read_data;
  end

  // Unit state
  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    logic load_fresh;
    logic load_copy;
    assign load_fresh = preload_fresh && (u != 32'(running_q));
    assign load_copy  = preload_copy && (u != 32'(running_q));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) settle_q[u] <= 1'b0;
      else settle_q[u] <= load_fresh;
    end

    for (genvar m = 0; m < MAX_FOLD; m++) begin : g_sub
      logic [CHIP_W-1:0] start_chip;
      logic [CHIP_W-1:0] stepped_chip;
      logic [WORD_INDEX_W-1:0] index;
      logic [WORD_INDEX_W-1:0] stepped_index;
      logic [CODE_FRAC_W-1:0] start_frac;
      logic [CODE_FRAC_W+1:0] next_ahead;
      logic move;
      logic to_head;
      logic picked;
      logic returned;
      logic fill_current;
      logic fill_next;

      assign start_chip = post ? post_chip[m] : main_start_chip_q[m];
      assign index = word_of(units_q[u].sub[m].chip);

      assign unit_request[u][2*m] = live_q[u] && sub_used[m] && !status_q[u][m].current_ok &&
          !status_q[u][m].current_pending;
      assign unit_request[u][2*m+1] = live_q[u] && sub_used[m] && index != last_word_index_q &&
          !status_q[u][m].next_ok && !status_q[u][m].next_pending;

      // The fraction one step ahead and its carry are kept in registers, so
      // the chip step does not wait for the fraction add. A fresh load puts
      // the start fraction there, and the clock after it adds the rate with
      // the unit's own adder. No step can fall in that clock, because the
      // load clears the word status and a step needs the current word.
      assign start_frac = post ? post_frac[m] : main_frac;
      assign next_ahead = {2'b0, units_q[u].sub[m].ahead_frac} +
          (CODE_FRAC_W + 2)'(units_q[u].sub[m].rate);
      assign stepped_chip = step_chip(
          units_q[u].sub[m].chip, units_q[u].sub[m].ahead_carry, code_len
      );
      assign stepped_index = word_of(stepped_chip);

      // A step leaves a word only for the word after it or, past the end of
      // the code, for word 0. A two-chip step from the last chip of the word
      // before a one-chip last word goes straight to word 0.
      assign move = unit_step[u] && (stepped_index != index);
      assign to_head = stepped_index == '0;

      assign picked = issue && !request_pick.head && request_pick.unit == 1'(u) &&
          request_pick.sub == SUB_W'(m);
      assign returned = code_search_read_data_valid && !return_stale_q && !return_pick_q.head &&
          return_pick_q.unit == 1'(u) && return_pick_q.sub == SUB_W'(m);
      assign fill_current = returned && !return_pick_q.next;
      assign fill_next = returned && return_pick_q.next;

      always_ff @(posedge clk) begin
        if (load_fresh) begin
          units_q[u].sub[m].frac <= start_frac;
          units_q[u].sub[m].ahead_frac <= start_frac;
          units_q[u].sub[m].rate <= post ? post_rate[m] : preload_rate;
        end else if (load_copy) begin
          units_q[u].sub[m].frac <= units_q[1-u].sub[m].frac;
          units_q[u].sub[m].ahead_frac <= units_q[1-u].sub[m].ahead_frac;
          units_q[u].sub[m].ahead_carry <= units_q[1-u].sub[m].ahead_carry;
          units_q[u].sub[m].rate <= units_q[1-u].sub[m].rate;
        end else if (settle_q[u]) begin
          units_q[u].sub[m].ahead_frac  <= next_ahead[CODE_FRAC_W-1:0];
          units_q[u].sub[m].ahead_carry <= next_ahead[CODE_FRAC_W+:2];
        end else if (unit_step[u]) begin
          units_q[u].sub[m].frac <= units_q[u].sub[m].ahead_frac;
          units_q[u].sub[m].ahead_frac <= next_ahead[CODE_FRAC_W-1:0];
          units_q[u].sub[m].ahead_carry <= next_ahead[CODE_FRAC_W+:2];
        end

        if (load_copy) units_q[u].sub[m].current_word <= units_q[1-u].sub[m].current_word;
        else if (fill_current) units_q[u].sub[m].current_word <= code_search_read_data;
        else if (move) begin
          units_q[u].sub[m].current_word <= to_head ? head_word_q : units_q[u].sub[m].next_word;
        end

        if (load_copy) units_q[u].sub[m].next_word <= units_q[1-u].sub[m].next_word;
        else if (fill_next) units_q[u].sub[m].next_word <= code_search_read_data;

        if (load_fresh) begin
          units_q[u].sub[m].chip <= start_chip;
        end else if (load_copy) begin
          units_q[u].sub[m].chip <= units_q[1-u].sub[m].chip;
        end else if (unit_step[u]) begin
          units_q[u].sub[m].chip <= stepped_chip;
        end
      end

      // Word status is control state and is reset
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          status_q[u][m].current_ok <= 1'b0;
          status_q[u][m].next_ok <= 1'b0;
          status_q[u][m].current_pending <= 1'b0;
          status_q[u][m].next_pending <= 1'b0;
        end else if (flush || load_fresh) begin
          status_q[u][m].current_ok <= 1'b0;
          status_q[u][m].next_ok <= 1'b0;
          status_q[u][m].current_pending <= 1'b0;
          status_q[u][m].next_pending <= 1'b0;
        end else if (load_copy) begin
          status_q[u][m].current_ok <= status_q[1-u][m].current_ok;
          status_q[u][m].next_ok <= status_q[1-u][m].next_ok;
          status_q[u][m].current_pending <= 1'b0;
          status_q[u][m].next_pending <= 1'b0;
        end else begin
          if (picked && !request_pick.next) status_q[u][m].current_pending <= 1'b1;
          if (picked && request_pick.next) status_q[u][m].next_pending <= 1'b1;
          if (fill_current) begin
            status_q[u][m].current_ok <= 1'b1;
            status_q[u][m].current_pending <= 1'b0;
          end
          if (fill_next) begin
            status_q[u][m].next_ok <= 1'b1;
            status_q[u][m].next_pending <= 1'b0;
          end
          if (move) begin
            status_q[u][m].current_ok <= to_head ? head_ok_q : status_q[u][m].next_ok;
            status_q[u][m].next_ok <= 1'b0;
          end
        end
      end
    end
  end

endmodule
