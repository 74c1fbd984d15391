// Transaction-level model and record scoreboard of the tracking engine
package ppy_model_pkg;
  import ppy_pkg::*;

  localparam int BLOCK = SAMPLES_PER_BLOCK;
  localparam int HISTORY = MAX_SPACING;
  localparam int REPLICA_SAMPLES = BLOCK + 2 * HISTORY;
  localparam int MAX_PRINTED_ERRORS = 200;
  localparam longint unsigned GEN_MASK = 64'hFFFF;

  // Sample times seen by the testbench and by the core can differ by the
  // FIFO and pipeline latency, so every timing window is widened by this.
  localparam longint unsigned TIME_SLACK = 64;

  // Command checks against a swap of channel c in block b. Clock 0 takes the block's last
  // sample, and a commit from clock 19 + 136 c on sees the swap. The ACK is taken 2 to 23
  // clocks after the commit and carries the time of the sample taken in that clock or the
  // next one taken. The take of a sample moves against its fe_clk edge by at most two clocks
  // from one sample to the next.
  localparam int SWAP_SEEN_BASE_CLOCKS = 19;
  localparam int SLOT_CLOCKS = 136;
  localparam int ACK_DELAY_MIN_CLOCKS = 2;
  localparam int INGRESS_SPREAD_CLOCKS = 2;

  // The upper bound holds only while no OVERFLOW record waits, so it is not used for an ACK
  // near a time when the ring was full.
  localparam int ACK_DELAY_MAX_CLOCKS = 23;
  localparam real CORE_PERIOD_NS = 1.0e3 / 409.2;

  // Register addresses
  localparam int unsigned ADDR_CTRL = 'h0010;
  localparam int unsigned ADDR_IRQ_MASK = 'h0024;
  localparam int unsigned ADDR_CMD_ARG0 = 'h0030;
  localparam int unsigned ADDR_RING_BASE_LO = 'h0060;
  localparam int unsigned ADDR_RING_BASE_HI = 'h0064;
  localparam int unsigned ADDR_RING_SIZE_LOG2 = 'h0068;
  localparam int unsigned ADDR_RING_READ = 'h0070;
  localparam int unsigned ADDR_RING_WATERMARK = 'h0074;
  localparam int unsigned ADDR_RING_CTRL = 'h007C;
  localparam int unsigned ADDR_SNAP_THRESHOLD = 'h0080;
  localparam int unsigned ADDR_CODE_ADDR = 'h0090;
  localparam int unsigned ADDR_CODE_DATA_LO = 'h0094;
  localparam int unsigned ADDR_CODE_DATA_HI = 'h0098;
  localparam int unsigned ADDR_BOC_MASK_LO = 'h00A0;
  localparam int unsigned ADDR_BOC_MASK_HI = 'h00A4;
  localparam int unsigned ADDR_DESC_BASE = 'h0100;
  localparam int unsigned DESC_STRIDE = 32;

  // Limits from the command checks
  localparam longint unsigned MAX_BW_PRODUCT = 163680000;
  localparam longint unsigned PRIMARY_BITS = 524288;

  typedef struct packed {
    bit [4:0]  d1;
    bit [4:0]  d2;
    bit [7:0]  tcoh;
    bit [7:0]  pll_bw;
    bit [7:0]  fll_bw;
    bit [7:0]  dll_bw;
    bit [22:0] tcoh_samples;
  } loop_settings_t;

  // A dump that the loops turn into an update for the next block
  typedef struct packed {
    bit [47:0] epoch;
    bit [15:0] generation;
    bit [37:0] effective_block;
    loop_settings_t settings;
    bit [22:0] next_samples;
    bit [7:0] task_id;
    bit [511:0] record;
    bit [31:0] carrier_word;
    bit [31:0] code_word;
  } due_update_t;

  // Record field access, beat n is bits 64n+63:64n
  function automatic longint unsigned field(bit [511:0] rec, int lo, int width);
    bit [511:0] shifted = rec >> lo;
    if (width >= 64) return shifted[63:0];
    return shifted[63:0] & ((64'd1 << width) - 1);
  endfunction

  function automatic bit [511:0] put_field(bit [511:0] rec, int lo, int width,
                                           longint unsigned value);
    bit [511:0] mask = ((width >= 64) ? {448'd0, 64'hFFFF_FFFF_FFFF_FFFF} :
                        {448'd0, (64'd1 << width) - 1}) << lo;
    bit [511:0] data = {448'd0, value} << lo;
    return (rec & ~mask) | (data & mask);
  endfunction

  function automatic bit [511:0] make_header(int unsigned rtype, int unsigned channel,
                                             int unsigned generation, longint unsigned sample_time,
                                             int unsigned flags);
    bit [511:0] rec = '0;
    rec = put_field(rec, 0, 8, rtype);
    rec = put_field(rec, 8, 8, channel);
    rec = put_field(rec, 16, 16, generation);
    rec = put_field(rec, 64, 48, sample_time);
    rec = put_field(rec, 112, 16, flags);
    return rec;
  endfunction

  function automatic string type_name(int unsigned rtype);
    case (rtype)
      REC_ACK: return "ACK";
      REC_DUMP: return "DUMP";
      REC_UPDATE: return "UPDATE";
      REC_SWAP: return "SWAP";
      REC_LATCH: return "LATCH";
      REC_OVERFLOW: return "OVERFLOW";
      REC_ACQ: return "ACQ";
      REC_SYNC: return "SYNC";
      default: return $sformatf("type 0x%02x", rtype);
    endcase
  endfunction

  function automatic string record_name(bit [511:0] rec);
    return $sformatf(
        "%s ch %0d gen %0d seq %0d t %0d",
        type_name(
            field(rec, 0, 8)
        ),
        field(
            rec, 8, 8
        ),
        field(
            rec, 16, 16
        ),
        field(
            rec, 32, 32
        ),
        field(
            rec, 64, 48
        )
    );
  endfunction

  function automatic string status_text(int unsigned status);
    ack_status_e value = ack_status_e'(status);
    return value.name() == "" ? $sformatf("0x%02x", status) : value.name();
  endfunction

  // Generation a is not older than b (16-bit wrap)
  function automatic bit gen_not_before(longint unsigned a, longint unsigned b);
    return ((a - b) & GEN_MASK) < 64'h8000;
  endfunction

  // First block that a command pushed at t_push can affect, since a block
  // whose slot ended before the push cannot see it
  function automatic longint unsigned first_block(longint unsigned t_push);
    if (t_push <= TIME_SLACK + 2 * BLOCK) return 0;
    return (t_push - TIME_SLACK + BLOCK - 1) / BLOCK - 2;
  endfunction

  // First block whose processing surely starts after an acknowledgment at t_ack
  function automatic longint unsigned must_block(longint unsigned t_ack);
    return (t_ack + TIME_SLACK) / BLOCK;
  endfunction

  // First block that was not processed yet when a command acknowledged at t_ack was checked.
  // The ACK carries the core's own sample time, so no FIFO slack applies, and a swap in an
  // earlier block may or may not have been seen.
  function automatic longint unsigned checked_block(longint unsigned t_ack);
    return t_ack / BLOCK;
  endfunction

  // Samples, code tables, shared tables and error accounting
  class ppy_model_store;
    int num_channels;
    byte unsigned codes[];
    longint unsigned num_samples;
    // Most samples taken since the core reset, also across a discarded partial block
    longint unsigned samples_reached;
    bit gap_blocks[longint unsigned];
    bit [63:0] primary[PRIMARY_WORDS];
    bit [63:0] secondary[SECONDARY_WORDS];
    int wipe_table[32*256];
    int cos_table[32];
    int sin_table[32];
    real sample_ns[];
    longint unsigned full_first[$];
    longint unsigned full_last[$];
    int unsigned errors;
    int unsigned dropped_allowance;
    int unsigned missing;
    string missing_names[$];
    bit loop_seen;
    longint unsigned loop_block_seen;
    bit final_phase;
    bit verbose;

    function new(int channel_count);
      int cos_values[32] = '{
          16,
          15,
          14,
          12,
          10,
          8,
          5,
          2,
          -2,
          -5,
          -8,
          -10,
          -12,
          -14,
          -15,
          -16,
          -16,
          -15,
          -14,
          -12,
          -10,
          -8,
          -5,
          -2,
          2,
          5,
          8,
          10,
          12,
          14,
          15,
          16
      };
      int sin_values[32] = '{
          2,
          5,
          8,
          10,
          12,
          14,
          15,
          16,
          16,
          15,
          14,
          12,
          10,
          8,
          5,
          2,
          -2,
          -5,
          -8,
          -10,
          -12,
          -14,
          -15,
          -16,
          -16,
          -15,
          -14,
          -12,
          -10,
          -8,
          -5,
          -2
      };
      num_channels = channel_count;
      foreach (cos_values[i]) begin
        cos_table[i] = cos_values[i];
        sin_table[i] = sin_values[i];
      end

      // wiped pair per table index and sample code, I in 15:0 and Q in 31:16
      for (int index = 0; index < 32; index++) begin
        for (int code = 0; code < 256; code++) begin
          int level_i = level(code[7:4]);
          int level_q = level(code[3:0]);
          int wiped_i = level_i * cos_table[index] + level_q * sin_table[index];
          int wiped_q = level_q * cos_table[index] - level_i * sin_table[index];
          wipe_table[index*256+code] = {wiped_q[15:0], wiped_i[15:0]};
        end
      end
      reset_samples();
      foreach (primary[i]) primary[i] = '0;
      foreach (secondary[i]) secondary[i] = '0;
    endfunction

    static function int level(bit [3:0] code);
      int magnitude = 2 * int'(code[2:0]) + 1;
      return code[3] ? -magnitude : magnitude;
    endfunction

    function void reset_samples();
      codes = new[1 << 16];
      sample_ns = new[1 << 16];
      full_first.delete();
      full_last.delete();
      num_samples = 0;
      samples_reached = 0;
      gap_blocks.delete();
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= MAX_PRINTED_ERRORS) $display("%%Error: ppy_model: %s", message);
      else if (errors == MAX_PRINTED_ERRORS + 1)
        $display("%%Error: ppy_model: further errors are counted but not printed");
    endfunction

    // Loop records leave in dump order, so one from two blocks later means an
    // absent record of this block was dropped or lost to a write error
    function bit lost_before(longint unsigned block);
      return loop_seen && loop_block_seen >= block + 2;
    endfunction

    function void saw_loop_record(longint unsigned sample_time);
      if (!loop_seen || sample_time / BLOCK > loop_block_seen)
        loop_block_seen = sample_time / BLOCK;
      loop_seen = 1'b1;
    endfunction

    function void lose(string what);
      missing++;
      missing_names.push_back(what);
    endfunction

    function void clear_losses();
      dropped_allowance = 0;
      missing = 0;
      missing_names.delete();
      loop_seen = 1'b0;
      loop_block_seen = 0;
    endfunction

    function void note(string message);
      if (verbose) $display("ppy_model: %s", message);
    endfunction

    function void push(longint unsigned sample_time, bit [3:0] i_code, bit [3:0] q_code, bit gap,
                       bit two_bit, real taken_ns = -1.0);
      bit [7:0] code;
      if (sample_time < num_samples) begin
        // a front-end reset reuses the numbers of a discarded partial block
        if (sample_time % BLOCK != 0)
          fail($sformatf("sample time %0d restarts inside a block", sample_time));
        num_samples = sample_time;
        gap_blocks[sample_time/BLOCK] = 1'b1;
      end else if (sample_time > num_samples) begin
        fail($sformatf("sample time %0d pushed, %0d expected", sample_time, num_samples));
        while (num_samples < sample_time) append(8'h00);
      end
      if (two_bit) code = {i_code[1], 2'b00, i_code[0], q_code[1], 2'b00, q_code[0]};
      else code = {i_code, q_code};
      if (gap) gap_blocks[sample_time/BLOCK] = 1'b1;
      append(code, taken_ns);
    endfunction

    function void append(bit [7:0] code, real taken_ns = -1.0);
      if (num_samples >= codes.size()) begin
        codes = new[2 * codes.size()] (codes);
        sample_ns = new[codes.size()] (sample_ns);
      end
      codes[num_samples] = code;
      sample_ns[num_samples] = taken_ns;
      num_samples++;
      if (num_samples > samples_reached) samples_reached = num_samples;
    endfunction

    // The ring was seen full, or nearly, with this many samples in
    function void note_ring_full(longint unsigned sample_time);
      if (full_last.size() > 0 && sample_time <= full_last[$] + 1) full_last[$] = sample_time;
      else begin
        full_first.push_back(sample_time);
        full_last.push_back(sample_time);
      end
    endfunction

    // The record path may have been blocked between two sample times. The record FIFO takes
    // up to a block to drain once the ring has room again.
    function bit ring_full_between(longint unsigned first, longint unsigned last);
      foreach (full_first[n])
      if (full_first[n] <= last && full_last[n] + BLOCK >= first) return 1'b1;
      return 1'b0;
    endfunction

    // Core clocks from the fe_clk edge of sample first to that of sample last, or 0 with
    // known cleared when either has no time
    function longint clocks_between(longint unsigned first, longint unsigned last,
                                    output bit known);
      known = first < num_samples && last < num_samples && sample_ns[first] >= 0.0 &&
          sample_ns[last] >= 0.0;
      if (!known) return 0;
      return longint'($floor((sample_ns[last] - sample_ns[first]) / CORE_PERIOD_NS + 0.5));
    endfunction

    function bit gap_block(longint unsigned block);
      return gap_blocks.exists(block);
    endfunction

    function bit primary_bit(int unsigned slot, int unsigned chip);
      int unsigned index = slot * PRIMARY_SLOT_CHIPS + chip;
      return primary[(index>>6)%PRIMARY_WORDS][index&63];
    endfunction

    function bit secondary_bit(int unsigned slot, int unsigned index);
      int unsigned bit_index = slot * SECONDARY_SLOT_BITS + index;
      return secondary[(bit_index>>6)%SECONDARY_WORDS][bit_index&63];
    endfunction

    // Records from a block that may still be in processing when the test
    // ended are not required
    function bit required(longint unsigned block);
      return !final_phase || BLOCK * (block + 2) <= num_samples;
    endfunction

    // Compares two records field by field and reports the first difference
    function bit compare(bit [511:0] expected, bit [511:0] seen, string fields[$], int lows[$],
                         int widths[$]);
      foreach (fields[n]) begin
        longint unsigned e = field(expected, lows[n], widths[n]);
        longint unsigned s = field(seen, lows[n], widths[n]);
        if (e != s) begin
          fail($sformatf("%s: %s expected 0x%0h seen 0x%0h", record_name(seen), fields[n], e, s));
          if (verbose) begin
            foreach (fields[m])
            $display(
                "ppy_model:   %-26s expected 0x%0h seen 0x%0h",
                fields[m],
                field(
                    expected, lows[m], widths[m]
                ),
                field(
                    seen, lows[m], widths[m]
                )
            );
          end
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction
  endclass

  typedef enum {
    LOST_REJECTED,
    LOST_ACCEPTED,
    LOST_EITHER
  } lost_outcome_e;

  // One pushed command and its acknowledgment
  class ppy_model_cmd;
    int unsigned id;
    int unsigned opcode;
    int unsigned args[NUM_ARGS];
    longint unsigned push_time;
    int unsigned desc_cfg;
    int unsigned desc_chip_rate;
    int unsigned desc_if;
    int unsigned desc_ratio;
    bit [BOC_MASK_W-1:0] boc_mask;
    bit update_records;

    bit acked;
    int unsigned status;
    longint unsigned ack_time;
    int unsigned ack_gen;
    longint unsigned start_block;

    // An ACK dropped behind a full record FIFO: ack_time is then the latest time the command
    // can have been committed, and lost_outcome what its possible statuses say of it
    bit ack_lost;
    lost_outcome_e lost_outcome;

    function bit accepted();
      return acked && (status == ACK_OK || status == ACK_OK_REPLACED);
    endfunction

    function int unsigned channel();
      return args[0][5:0];
    endfunction

    function bit latch_includes(int unsigned target);
      bit [63:0] mask = {args[1][15:0], args[0]};
      return target < 48 ? mask[target] : 1'b0;
    endfunction
  endclass

  // Loop filter state of one channel
  class ppy_model_loop_state;
    longint f;
    longint r;
    longint c;
    int unsigned w_prev;
    int unsigned e_prev;
    longint h_i;
    longint h_q;
    bit h_valid;
    int unsigned task_id;
    bit valid;

    function ppy_model_loop_state copy();
      ppy_model_loop_state other = new();
      other.f = f;
      other.r = r;
      other.c = c;
      other.w_prev = w_prev;
      other.e_prev = e_prev;
      other.h_i = h_i;
      other.h_q = h_q;
      other.h_valid = h_valid;
      other.task_id = task_id;
      other.valid = valid;
      return other;
    endfunction
  endclass

  // Discriminators, gains and filters of the Loop arithmetic section
  class ppy_model_loops;
    localparam int GAIN_ROWS = 17;
    localparam int GAIN_P1 = 0;
    localparam int GAIN_P2 = 1;
    localparam int GAIN_P3 = 2;
    localparam int GAIN_S1 = 3;
    localparam int GAIN_S2 = 4;

    ppy_model_store store;
    longint gain_entry[5][GAIN_ROWS];
    bit loaded;
    string table_path;
    longint angle_table[16];

    // updates per channel, and those whose code rate word the limit cut
    int unsigned rate_updates[int];
    int unsigned rate_limited[int];

    // saturation of the code rate filter per channel: the DLL integrator sum, the carrier-aiding
    // sum, the sum inside the word's clamp, and updates that took C back down from the top
    int unsigned code_filter_clipped[int];
    int unsigned code_aiding_clipped[int];
    int unsigned code_word_clipped[int];
    int unsigned code_state_released[int];

    function new(ppy_model_store shared);
      longint angles[16] = '{
          131072,
          77376,
          40884,
          20753,
          10417,
          5213,
          2607,
          1304,
          652,
          326,
          163,
          81,
          41,
          20,
          10,
          5
      };
      store = shared;
      angle_table = angles;
      if (!$value$plusargs("ppy_gain_table=%s", table_path))
        table_path = "dv/unit/loops/loop_gain_table.csv";
      load_table();
    endfunction

    // The gain table is the one the specification includes
    function void load_table();
      int fd;
      string line;
      int rows = 0;
      loaded = 1'b0;
      fd = $fopen(table_path, "r");
      if (fd == 0) begin
        store.fail($sformatf("gain table %s cannot be read, loop checks fail", table_path));
        return;
      end
      void'($fgets(line, fd));
      while ($fgets(
          line, fd
      ) > 0) begin
        int row;
        int entry[5];
        if ($sscanf(
                line, "%d,%d,%d,%d,%d,%d", row, entry[0], entry[1], entry[2], entry[3], entry[4]
            ) != 6 || row != rows || row >= GAIN_ROWS) begin
          store.fail($sformatf("gain table %s: line not understood: %s", table_path, line));
          $fclose(fd);
          return;
        end
        for (int n = 0; n < 5; n++) gain_entry[n][row] = entry[n];
        rows++;
      end
      $fclose(fd);
      if (rows != GAIN_ROWS) begin
        store.fail($sformatf("gain table %s has %0d rows, %0d expected", table_path, rows, GAIN_ROWS
                   ));
        return;
      end
      loaded = 1'b1;
    endfunction

    function bit defined();
      return loaded;
    endfunction

    static function int bitlen(longint unsigned v);
      int n = 0;
      while (v != 0) begin
        v >>= 1;
        n++;
      end
      return n;
    endfunction

    static function longint wrap_signed(longint v, int width);
      longint unsigned mask = (64'd1 << width) - 1;
      longint unsigned bits = longint'(v) & mask;
      if (bits[width-1]) return longint'(bits | ~mask);
      return longint'(bits);
    endfunction

    static function longint magnitude(longint v);
      return v < 0 ? -v : v;
    endfunction

    static function void normalize(ref longint values[$]);
      longint largest = 0;
      int shift;
      foreach (values[n]) if (magnitude(values[n]) > largest) largest = magnitude(values[n]);
      shift = bitlen(largest) - 15;
      foreach (values[n]) values[n] = shift > 0 ? values[n] >>> shift : values[n] <<< -shift;
    endfunction

    function void vectoring(longint a, longint b, bit four_quadrant, output longint angle,
                            output longint mag);
      longint x = 4 * a;
      longint y = 4 * b;
      longint z = 0;
      longint unsigned bits;
      if (x < 0) begin
        x = -x;
        y = -y;
        z = four_quadrant ? (64'sd1 <<< 19) : 0;
      end
      for (int i = 0; i < 16; i++) begin
        longint x_shifted = x >>> i;
        longint y_shifted = y >>> i;
        if (y >= 0) begin
          x = x + y_shifted;
          y = y - x_shifted;
          z = z + angle_table[i];
        end else begin
          x = x - y_shifted;
          y = y + x_shifted;
          z = z - angle_table[i];
        end
        x = wrap_signed(x, 20);
        y = wrap_signed(y, 20);
      end
      bits  = longint'(z + 8) & 64'hF_FFFF;
      angle = wrap_signed(longint'(bits >> 4), 16);
      mag   = x & 64'h7_FFFF;
    endfunction

    static function longint divide(longint early_mag, longint late_mag);
      longint sum = early_mag + late_mag;
      longint difference = early_mag - late_mag;
      longint x;
      longint y;
      longint z = 0;
      longint quotient;
      if (sum == 0) return 0;
      x = sum >> 1;
      y = difference >>> 1;
      for (int i = 0; i < 16; i++) begin
        if (y >= 0) begin
          y -= x >> i;
          z += 64'sd1 <<< (18 - i);
        end else begin
          y += x >> i;
          z -= 64'sd1 <<< (18 - i);
        end
      end
      quotient = (z + 4) >>> 3;
      if (quotient > 32767) quotient = 32767;
      if (quotient < -32768) quotient = -32768;
      return quotient;
    endfunction

    // Pseudo-floating gains (m, e) with value m * 2^e
    static function void norm(longint unsigned v, output longint unsigned m, output int e);
      int n = bitlen(v);
      if (v == 0) begin
        m = 0;
        e = 0;
        return;
      end
      m = n >= 16 ? v >> (n - 16) : v << (16 - n);
      e = n - 16;
    endfunction

    static function void multiply(longint unsigned ma, int ea, longint unsigned mb, int eb,
                                  output longint unsigned m, output int e);
      longint unsigned p = ma * mb;
      if (p >= 64'h8000_0000) begin
        m = p >> 16;
        e = ea + eb + 16;
      end else begin
        m = (p >> 15) & 64'hFFFF;
        e = ea + eb + 15;
      end
    endfunction

    // Coefficient at index j, interpolated between table rows 1/32 of Bn*T apart
    function void coefficient(int column, int j, output longint unsigned m, output int e);
      int i = j >> 4;
      longint value = gain_entry[column][i];
      if (i < GAIN_ROWS - 1) value += ((gain_entry[column][i+1] - value) * (j % 16)) >>> 4;
      norm(value, m, e);
      e -= 14;
    endfunction

    // Ratio mode of the CORDIC, about 2^15 y / x
    static function longint unsigned ratio(longint y, longint x);
      longint z = 0;
      for (int i = 0; i < 16; i++) begin
        if (y >= 0) begin
          y -= x >> i;
          z += 64'sd1 <<< (18 - i);
        end else begin
          y += x >> i;
          z -= 64'sd1 <<< (18 - i);
        end
      end
      return longint'(z + 4) >> 3;
    endfunction

    // A 64-bit state value times a gain, in four 16-bit pieces
    static function longint scale_state(longint v, longint unsigned m, int e);
      longint total = 0;
      for (int k = 0; k < 4; k++) begin
        longint piece = (k == 3) ? longint'(signed'(v[63:48])) : longint'({48'd0, v[16*k+:16]});
        longint product = piece * longint'(m);
        longint shifted;
        int shift = e + 16 * k;
        if (shift >= 64) shifted = 0;
        else if (shift >= 0) shifted = product <<< shift;
        else shifted = product >>> ((-shift > 63) ? 63 : -shift);
        total += shifted;
      end
      return total;
    endfunction

    // Exact sum of two s64 values, clamped to s64
    static function longint saturating_add(longint a, longint b, output bit clipped);
      longint sum = a + b;
      clipped = a[63] == b[63] && sum[63] != a[63];
      if (clipped) return a[63] ? 64'sh8000_0000_0000_0000 : 64'sh7FFF_FFFF_FFFF_FFFF;
      return sum;
    endfunction

    // Gain times discriminator in state units
    static function longint apply(longint d, longint unsigned m, int e);
      longint product = d * longint'(m);
      int k = e + 48;
      if (k >= 64) return 0;
      if (k >= 0) return product <<< k;
      if (-k >= 64) return product < 0 ? -1 : 0;
      return product >>> -k;
    endfunction

    // Bn/fs, Bn*T and the table row of one loop
    function void loop_terms(int unsigned bw, int unsigned samples, output longint unsigned mu,
                             output int eu, output longint unsigned mx, output int ex,
                             output longint unsigned mux, output int eux, output int row);
      longint unsigned mb;
      int eb;
      longint unsigned mn;
      int en;
      norm(bw, mb, eb);
      multiply(mb, eb, 53740, -44, mu, eu);
      norm(samples, mn, en);
      multiply(mu, eu, mn, en, mx, ex);
      multiply(mu, eu, mx, ex, mux, eux);
      if (ex + 10 >= 0) row = 256;
      else begin
        longint unsigned scaled = (-(ex + 10) >= 64) ? 0 : (mx >> -(ex + 10));
        row = int'((scaled + 1) >> 1);
        if (row > 256) row = 256;
      end
    endfunction

    // One dump through the loops; returns the words and the expected UPDATE record
    function void update(ppy_model_loop_state ls, bit [511:0] dump, loop_settings_t settings,
                         int unsigned next_samples, int unsigned task_id,
                         int unsigned carrier_ratio, int unsigned modulation,
                         int unsigned code_len,
                         output int unsigned carrier_word, output int unsigned code_word,
                         output bit [511:0] expected_update);
      bit [15:0] flags = field(dump, 112, 16);
      bit wiped = flags[FLAG_WIPED];
      longint prompt[$];
      longint early_late[$];
      longint pair[$];
      longint e_p;
      longint e_f = 0;
      longint e_d;
      longint mag_early;
      longint mag_late;
      longint unused_angle;
      longint unsigned mu, mx, mux, mg, mg2;
      int eu, ex, eux, eg2, row, se;
      longint unsigned gain_pm[3];
      int gain_pe[3];
      longint unsigned cm, am, bm, sm;
      int ce, ae, be;
      longint unsigned code_rate = field(dump, 480, 32);
      longint spacing;
      longint unsigned fll_m[2], dll_m[2];
      int fll_e[2], dll_e[2];
      longint r_next, f_next, c_filter, c_next, dw, code_sum;
      bit filter_clipped, aiding_clipped, sum_clipped;
      longint r_scaled, r_mean;
      logic signed [64:0] r_sum;
      bit reseed = flags[FLAG_FIRST_OF_TASK] || !ls.valid || ls.task_id != task_id;
      int unsigned epoch = 24'(field(dump, 64, 48));
      int unsigned cut = 24'(epoch - ls.e_prev);
      int unsigned missing = 0;
      longint unsigned qm;
      int qe;
      int unsigned wc;
      longint wr;
      longint rate_limit = longint'(code_len) <<< 22;
      int unsigned channel = field(dump, 8, 8);

      // reseed on a new task
      if (reseed) begin
        ls.f = longint'(signed'(32'(field(dump, 448, 32)))) <<< 32;
        ls.r = 0;
        ls.c = longint'(field(dump, 480, 32)) <<< 32;
        ls.w_prev = field(dump, 448, 32);
        ls.h_valid = 1'b0;
      end

      // normalized prompt, early and late
      prompt.push_back(longint'(signed'(32'(field(dump, 256, 32)))));
      prompt.push_back(longint'(signed'(32'(field(dump, 288, 32)))));
      normalize(prompt);
      early_late.push_back(longint'(signed'(32'(field(dump, 192, 32)))));
      early_late.push_back(longint'(signed'(32'(field(dump, 224, 32)))));
      early_late.push_back(longint'(signed'(32'(field(dump, 320, 32)))));
      early_late.push_back(longint'(signed'(32'(field(dump, 352, 32)))));
      normalize(early_late);

      // discriminators
      vectoring(prompt[0], prompt[1], wiped, e_p, mg);
      if (ls.h_valid && !flags[FLAG_FIRST_OF_GEN]) begin
        pair.push_back(prompt[1] * ls.h_i - prompt[0] * ls.h_q);
        pair.push_back(prompt[0] * ls.h_i + prompt[1] * ls.h_q);
        normalize(pair);
        vectoring(pair[1], pair[0], wiped, e_f, mg);
      end
      vectoring(early_late[0], early_late[1], 1'b1, unused_angle, mag_early);
      vectoring(early_late[2], early_late[3], 1'b1, unused_angle, mag_late);
      e_d = divide(mag_early, mag_late);
      if (flags[FLAG_TRUNCATED]) begin
        e_p = 0;
        e_f = 0;
        e_d = 0;
      end

      // interval ratios a = N_next / N and b = N / N_next, and the DLL spacing factor
      am = 32768;
      ae = -15;
      bm = 32768;
      be = -15;
      if (next_samples != settings.tcoh_samples && next_samples != 0) begin
        longint unsigned mn, mc;
        int en, ec;
        norm(next_samples, mn, en);
        norm(settings.tcoh_samples, mc, ec);
        norm(ratio(mn, mc), cm, ce);
        multiply(cm, ce, 32768, en - ec - 30, am, ae);
        norm(ratio(mc, mn), cm, ce);
        multiply(cm, ce, 32768, ec - en - 30, bm, be);
      end
      if (modulation == MOD_BPSK) begin
        spacing = 65536 - longint'(settings.d1) * longint'(code_rate >> 16);
        if (spacing < 4096) spacing = 4096;
        if (spacing > 65535) spacing = 65535;
        sm = spacing;
        se = -15;
      end else begin
        spacing = (modulation == MOD_TMBOC ? 24164 : 43691) -
            2 * longint'(settings.d1) * longint'(code_rate >> 16);
        if (spacing < 256) spacing = 256;
        if (spacing > 65535) spacing = 65535;
        sm = spacing;
        se = -16;
      end

      // rate share of the samples that a truncated interval lost
      if (flags[FLAG_TRUNCATED] && !reseed && cut > 0 && cut < settings.tcoh_samples) begin
        longint unsigned mn, mc;
        int en, ec;
        missing = settings.tcoh_samples - cut;
        norm(missing, mn, en);
        norm(settings.tcoh_samples, mc, ec);
        norm(ratio(mn, mc), cm, ce);
        multiply(cm, ce, 32768, en - ec - 30, qm, qe);
      end

      // gains
      loop_terms(settings.pll_bw, settings.tcoh_samples, mu, eu, mx, ex, mux, eux, row);
      coefficient(GAIN_P1, row, cm, ce);
      multiply(cm, ce, mu, eu, gain_pm[0], gain_pe[0]);
      multiply(gain_pm[0], gain_pe[0], bm, be, gain_pm[0], gain_pe[0]);
      coefficient(GAIN_P2, row, cm, ce);
      multiply(cm, ce, mux, eux, gain_pm[1], gain_pe[1]);
      multiply(mux, eux, mx, ex, mg2, eg2);
      coefficient(GAIN_P3, row, cm, ce);
      multiply(cm, ce, mg2, eg2, gain_pm[2], gain_pe[2]);
      loop_terms(settings.fll_bw, settings.tcoh_samples, mu, eu, mx, ex, mux, eux, row);
      coefficient(GAIN_S1, row, cm, ce);
      multiply(cm, ce, mu, eu, fll_m[0], fll_e[0]);
      coefficient(GAIN_S2, row, cm, ce);
      multiply(cm, ce, mux, eux, fll_m[1], fll_e[1]);
      loop_terms(settings.dll_bw, settings.tcoh_samples, mu, eu, mx, ex, mux, eux, row);
      coefficient(GAIN_S1, row, cm, ce);
      multiply(cm, ce, mu, eu, dll_m[0], dll_e[0]);
      multiply(dll_m[0], dll_e[0], sm, se, dll_m[0], dll_e[0]);
      multiply(dll_m[0], dll_e[0], bm, be, dll_m[0], dll_e[0]);
      coefficient(GAIN_S2, row, cm, ce);
      multiply(cm, ce, mux, eux, dll_m[1], dll_e[1]);
      multiply(dll_m[1], dll_e[1], sm, se, dll_m[1], dll_e[1]);

      // filters
      r_next = ls.r + apply(e_p, gain_pm[2], gain_pe[2]) + apply(e_f, fll_m[1], fll_e[1]);
      r_scaled = scale_state(r_next, am, ae);
      r_sum = {r_next[63], r_next} + {r_scaled[63], r_scaled};
      r_mean = r_sum[64:1];
      f_next = ls.f + apply(e_p, gain_pm[1], gain_pe[1]) + apply(e_f, fll_m[0], fll_e[0]) + r_mean;
      if (missing > 0) f_next -= scale_state(r_next, qm, qe);
      wc = 32'((f_next + apply(e_p, gain_pm[0], gain_pe[0])) >>> 32);
      dw = longint'(signed'(32'(wc - ls.w_prev)));
      c_filter = saturating_add(ls.c, apply(e_d, dll_m[1], dll_e[1]), filter_clipped);
      c_next = saturating_add(c_filter, dw * longint'({32'd0, carrier_ratio}), aiding_clipped);
      code_sum = saturating_add(c_next, apply(e_d, dll_m[0], dll_e[0]), sum_clipped);

      // The word is limited to the largest rate that TRK admits, C' is left as it is
      if (rate_limit > 64'sh7FFF_FFFF) rate_limit = 64'sh7FFF_FFFF;
      wr = code_sum >>> 32;
      if (!rate_updates.exists(channel)) begin
        rate_updates[channel] = 0;
        rate_limited[channel] = 0;
        code_filter_clipped[channel] = 0;
        code_aiding_clipped[channel] = 0;
        code_word_clipped[channel] = 0;
        code_state_released[channel] = 0;
      end
      rate_updates[channel]++;
      if (filter_clipped) code_filter_clipped[channel]++;
      if (aiding_clipped) code_aiding_clipped[channel]++;
      if (sum_clipped) code_word_clipped[channel]++;
      if (ls.c == 64'sh7FFF_FFFF_FFFF_FFFF && c_next < ls.c) code_state_released[channel]++;
      if (wr < 1) wr = 1;
      if (wr > rate_limit) begin
        wr = rate_limit;
        rate_limited[channel]++;
      end

      ls.r = r_scaled;
      ls.f = f_next;
      ls.c = c_next;
      ls.w_prev = wc;
      ls.e_prev = epoch;
      ls.h_i = prompt[0];
      ls.h_q = prompt[1];
      ls.h_valid = 1'b1;
      ls.valid = 1'b1;
      ls.task_id = task_id;

      carrier_word = wc;
      code_word = 32'(wr);
      flags[FLAG_LOOP_SKIPPED] = 1'b0;
      expected_update = make_header(REC_UPDATE, field(dump, 8, 8), field(dump, 16, 16),
                                    field(dump, 64, 48), flags);
      expected_update = put_field(expected_update, 128, 32, wc);
      expected_update = put_field(expected_update, 160, 32, 32'(wr));
      expected_update = put_field(expected_update, 192, 32, 32'(e_p));
      expected_update = put_field(expected_update, 224, 32, 32'(e_f));
      expected_update = put_field(expected_update, 256, 32, 32'(e_d));
      expected_update = put_field(expected_update, 320, 38, (field(dump, 64, 48) >> 10) + 1);
    endfunction
  endclass

  // Mutable channel state, copied so that a block can be retried
  class ppy_model_track_state;
    longint unsigned phase;
    int unsigned code_frac;
    int unsigned chip;
    int unsigned mask_index;
    int unsigned sec_index;
    bit start_epoch;
    bit start_sec_epoch;
    int unsigned carrier_word;
    int unsigned code_word;
    int unsigned prev_carrier_word;
    int unsigned prev_code_word;
    bit history[HISTORY];
    bit accumulating;
    int unsigned period_count;
    int sum_i[NUM_TAPS];
    int sum_q[NUM_TAPS];
    bit gap_pending;
    bit first_of_gen;
    bit first_of_task;
    int unsigned generation;
    loop_settings_t active;
    bit shadow_pending;
    bit sec_wipe;
    bit sec_polarity;
    int unsigned sec_slot;
    int unsigned sec_len;

    function ppy_model_track_state copy();
      ppy_model_track_state other = new();
      other.phase = phase;
      other.code_frac = code_frac;
      other.chip = chip;
      other.mask_index = mask_index;
      other.sec_index = sec_index;
      other.start_epoch = start_epoch;
      other.start_sec_epoch = start_sec_epoch;
      other.carrier_word = carrier_word;
      other.code_word = code_word;
      other.prev_carrier_word = prev_carrier_word;
      other.prev_code_word = prev_code_word;
      other.history = history;
      other.accumulating = accumulating;
      other.period_count = period_count;
      other.sum_i = sum_i;
      other.sum_q = sum_q;
      other.gap_pending = gap_pending;
      other.first_of_gen = first_of_gen;
      other.first_of_task = first_of_task;
      other.generation = generation;
      other.active = active;
      other.shadow_pending = shadow_pending;
      other.sec_wipe = sec_wipe;
      other.sec_polarity = sec_polarity;
      other.sec_slot = sec_slot;
      other.sec_len = sec_len;
      return other;
    endfunction
  endclass

  typedef enum {
    SHADOW_RECFG,
    SHADOW_RESTART,
    SHADOW_WIPE
  } shadow_kind_e;

  typedef enum {
    SYNC_NONE,
    SYNC_RESTART,
    SYNC_ACCUMULATE,
    SYNC_WIPE
  } sync_state_e;

  // One tracking channel: command effects, per-sample arithmetic and record matching
  class ppy_model_channel;
    typedef enum {
      IDLE,
      RUN,
      LOST
    } mode_e;

    ppy_model_store store;
    ppy_model_loops loops;
    int index;
    mode_e mode;
    longint unsigned block;
    ppy_model_track_state st;
    ppy_model_loop_state loop_st;

    // commands for this channel in push order
    ppy_model_cmd cmds[$];
    int cmd_next;

    // task configuration
    ppy_model_cmd task_cmd;
    int unsigned code_slot;
    int unsigned code_len;
    int unsigned modulation;
    int unsigned samples_per_chip;
    int unsigned carrier_ratio;
    bit [BOC_MASK_W-1:0] boc_mask;
    bit update_records;
    int unsigned task_number;

    // shadow written by RECFG or by the restart and wipe steps of SYNC, and the blocks from
    // which it may and by which it must have been written
    loop_settings_t shadow;
    shadow_kind_e shadow_kind;
    bit shadow_at_sec;
    int unsigned shadow_version;
    bit version_unknown;
    ppy_model_cmd shadow_cmd;
    longint unsigned shadow_first;
    longint unsigned shadow_must;
    int unsigned shadow_advance;

    // secondary code synchronization
    sync_state_e sync_state;
    ppy_model_cmd sync_cmd;
    int unsigned sync_len;
    int unsigned sync_slot;
    int unsigned sync_k;
    loop_settings_t sync_follow;
    int unsigned sync_generation;
    int unsigned sync_count;
    int sync_sums[MAX_SEC_LEN];
    longint unsigned sync_first_time;
    longint unsigned sync_last_time;
    int unsigned sync_delay;
    bit sync_polarity;
    bit sync_wipe_waiting;
    longint unsigned sync_restart_time;
    longint unsigned sync_wipe_time;
    bit sync_wiped_once;
    bit [511:0] sync_expected[$];
    bit sync_optional[$];
    bit [511:0] sync_queue[$];
    int unsigned sync_jobs;
    int unsigned syncs_checked;

    ppy_model_cmd latches[$];
    ppy_model_cmd latches_covered[$];
    bit latch_optional[int unsigned];
    bit latch_early[int unsigned];
    int unsigned latch_records;
    int unsigned latch_records_lost;
    due_update_t updates_due[$];

    // records read from the ring and not yet matched
    bit [511:0] dump_queue[$];
    bit [511:0] swap_queue[$];
    bit [511:0] latch_queue[$];
    bit [511:0] update_queue[$];
    bit [511:0] expected_update_queue[$];
    bit early_updates[bit [63:0]];
    bit unchecked_gen_valid;
    int unsigned unchecked_gen_limit;
    bit last_swap_valid;
    longint unsigned last_swap_block;
    int unsigned gen_before_last_swap;
    longint unsigned last_dump_time;
    longint unsigned last_dump_gen;
    int unsigned dumps_received;

    // scratch for one block
    bit replica[REPLICA_SAMPLES];
    bit epoch_flag[BLOCK];
    bit sec_epoch_flag[BLOCK];
    int unsigned epoch_sec_index[BLOCK];

    // counts for the report
    int unsigned dumps_expected;
    int unsigned dumps_checked;
    int unsigned dumps_unchecked;
    int unsigned swaps_checked;
    int unsigned swaps_lost;
    int unsigned latches_checked;
    int unsigned updates_checked;
    int unsigned updates_unchecked;
    int unsigned blocks_run;
    int unsigned tasks_started;
    int unsigned tasks_lost;

    function new(ppy_model_store shared, ppy_model_loops loop_model, int channel);
      store = shared;
      loops = loop_model;
      index = channel;
      st = new();
      reset();
    endfunction

    function void reset();
      mode = IDLE;
      block = 0;
      st = new();
      st.generation = 0;
      loop_st = new();
      last_dump_time = 0;
      last_dump_gen = 0;
      dumps_received = 0;
      cmds.delete();
      cmd_next = 0;
      task_cmd = null;
      shadow_version = 0;
      version_unknown = 1'b0;
      shadow_cmd = null;
      shadow_kind = SHADOW_RECFG;
      sync_state = SYNC_NONE;
      sync_cmd = null;
      sync_wipe_waiting = 1'b0;
      sync_wiped_once = 1'b0;
      sync_expected.delete();
      sync_optional.delete();
      sync_queue.delete();
      task_number = 0;
      latches.delete();
      latches_covered.delete();
      latch_optional.delete();
      latch_early.delete();
      updates_due.delete();
      dump_queue.delete();
      swap_queue.delete();
      latch_queue.delete();
      update_queue.delete();
      expected_update_queue.delete();
      early_updates.delete();
      unchecked_gen_valid = 1'b0;
      unchecked_gen_limit = 0;
      last_swap_valid = 1'b0;
    endfunction

    function void receive(bit [511:0] rec);
      case (field(
          rec, 0, 8
      ))
        REC_DUMP: begin
          store.saw_loop_record(field(rec, 64, 48));
          if (early_updates.exists(update_key(rec)))
            store.fail($sformatf("%s: written after its UPDATE", record_name(rec)));
          dump_queue.push_back(rec);
          last_dump_time = field(rec, 64, 48);
          last_dump_gen  = field(rec, 16, 16);
          dumps_received++;
        end
        REC_SWAP:  swap_queue.push_back(rec);
        REC_SYNC: begin
          sync_queue.push_back(rec);
          match_sync(1'b0);
        end
        REC_LATCH: latch_queue.push_back(rec);
        REC_UPDATE: begin
          // The DUMP of a dump is written before its UPDATE. Its DUMP may also have been
          // dropped, so only a DUMP that turns up later is an error.
          if (dumps_received == 0 || field(
                  rec, 64, 48
              ) > last_dump_time || (field(
                  rec, 64, 48
              ) == last_dump_time && field(
                  rec, 16, 16
              ) != last_dump_gen))
            early_updates[update_key(rec)] = 1'b1;
          store.saw_loop_record(field(rec, 64, 48));
          update_queue.push_back(rec);
          match_updates(1'b0);
        end
        default:   store.fail($sformatf("%s: not a channel record", record_name(rec)));
      endcase
    endfunction

    // A queued record of this channel, from block b on, of a generation before gen_limit
    function bit has_record_from(longint unsigned b, int unsigned gen_limit);
      foreach (dump_queue[n])
      if (field(
              dump_queue[n], 64, 48
          ) >= BLOCK * b && !gen_not_before(
              field(dump_queue[n], 16, 16), gen_limit
          ))
        return 1'b1;
      foreach (swap_queue[n])
      if (field(
              swap_queue[n], 64, 48
          ) >= BLOCK * b && !gen_not_before(
              field(swap_queue[n], 16, 16), gen_limit
          ))
        return 1'b1;
      foreach (latch_queue[n])
      if (field(
              latch_queue[n], 64, 48
          ) >= BLOCK * b && !gen_not_before(
              field(latch_queue[n], 16, 16), gen_limit
          ))
        return 1'b1;
      return 1'b0;
    endfunction

    function bit has_record_at_or_after_gen(int unsigned gen);
      foreach (dump_queue[n]) if (gen_not_before(field(dump_queue[n], 16, 16), gen)) return 1'b1;
      foreach (swap_queue[n]) if (gen_not_before(field(swap_queue[n], 16, 16), gen)) return 1'b1;
      foreach (latch_queue[n]) if (gen_not_before(field(latch_queue[n], 16, 16), gen)) return 1'b1;
      return 1'b0;
    endfunction

    // Drops queued records older than gen; they belong to a task that ended
    function void drain_before(int unsigned gen, bit lost);
      bit [511:0] kept[$];
      for (int kind = 0; kind < 3; kind++) begin
        bit [511:0] queue[$];
        case (kind)
          0: queue = dump_queue;
          1: queue = swap_queue;
          default: queue = latch_queue;
        endcase
        kept.delete();
        foreach (queue[n]) begin
          if (gen_not_before(field(queue[n], 16, 16), gen)) kept.push_back(queue[n]);
          else if (lost) dumps_unchecked++;
          else
            store.fail($sformatf(
                       "%s: no such record expected from the ended task", record_name(queue[n])));
        end
        case (kind)
          0: dump_queue = kept;
          1: swap_queue = kept;
          default: latch_queue = kept;
        endcase
      end
    endfunction

    function void start_task(ppy_model_cmd cmd);
      longint unsigned delta;
      longint unsigned position;
      longint signed doppler;
      longint signed product;
      longint signed rate;
      int unsigned chip_ref;
      int unsigned frac_ref;
      bit [63:0] position_bits;

      if (mode != LOST && cmd.ack_gen != ((st.generation + 1) & GEN_MASK))
        store.fail($sformatf(
                   "ACK of TRK id %0d ch %0d: generation %0d, %0d expected",
                   cmd.id,
                   index,
                   cmd.ack_gen,
                   (st.generation + 1) & GEN_MASK
                   ));
      cancel_sync(cmd);
      last_swap_valid = 1'b0;
      drain_before(cmd.ack_gen, mode == LOST);
      if (mode == LOST) begin
        unchecked_gen_valid = 1'b1;
        unchecked_gen_limit = cmd.ack_gen;
      end

      // configuration from the command and its descriptor
      task_cmd = cmd;
      samples_per_chip = cmd.desc_cfg[5:0];
      modulation = cmd.desc_cfg[9:8];
      carrier_ratio = cmd.desc_ratio;
      code_slot = cmd.args[0][23:16];
      code_len = cmd.args[1][13:0];
      boc_mask = cmd.boc_mask;
      update_records = cmd.update_records;
      task_number = (task_number + 1) & 8'hFF;

      // words and code phase propagated to the start block
      doppler = longint'(signed'(cmd.args[3]));
      product = doppler * longint'({32'd0, cmd.desc_ratio});
      rate = longint'({32'd0, cmd.desc_chip_rate}) + (product >>> 32);
      chip_ref = cmd.args[2][31:18];
      frac_ref = cmd.args[2][17:0];
      delta = (BLOCK * cmd.start_block - longint'({32'd0, cmd.args[4]})) & 64'hFFFF_FFFF;
      if (delta >= 64'h8000_0000)
          store.fail($sformatf("TRK id %0d ch %0d accepted with start block %0d and S_ref %0d: \
delta %0d is not below 2^31", cmd.id, index, cmd.start_block, cmd.args[4], delta));
      position = ({32'd0, chip_ref} << 32) + ({32'd0, frac_ref} << 14) +
          longint'(rate[31:0]) * delta;
      position_bits = position;

      st = new();
      st.generation = cmd.ack_gen;
      st.phase = 0;
      st.code_frac = position_bits[31:0];
      st.chip = code_len == 0 ? 0 : int'(position_bits[63:32] % code_len);
      st.mask_index = st.chip % 33;
      st.sec_index = 0;
      st.start_epoch = 1'b0;
      st.start_sec_epoch = 1'b0;
      st.carrier_word = cmd.desc_if + cmd.args[3];
      st.code_word = rate[31:0];
      st.prev_carrier_word = st.carrier_word;
      st.prev_code_word = st.code_word;
      foreach (st.history[n]) st.history[n] = 1'b0;
      st.accumulating = 1'b0;
      st.period_count = 0;
      foreach (st.sum_i[n]) begin
        st.sum_i[n] = 0;
        st.sum_q[n] = 0;
      end
      st.gap_pending = 1'b0;
      st.first_of_gen = 1'b1;
      st.first_of_task = 1'b1;
      st.active.d1 = cmd.args[1][20:16];
      st.active.d2 = cmd.args[1][28:24];
      st.active.tcoh = cmd.args[5][7:0];
      st.active.pll_bw = cmd.args[5][15:8];
      st.active.fll_bw = cmd.args[5][23:16];
      st.active.dll_bw = cmd.args[5][31:24];
      st.active.tcoh_samples = cmd.args[5][7:0] * code_len * samples_per_chip;
      st.shadow_pending = 1'b0;
      st.sec_wipe = 1'b0;
      st.sec_polarity = 1'b0;
      st.sec_slot = 0;
      st.sec_len = 0;

      // A LATCH queued behind this TRK and taken early may still fall on the start block or
      // later, where it latches the new task, so it stays open
      begin
        ppy_model_cmd kept[$];
        foreach (latches[n])
        if (latch_early.exists(latches[n].id) && must_block(latches[n].ack_time) >= cmd.start_block)
          kept.push_back(latches[n]);
        latches = kept;
        kept.delete();
        foreach (latches_covered[n])
        if (latch_early.exists(latches_covered[n].id) &&
            must_block(latches_covered[n].ack_time) >= cmd.start_block)
          kept.push_back(latches_covered[n]);
        latches_covered = kept;
      end
      updates_due.delete();
      mode  = RUN;
      block = cmd.start_block;
      tasks_started++;
      store.note($sformatf(
                 "ch %0d starts at block %0d gen %0d chip %0d frac 0x%08x",
                 index,
                 block,
                 st.generation,
                 st.chip,
                 st.code_frac
                 ));
    endfunction

    function void stop_task(ppy_model_cmd cmd);
      if (mode != LOST && cmd.ack_gen != ((st.generation + 1) & GEN_MASK))
        store.fail($sformatf(
                   "ACK of STOP id %0d ch %0d: generation %0d, %0d expected",
                   cmd.id,
                   index,
                   cmd.ack_gen,
                   (st.generation + 1) & GEN_MASK
                   ));
      cancel_sync(cmd);
      last_swap_valid = 1'b0;
      drain_before(cmd.ack_gen, mode == LOST);
      if (mode == LOST) begin
        unchecked_gen_valid = 1'b1;
        unchecked_gen_limit = cmd.ack_gen;
      end
      st.generation = cmd.ack_gen;
      st.shadow_pending = 1'b0;
      latches.delete();
      latches_covered.delete();
      updates_due.delete();
      task_number = (task_number + 1) & 8'hFF;
      mode = IDLE;
    endfunction

    // Takes the commands that can affect block b; 0 means wait for records
    function int take_commands(longint unsigned b, bit final_mode);
      while (cmd_next < cmds.size()) begin
        ppy_model_cmd cmd = cmds[cmd_next];
        bit reached = b >= first_block(cmd.push_time);

        if (!cmd.acked && cmd.ack_lost) begin
          if (mode != IDLE && !reached) return 1;
          take_lost(cmd);
          cmd_next++;
          continue;
        end

        if (!cmd.acked) begin
          // a missing acknowledgment is reported by the command checker
          if (final_mode) begin
            cmd_next++;
            continue;
          end
          if (mode == IDLE || reached) return 0;
          return 1;
        end

        // A channel whose state is unknown waits for the next TRK or STOP
        if (mode == LOST && !(cmd.accepted() && cmd.opcode inside {OP_TRK, OP_STOP})) begin
          if (cmd.opcode == OP_RECFG && cmd.accepted()) shadow_version = (shadow_version + 1) & 4'hF;
          cmd_next++;
          continue;
        end

        if (!cmd.accepted()) begin
          if (mode != IDLE && !reached) return 1;
          // A rejection checked while block b was processed may have seen a swap or a sync step
          // of b, so it is judged after b. With no shadow pending and no sync running, block b
          // changes nothing it is judged by, and it is taken now, because waiting would also
          // hold back a later command that the channel's slot in b already reads.
          if (mode == RUN && cmd.opcode inside {OP_RECFG, OP_SYNC} &&
              cmd.status inside {ACK_BUSY, ACK_SYNC_TCOH, ACK_NOT_WIPED, ACK_BAD_STATE} &&
              (st.shadow_pending || sync_state != SYNC_NONE) &&
              b < checked_block(cmd.ack_time))
            return 1;
          // a rejection checked before the last swap of the model was seen names the
          // generation before it
          if (cmd.opcode != OP_LATCH && !(cmd.status inside {ACK_BAD_CHANNEL, ACK_BAD_DESCRIPTOR,
                                                            ACK_BAD_OPCODE, ACK_UNSUPPORTED}) &&
              !(cmd.ack_gen == st.generation ||
                (mode != IDLE && cmd.ack_gen == ((st.generation + 1) & GEN_MASK)) ||
                (last_swap_valid && cmd.ack_gen == gen_before_last_swap &&
                 !swap_surely_seen(last_swap_block, cmd.ack_time))))
            store.fail($sformatf("ACK of rejected command id %0d ch %0d: generation %0d, %0d \
in force", cmd.id, index, cmd.ack_gen, st.generation));
          if (mode != IDLE) check_sync_rejection(cmd);
          cmd_next++;
          continue;
        end

        case (cmd.opcode)
          OP_TRK: begin
            // TRK cancels a pending shadow and ends a sync in its commit clock, long before its
            // start block. A job still accumulating around that clock may or may not give a
            // result, which cancel_sync allows for.
            if (mode != IDLE && cmd.start_block > b) begin
              if (st.shadow_pending && trk_cancels_shadow(b, cmd)) begin
                store.note($sformatf("ch %0d: TRK id %0d acknowledged at %0d cancels the %s \
shadow before block %0d", index, cmd.id, cmd.ack_time, shadow_kind.name(), b));
                st.shadow_pending = 1'b0;
                if (sync_state != SYNC_ACCUMULATE) cancel_sync(cmd);
              end
              if (sync_state != SYNC_NONE && (swap_surely_unseen(b, cmd.ack_time) ||
                                              b >= must_block(cmd.ack_time))) begin
                cancel_sync(cmd);
                if (shadow_kind != SHADOW_RECFG) st.shadow_pending = 1'b0;
              end
              if (take_latches_behind(b, cmd.start_block, final_mode)) return 0;
              return 1;
            end
            if (cmd.start_block < b)
              store.fail($sformatf(
                         "TRK id %0d ch %0d: start block %0d, channel already at %0d",
                         cmd.id,
                         index,
                         cmd.start_block,
                         b
                         ));
            start_task(cmd);
            cmd_next++;
            return 2;
          end

          OP_STOP: begin
            if (mode != IDLE) begin
              if (BLOCK * (b + 2) + TIME_SLACK <= cmd.push_time) return 1;
              if (BLOCK * (b + 1) <= cmd.ack_time + TIME_SLACK) begin
                if (has_record_from(b, cmd.ack_gen)) return 1;
                if (!final_mode && !has_record_at_or_after_gen(cmd.ack_gen)) return 0;
              end
              stop_task(cmd);
            end
            cmd_next++;
          end

          OP_RECFG: begin
            if (mode == IDLE) begin
              cmd_next++;
              continue;
            end
            if (!reached) return 1;
            if (st.shadow_pending && cmd.status == ACK_OK) begin
              if (shadow_may_be_unseen(b, cmd)) return 1;
              store.fail($sformatf("RECFG id %0d ch %0d acknowledged OK, but the %s shadow was \
still pending", cmd.id, index, shadow_kind.name()));
            end
            if (st.shadow_pending && shadow_kind != SHADOW_RECFG) begin
              if (shadow_may_be_unseen(b, cmd)) return 1;
              store.fail($sformatf("RECFG id %0d ch %0d acknowledged %s while the %s shadow was \
pending, BUSY expected", cmd.id, index, status_text(cmd.status), shadow_kind.name()));
            end
            if (cmd.args[0][8] && !st.sec_wipe) begin
              if (shadow_may_be_unseen(b, cmd)) return 1;
              store.fail($sformatf("RECFG id %0d ch %0d at a secondary epoch acknowledged %s, but \
the code is not wiped", cmd.id, index, status_text(cmd.status)));
            end
            if (sync_state == SYNC_ACCUMULATE &&
                swap_surely_unseen(sync_restart_time / BLOCK, cmd.ack_time))
              store.fail($sformatf("RECFG id %0d ch %0d acknowledged %s at %0d, before the block \
of the restart swap at %0d had arrived, BUSY expected", cmd.id, index, status_text(cmd.status),
                                   cmd.ack_time, sync_restart_time));
            if (sync_wiped_once && sync_state == SYNC_NONE &&
                swap_surely_unseen(sync_wipe_time / BLOCK, cmd.ack_time))
              store.fail($sformatf("RECFG id %0d ch %0d acknowledged %s at %0d, before the wipe \
swap at %0d could be seen, BUSY expected", cmd.id, index, status_text(cmd.status), cmd.ack_time,
                                   sync_wipe_time));
            if (sync_state == SYNC_ACCUMULATE && cmd.args[5][7:0] != st.active.tcoh)
              store.fail($sformatf("RECFG id %0d ch %0d changes tcoh while the channel syncs and \
was acknowledged %s, SYNC_TCOH expected", cmd.id, index, status_text(cmd.status)));
            if (cmd.ack_gen != st.generation && cmd.ack_gen != ((st.generation + 1) & GEN_MASK))
              store.fail($sformatf(
                         "ACK of RECFG id %0d ch %0d: generation %0d, %0d in force",
                         cmd.id,
                         index,
                         cmd.ack_gen,
                         st.generation
                         ));
            write_recfg_shadow(cmd);
            cmd_next++;
          end

          OP_SYNC: begin
            if (mode == IDLE) begin
              cmd_next++;
              continue;
            end
            if (!reached) return 1;
            if (st.shadow_pending && shadow_may_be_unseen(b, cmd)) return 1;
            if (cmd.ack_gen != st.generation && cmd.ack_gen != ((st.generation + 1) & GEN_MASK))
              store.fail($sformatf(
                         "ACK of SYNC id %0d ch %0d: generation %0d, %0d in force",
                         cmd.id,
                         index,
                         cmd.ack_gen,
                         st.generation
                         ));
            if (sync_state != SYNC_NONE)
              store.fail($sformatf(
                         "SYNC id %0d ch %0d accepted while the channel syncs", cmd.id, index));
            if (st.shadow_pending)
                store.fail($sformatf("SYNC id %0d ch %0d acknowledged OK while a RECFG shadow was \
pending, BUSY expected", cmd.id, index));
            start_sync(cmd);
            cmd_next++;
          end

          OP_LATCH: begin
            if (latch_early.exists(cmd.id)) begin
              latch_early.delete(cmd.id);
              cmd_next++;
              continue;
            end
            if (mode != IDLE && !reached) return 1;
            // A LATCH whose block lies before the start of this task finds the channel idle, and
            // one that may lie either side of the start may or may not give a record
            if (mode == RUN && cmd.latch_includes(index) && must_block(cmd.ack_time) >= b) begin
              if (first_block(cmd.push_time) < b) latch_optional[cmd.id] = 1'b1;
              latches.push_back(cmd);
            end
            cmd_next++;
          end

          default: cmd_next++;
        endcase
      end
      return 1;
    endfunction

    function void write_recfg_shadow(ppy_model_cmd cmd);
      shadow = st.active;
      shadow.d1 = cmd.args[1][20:16];
      shadow.d2 = cmd.args[1][28:24];
      shadow.tcoh = cmd.args[5][7:0];
      shadow.pll_bw = cmd.args[5][15:8];
      shadow.fll_bw = cmd.args[5][23:16];
      shadow.dll_bw = cmd.args[5][31:24];
      shadow.tcoh_samples = cmd.args[5][7:0] * code_len * samples_per_chip;
      shadow_at_sec = cmd.args[0][8];
      shadow_version = (shadow_version + 1) & 4'hF;
      shadow_cmd = cmd;
      shadow_kind = SHADOW_RECFG;
      shadow_first = first_shadow_block(cmd);
      shadow_must = must_block(cmd.ack_time);
      st.shadow_pending = 1'b1;
    endfunction

    // First block whose slot may still read the shadow that cmd writes. A command committed
    // after the swap report of block b missed that slot's read, and the push time alone would
    // let the model swap there. A dropped ACK gives only a late bound, so it keeps the push.
    function longint unsigned first_shadow_block(ppy_model_cmd cmd);
      longint unsigned first = first_block(cmd.push_time);
      if (!cmd.acked) return first;
      while (first < must_block(cmd.ack_time) && swap_surely_seen(first, cmd.ack_time)) first++;
      return first;
    endfunction

    // A command whose ACK was dropped. A RECFG that must have been accepted by a tracking
    // channel with no shadow pending writes the shadow as usual, and the swap is then found
    // from the channel's later records. A rejection changes nothing. Any other case leaves the
    // channel unknown until the next TRK or STOP, and the shadow version until the next SWAP.
    function void take_lost(ppy_model_cmd cmd);
      if (cmd.opcode == OP_RECFG && cmd.lost_outcome != LOST_REJECTED) version_unknown = 1'b1;
      if (cmd.lost_outcome == LOST_REJECTED && cmd.opcode != OP_LATCH) return;
      if (mode == IDLE && cmd.opcode != OP_TRK) return;
      if (mode == RUN && cmd.opcode == OP_RECFG && cmd.lost_outcome == LOST_ACCEPTED &&
          !st.shadow_pending && sync_state == SYNC_NONE) begin
        version_unknown = 1'b0;
        write_recfg_shadow(cmd);
        store.note($sformatf("ch %0d: RECFG id %0d with its ACK dropped, shadow version %0d \
applies by block %0d", index, cmd.id, shadow_version, shadow_must));
        return;
      end
      if (mode == LOST) return;
      store.note($sformatf("ch %0d: ACK of command id %0d opcode 0x%02x dropped, channel \
unchecked until the next TRK or STOP", index, cmd.id, cmd.opcode));
      if (mode == RUN) latches.delete();
      mode = LOST;
      tasks_lost++;
    endfunction

    // Whether the check of cmd may have come after a swap that the model makes in block b, so
    // that block must run first. The wipe is armed at the block after the last prompt, but the
    // result reaches the manager only after the correlation, so that case keeps a block of
    // margin.
    function bit shadow_may_be_unseen(longint unsigned b, ppy_model_cmd cmd);
      if (shadow_kind == SHADOW_WIPE) return b <= must_block(cmd.ack_time);
      return !swap_surely_unseen(b, cmd.ack_time);
    endfunction

    // A command acknowledged at t_ack was committed before a swap of this channel in block b
    // could be seen. Sample t_ack entered the core in the ACK clock or later, and the ACK clock
    // is at least two clocks after the commit.
    function bit swap_surely_unseen(longint unsigned b, longint unsigned t_ack);
      longint unsigned last = BLOCK * b + BLOCK - 1;
      longint clocks;
      bit known;
      if (t_ack <= last) return 1'b1;
      clocks = store.clocks_between(last, t_ack, known);
      if (!known) return 1'b0;
      return clocks + INGRESS_SPREAD_CLOCKS <
          SWAP_SEEN_BASE_CLOCKS + SLOT_CLOCKS * index + ACK_DELAY_MIN_CLOCKS;
    endfunction

    // A command acknowledged at t_ack was committed after a swap of this channel in block b was
    // seen. Sample t_ack - 1 entered the core before the ACK clock.
    function bit swap_surely_seen(longint unsigned b, longint unsigned t_ack);
      longint unsigned last = BLOCK * b + BLOCK - 1;
      longint clocks;
      bit known;
      if (t_ack <= last + 1) return 1'b0;
      if (store.ring_full_between(BLOCK * b, t_ack)) return 1'b0;
      clocks = store.clocks_between(last, t_ack - 1, known);
      if (!known) return t_ack >= BLOCK * (b + 2);
      return clocks + 1 - INGRESS_SPREAD_CLOCKS - ACK_DELAY_MAX_CLOCKS >=
          SWAP_SEEN_BASE_CLOCKS + SLOT_CLOCKS * index;
    endfunction

    // Whether the swap at epoch_time of block b happened although no SWAP record of it was
    // read: 1 when it did and its record was lost, 0 when it did not, -1 when the records read
    // so far cannot tell. Every swap raises the generation by one, and so does a TRK or STOP,
    // so the next record after the epoch tells, unless a re-task may lie between.
    function int swap_record_dropped(longint unsigned b, longint unsigned epoch_time,
                                     int unsigned generation, bit final_mode);
      int unsigned next_gen = (generation + 1) & GEN_MASK;
      bit retask = 1'b0;
      if (b >= shadow_must) return 1;
      foreach (swap_queue[n])
      if (field(swap_queue[n], 64, 48) > epoch_time)
        return field(swap_queue[n], 16, 16) == next_gen ? 0 : 1;
      foreach (dump_queue[n])
      if (field(dump_queue[n], 64, 48) == epoch_time && field(dump_queue[n], 16, 16) == generation &&
          field(dump_queue[n], 112 + FLAG_TRUNCATED, 1) == 1)
        return 1;
      for (int n = cmd_next; n < cmds.size(); n++)
      if (cmds[n].opcode inside {OP_TRK, OP_STOP}) retask = 1'b1;
      foreach (dump_queue[n]) begin
        longint unsigned t = field(dump_queue[n], 64, 48);
        if (t <= epoch_time) continue;
        if (field(dump_queue[n], 16, 16) == generation) return 0;
        if (t < BLOCK * (b + 1) || !retask) return 1;
        break;
      end
      foreach (latch_queue[n]) begin
        longint unsigned t = field(latch_queue[n], 64, 48);
        if (t <= epoch_time) continue;
        if (field(latch_queue[n], 16, 16) == generation) return 0;
        if (!retask) return 1;
        break;
      end
      return final_mode ? 0 : -1;
    endfunction

    // A TRK committed before the channel's slot of block b reads the shadow cancels the swap
    // that block would make, and one committed after the swap report sees it. Between the two
    // exact bounds the TRK's own generation tells, because a swap it saw raised the generation
    // once more.
    function bit trk_cancels_shadow(longint unsigned b, ppy_model_cmd cmd);
      if (swap_surely_unseen(b, cmd.ack_time)) return 1'b1;
      if (swap_surely_seen(b, cmd.ack_time)) return 1'b0;
      return cmd.ack_gen == ((st.generation + 1) & GEN_MASK);
    endfunction

    // A re-tasked channel is latched with its old task, so a LATCH queued behind a TRK that has
    // not started is taken now when its block may lie before the TRK's start block. A LATCH
    // taken in the block before the start can still name the start block, so one whose window
    // reaches it stays open into the new task (see start_task).
    function bit take_latches_behind(longint unsigned b, longint unsigned start, bit final_mode);
      // Block b waits for the ACK of a LATCH behind the TRK that may name it
      if (!final_mode)
        for (int n = cmd_next + 1; n < cmds.size(); n++)
        if (cmds[n].opcode == OP_LATCH && !cmds[n].acked && !cmds[n].ack_lost &&
            cmds[n].latch_includes(index) && first_block(cmds[n].push_time) <= b)
          return 1'b1;

      for (int n = cmd_next + 1; n < cmds.size(); n++) begin
        ppy_model_cmd later = cmds[n];
        if (!later.acked) break;
        if (later.opcode == OP_STOP && later.accepted()) break;
        if (later.opcode != OP_LATCH || !later.accepted() || latch_early.exists(later.id)) continue;
        if (mode == RUN && later.latch_includes(index) && must_block(later.ack_time) >= b &&
            first_block(later.push_time) < start) begin
          if (first_block(later.push_time) < b) latch_optional[later.id] = 1'b1;
          latches.push_back(later);
          latch_early[later.id] = 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Advances by one step; returns 0 when nothing more can be done now
    function bit step(bit final_mode);
      longint unsigned b = block;
      int taken = take_commands(b, final_mode);
      if (taken == 0) return 1'b0;
      if (taken == 2) return 1'b1;
      if (mode == IDLE) return 1'b0;
      if (BLOCK * (b + 1) > store.num_samples) return 1'b0;
      if (mode == LOST) begin
        block++;
        return 1'b1;
      end
      return run_block(final_mode);
    endfunction

    function void progress(bit final_mode);
      while (step(
          final_mode
      )) begin
      end
      if (final_mode) finish();
    endfunction

    // UPDATE records of a channel arrive in dump order, also after a STOP or a
    // re-task, so one that skips expected updates means those were lost
    function void match_updates(bit final_mode);
      while (update_queue.size() > 0) begin
        bit [511:0] seen = update_queue[0];
        int found = -1;
        if (mode == LOST || (unchecked_gen_valid && !gen_not_before(
                field(seen, 16, 16), unchecked_gen_limit
            ))) begin
          updates_unchecked++;
          void'(update_queue.pop_front());
          continue;
        end
        foreach (expected_update_queue[k]) begin
          if (field(
                  expected_update_queue[k], 64, 48
              ) == field(
                  seen, 64, 48
              ) && field(
                  expected_update_queue[k], 16, 16
              ) == field(
                  seen, 16, 16
              )) begin
            found = k;
            break;
          end
        end
        if (found < 0) begin
          if (!final_mode && (expected_update_queue.size() == 0 || field(
                  seen, 64, 48
              ) > field(
                  expected_update_queue[$], 64, 48
              )))
            return;
          store.fail($sformatf("%s: no dump of the model uses it", record_name(seen)));
          void'(update_queue.pop_front());
          continue;
        end
        for (int k = 0; k < found; k++) begin
          store.lose(update_name(expected_update_queue[0]));
          void'(expected_update_queue.pop_front());
        end
        updates_checked++;
        void'(check_update(expected_update_queue[0], seen));
        void'(expected_update_queue.pop_front());
        void'(update_queue.pop_front());
      end
      if (final_mode) begin
        foreach (expected_update_queue[k])
        if (store.required(field(expected_update_queue[k], 64, 48) / BLOCK))
          store.lose(update_name(expected_update_queue[k]));
        expected_update_queue.delete();
      end
    endfunction

    static function bit [63:0] update_key(bit [511:0] rec);
      return {rec[31:16], rec[111:64]};
    endfunction

    function string update_name(bit [511:0] rec);
      return
          $sformatf("UPDATE ch %0d gen %0d t %0d", index, field(rec, 16, 16), field(rec, 64, 48));
    endfunction

    function void finish();
      match_updates(1'b1);
      match_sync(1'b1);
      foreach (latches[n])
      if (mode == RUN && block > must_block(
              latches[n].ack_time
          ) && store.required(
              must_block(latches[n].ack_time)
          ))
        store.fail($sformatf("LATCH id %0d: no record for ch %0d", latches[n].id, index));
      foreach (dump_queue[n])
      if (mode == LOST) dumps_unchecked++;
      else store.fail($sformatf("%s: not expected by the model", record_name(dump_queue[n])));
      foreach (swap_queue[n])
      if (mode != LOST)
        store.fail($sformatf("%s: not expected by the model", record_name(swap_queue[n])));
      foreach (latch_queue[n])
      if (mode != LOST)
        store.fail($sformatf("%s: not expected by the model", record_name(latch_queue[n])));
      dump_queue.delete();
      swap_queue.delete();
      latch_queue.delete();
      update_queue.delete();
    endfunction

    // Secondary code synchronization

    // Blocks from the last prompt of a job to its result at the manager: the correlation at
    // one pool word a clock, a block for the prompt to leave the correlator and two of margin
    function longint unsigned sync_latency_blocks();
      longint unsigned clocks = longint'((sync_len + 15) / 16) * (sync_len + 16) + 2 * 64;
      return clocks / BLOCK_CLOCKS + 3;
    endfunction

    // Step 1: the restart shadow, under the next-code-epoch condition
    function void start_sync(ppy_model_cmd cmd);
      sync_cmd = cmd;
      sync_slot = cmd.args[1][9:0];
      sync_len = cmd.args[1][26:16];
      sync_k = cmd.args[1][30:28];
      sync_follow = st.active;
      sync_follow.tcoh = cmd.args[5][7:0];
      sync_follow.pll_bw = cmd.args[5][15:8];
      sync_follow.fll_bw = cmd.args[5][23:16];
      sync_follow.dll_bw = cmd.args[5][31:24];
      sync_follow.tcoh_samples = cmd.args[5][7:0] * code_len * samples_per_chip;
      sync_count = 0;
      sync_wipe_waiting = 1'b0;
      shadow = st.active;
      shadow_kind = SHADOW_RESTART;
      shadow_first = first_shadow_block(cmd);
      shadow_must = must_block(cmd.ack_time);
      st.shadow_pending = 1'b1;
      sync_state = SYNC_RESTART;
      store.note($sformatf(
                 "ch %0d: SYNC id %0d, %0d bits from slot %0d, K %0d",
                 index,
                 cmd.id,
                 sync_len,
                 sync_slot,
                 sync_k
                 ));
    endfunction

    // Step 3: the wipe shadow, once the result is in and the shadow is free
    function void arm_wipe(longint unsigned first);
      shadow = st.active;
      shadow.tcoh = sync_follow.tcoh;
      shadow.pll_bw = sync_follow.pll_bw;
      shadow.fll_bw = sync_follow.fll_bw;
      shadow.dll_bw = sync_follow.dll_bw;
      shadow.tcoh_samples = sync_follow.tcoh_samples;
      shadow_kind = SHADOW_WIPE;
      shadow_advance = sync_delay;
      shadow_first = first;
      shadow_must = sync_last_time / BLOCK + sync_latency_blocks();
      if (shadow_must < first) shadow_must = first;
      st.shadow_pending = 1'b1;
      sync_state = SYNC_WIPE;
      sync_wipe_waiting = 1'b0;
      store.note($sformatf("ch %0d: wipe shadow from block %0d, advance %0d", index, first,
                           shadow_advance));
    endfunction

    // After a committed swap of block b
    function void sync_after_swap(shadow_kind_e kind, int unsigned generation,
                                  longint unsigned swap_time, longint unsigned b);
      case (kind)
        SHADOW_RESTART: begin
          sync_state = SYNC_ACCUMULATE;
          sync_generation = generation;
          sync_restart_time = swap_time;
          sync_count = 0;
        end
        SHADOW_WIPE: begin
          sync_state = SYNC_NONE;
          sync_wipe_time = swap_time;
          sync_wiped_once = 1'b1;
        end
        default: if (sync_wipe_waiting) arm_wipe(b + 1);
      endcase
    endfunction

    // Step 2: the prompt of every period from the restart on, taken from the model's own dumps
    function void sync_prompt(bit [511:0] dump, longint unsigned b);
      int prompt_i = int'(signed'(32'(field(dump, 256, 32))));
      int scaled = prompt_i >>> 8;
      int unsigned entry;
      if (sync_state != SYNC_ACCUMULATE || sync_count >= sync_k * sync_len) return;
      if (sync_count == 0 && field(dump, 16, 16) != sync_generation) return;
      if (scaled > 32767) scaled = 32767;
      if (scaled < -32768) scaled = -32768;
      entry = sync_count % sync_len;
      if (sync_count < sync_len) sync_sums[entry] = scaled;
      else sync_sums[entry] += scaled;
      if (sync_count == 0) sync_first_time = field(dump, 64, 48);
      sync_count++;
      if (sync_count == sync_k * sync_len) begin
        sync_last_time = field(dump, 64, 48);
        finish_job(b);
      end
    endfunction

    // Correlation at every delay and the peak pick of the Secondary sync section
    function void finish_job(longint unsigned b);
      longint peak = 0;
      longint second = 0;
      bit [511:0] rec;
      sync_delay = 0;
      sync_polarity = 1'b0;
      for (int delay = 0; delay < sync_len; delay++) begin
        longint r = 0;
        longint m;
        for (int j = 0; j < sync_len; j++)
        if (store.secondary_bit(sync_slot, (j + delay) % sync_len)) r -= sync_sums[j];
        else r += sync_sums[j];
        m = r < 0 ? -r : r;
        if (m > peak) begin
          second = peak;
          peak = m;
          sync_delay = delay;
          sync_polarity = r < 0;
        end else if (m > second) second = m;
      end
      rec = make_header(REC_SYNC, index, 0, sync_first_time, 0);
      rec = put_field(rec, 128, 11, sync_delay);
      rec = put_field(rec, 144, 1, sync_polarity);
      rec = put_field(rec, 152, 8, task_number);
      rec = put_field(rec, 192, 32, peak);
      rec = put_field(rec, 256, 32, second);
      sync_expected.push_back(rec);
      sync_optional.push_back(1'b0);
      sync_jobs++;
      store.note($sformatf(
                 "ch %0d: sync job ends at %0d, delay %0d polarity %0d peak %0d second %0d",
                 index,
                 sync_last_time,
                 sync_delay,
                 sync_polarity,
                 peak,
                 second
                 ));
      if (st.shadow_pending) sync_wipe_waiting = 1'b1;
      else arm_wipe(b + 1);
      match_sync(1'b0);
    endfunction

    // STOP or TRK cancels the job when the channel manager executes it. A job that ended well
    // before that has its result, one that ended around it may have, and one that ends after
    // it has none.
    function void cancel_sync(ppy_model_cmd cmd);
      if (sync_state == SYNC_NONE) return;
      if (sync_count == sync_k * sync_len && sync_expected.size() > 0) begin
        longint unsigned formed = sync_last_time + BLOCK * sync_latency_blocks();
        if (sync_last_time > cmd.ack_time + TIME_SLACK + BLOCK) begin
          void'(sync_expected.pop_back());
          void'(sync_optional.pop_back());
          sync_jobs--;
        end else if (cmd.push_time <= formed) sync_optional[$] = 1'b1;
      end
      sync_state = SYNC_NONE;
      sync_wipe_waiting = 1'b0;
    endfunction

    function bit check_sync_record(bit [511:0] expected, bit [511:0] seen);
      string names[$] = '{
          "type",
          "channel",
          "generation",
          "sample time",
          "flags",
          "delay",
          "polarity",
          "task number",
          "peak",
          "second peak"
      };
      int lows[$] = '{0, 8, 16, 64, 112, 128, 144, 152, 192, 256};
      int widths[$] = '{8, 8, 16, 48, 16, 11, 1, 8, 32, 32};
      return store.compare(expected, seen, names, lows, widths);
    endfunction

    // SYNC records leave the sync unit in job order, with no order against channel records
    function void match_sync(bit final_mode);
      while (sync_queue.size() > 0 && sync_expected.size() > 0) begin
        if (store.dropped_allowance > 0 && field(
                sync_queue[0], 64, 48
            ) != field(
                sync_expected[0], 64, 48
            )) begin
          if (!sync_optional[0])
            store.lose($sformatf("SYNC ch %0d t %0d", index, field(sync_expected[0], 64, 48)));
          void'(sync_expected.pop_front());
          void'(sync_optional.pop_front());
          continue;
        end
        if (sync_optional[0] && field(
                sync_queue[0], 64, 48
            ) != field(
                sync_expected[0], 64, 48
            )) begin
          void'(sync_expected.pop_front());
          void'(sync_optional.pop_front());
          continue;
        end
        void'(check_sync_record(sync_expected[0], sync_queue[0]));
        syncs_checked++;
        void'(sync_expected.pop_front());
        void'(sync_optional.pop_front());
        void'(sync_queue.pop_front());
      end
      if (!final_mode) return;
      foreach (sync_expected[n])
      if (!sync_optional[n])
        store.lose($sformatf("SYNC ch %0d t %0d", index, field(sync_expected[n], 64, 48)));
      foreach (sync_queue[n])
      store.fail($sformatf("%s: no sync job of the model ended with it", record_name(sync_queue[n])
                 ));
      sync_expected.delete();
      sync_optional.delete();
      sync_queue.delete();
    endfunction

    // A sync-related rejection must match what the channel was doing when it was checked. The
    // model has run every block that ended before the acknowledgment, so only the last swap
    // can lie on either side of the check.
    function void check_sync_rejection(ppy_model_cmd cmd);
      bit near_restart = sync_state == SYNC_ACCUMULATE &&
          !swap_surely_seen(sync_restart_time / BLOCK, cmd.ack_time);
      bit near_wipe = sync_wiped_once && !swap_surely_seen(sync_wipe_time / BLOCK, cmd.ack_time);
      bit syncing = sync_state != SYNC_NONE || near_wipe;
      bit plausible = 1'b1;
      case (cmd.opcode)
        OP_RECFG:
        case (cmd.status)
          ACK_BUSY:
          plausible = sync_state inside {SYNC_RESTART, SYNC_WIPE} || near_restart || near_wipe;
          ACK_SYNC_TCOH: plausible = syncing;
          ACK_NOT_WIPED: plausible = !st.sec_wipe || near_wipe;
          default: ;
        endcase
        OP_SYNC:
        case (cmd.status)
          ACK_BUSY: plausible = st.shadow_pending || cmd.args[1][26:16] > 128;
          ACK_BAD_STATE: plausible = syncing || mode != RUN;
          ACK_SYNC_TCOH: plausible = st.active.tcoh != 1 || st.shadow_pending;
          default: ;
        endcase
        default: ;
      endcase
      if (!plausible)
        store.fail($sformatf(
                   "%s id %0d ch %0d: status %s while the channel %s",
                   cmd.opcode == OP_SYNC ? "SYNC" : "RECFG",
                   cmd.id,
                   index,
                   status_text(
                       cmd.status
                   ),
                   sync_state == SYNC_NONE ? (st.sec_wipe ? "tracks with its code wiped" :
                             "tracks") : $sformatf(
                       "syncs (%s)", sync_state.name()
                   )
                   ));
    endfunction

    // Replica, epochs and the code state at the next block, with this block's words. A swap of
    // the secondary settings at epoch change_at restarts the secondary index there.
    function void generate_replica(
        ppy_model_track_state s, output int unsigned next_frac, output int unsigned next_chip,
        output int unsigned next_mask, output int unsigned next_sec, output bit next_epoch,
        output bit next_sec_epoch, input int change_at = -1, bit new_wipe = 1'b0,
        bit new_polarity = 1'b0, int unsigned new_slot = 0, int unsigned new_len = 0);
      bit sec_wipe = s.sec_wipe;
      bit sec_polarity = s.sec_polarity;
      int unsigned sec_slot = s.sec_slot;
      int unsigned sec_len = s.sec_len;
      int unsigned frac = s.code_frac;
      int unsigned chip = s.chip;
      int unsigned mask_index = s.mask_index;
      int unsigned sec_index = s.sec_index;
      int unsigned rate = s.code_word;
      bit epoch = s.start_epoch;
      bit sec_epoch = s.start_sec_epoch;
      int unsigned word_base = code_slot * PRIMARY_SLOT_CHIPS;

      for (int n = 0; n < HISTORY; n++) replica[n] = s.history[n];
      for (int j = 0; j < BLOCK + HISTORY; j++) begin
        bit [32:0] sum;
        bit code_bit;
        bit sub;
        int unsigned bit_index;
        if (j > 0) begin
          sum = {1'b0, frac} + {1'b0, rate};
          frac = sum[31:0];
          epoch = 1'b0;
          sec_epoch = 1'b0;
          if (sum[32]) begin
            chip++;
            mask_index = (mask_index == 32) ? 0 : mask_index + 1;
            if (chip >= code_len) begin
              chip = 0;
              mask_index = 0;
              epoch = 1'b1;
              sec_index++;
              if (sec_len != 0 ? sec_index >= sec_len : sec_index >= (1 << SEC_LEN_W)) begin
                sec_index = 0;
                sec_epoch = 1'b1;
              end
            end
          end
        end
        if (j == change_at) begin
          sec_wipe = new_wipe;
          sec_polarity = new_polarity;
          sec_slot = new_slot;
          sec_len = new_len;
          sec_index = 0;
          sec_epoch = 1'b0;
        end
        if (j == BLOCK) begin
          next_frac = frac;
          next_chip = chip;
          next_mask = mask_index;
          next_sec = sec_index;
          next_epoch = epoch;
          next_sec_epoch = sec_epoch;
        end
        if (j < BLOCK) begin
          epoch_flag[j] = epoch;
          sec_epoch_flag[j] = sec_epoch && sec_wipe;
          epoch_sec_index[j] = sec_index;
        end

        bit_index = word_base + chip;
        code_bit  = store.primary[(bit_index>>6)%PRIMARY_WORDS][bit_index&63];
        case (modulation)
          1: sub = frac[31];
          2: begin
            bit [11:0] scaled = 12 * frac[31:24];
            sub = boc_mask[mask_index] ? scaled[8] : frac[31];
          end
          default: sub = 1'b0;
        endcase
        if (sec_wipe) code_bit ^= store.secondary_bit(sec_slot, sec_index) ^ sec_polarity;
        replica[HISTORY+j] = code_bit ^ sub;
      end
    endfunction

    function bit [511:0] make_dump(ppy_model_track_state s, longint unsigned epoch_time,
                                   bit truncated, int unsigned carrier_word,
                                   int unsigned code_word);
      int unsigned flags = 0;
      bit [511:0] rec;
      flags[FLAG_FIRST_OF_GEN] = s.first_of_gen;
      flags[FLAG_TRUNCATED] = truncated;
      flags[FLAG_GAP] = s.gap_pending;
      flags[FLAG_WIPED] = s.sec_wipe;
      flags[FLAG_FIRST_OF_TASK] = s.first_of_task;
      flags[FLAG_LOOP_SKIPPED] = truncated;
      rec = make_header(REC_DUMP, index, s.generation, epoch_time, flags);
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        rec = put_field(rec, 128 + 64 * tap, 32, s.sum_i[tap]);
        rec = put_field(rec, 160 + 64 * tap, 32, s.sum_q[tap]);
      end
      rec = put_field(rec, 448, 32, carrier_word);
      rec = put_field(rec, 480, 32, code_word);
      return rec;
    endfunction

    function bit check_dump(bit [511:0] expected, bit [511:0] seen);
      string names[$] = '{
          "type",
          "channel",
          "generation",
          "sample time",
          "flags",
          "very early I",
          "very early Q",
          "early I",
          "early Q",
          "prompt I",
          "prompt Q",
          "late I",
          "late Q",
          "very late I",
          "very late Q",
          "carrier word",
          "code rate"
      };
      int lows[$] = '{
          0,
          8,
          16,
          64,
          112,
          128,
          160,
          192,
          224,
          256,
          288,
          320,
          352,
          384,
          416,
          448,
          480
      };
      int widths[$] = '{8, 8, 16, 48, 16, 32, 32, 32, 32, 32, 32, 32, 32, 32, 32, 32, 32};
      return store.compare(expected, seen, names, lows, widths);
    endfunction

    function void check_latch(bit [511:0] seen, ppy_model_track_state s, int unsigned gen_pre,
                              int unsigned count_pre, int unsigned gen_post,
                              int unsigned count_post, ppy_model_cmd cmd);
      bit [511:0] expected = make_header(REC_LATCH, index, gen_pre, BLOCK * block, 0);
      string names[$] = '{
          "type",
          "channel",
          "sample time",
          "carrier phase",
          "cycle count",
          "code fraction",
          "chip",
          "carrier word",
          "code rate"
      };
      int lows[$] = '{0, 8, 64, 128, 160, 192, 224, 256, 288};
      int widths[$] = '{8, 8, 48, 32, 32, 32, 14, 32, 32};
      longint unsigned count_seen = field(seen, 320, 8);
      longint unsigned gen_seen = field(seen, 16, 16);
      expected = put_field(expected, 128, 64, s.phase);
      expected = put_field(expected, 192, 32, s.code_frac);
      expected = put_field(expected, 224, 14, s.chip);
      expected = put_field(expected, 240, 11, s.sec_index);
      expected = put_field(expected, 256, 32, s.carrier_word);
      expected = put_field(expected, 288, 32, s.code_word);
      latches_checked++;
      if (!store.compare(expected, seen, names, lows, widths)) return;
      if (s.sec_wipe && field(seen, 240, 11) != s.sec_index)
        store.fail($sformatf(
                   "%s: secondary index expected %0d seen %0d",
                   record_name(
                       seen
                   ),
                   s.sec_index,
                   field(
                       seen, 240, 11
                   )
                   ));

      // An epoch on the latched sample is not counted, and a swap there is not yet in force
      if (gen_seen != gen_pre || count_seen != (count_pre & 8'hFF))
        store.fail($sformatf(
                   "%s: generation and period count expected %0d/%0d seen %0d/%0d (%0d/%0d after \
the latched sample)",
                   record_name(
                       seen
                   ),
                   gen_pre,
                   count_pre,
                   gen_seen,
                   count_seen,
                   gen_post,
                   count_post
                   ));
    endfunction

    function void check_swap(bit [511:0] seen, int unsigned new_gen, longint unsigned epoch_time,
                             bit at_sec);
      bit [511:0] expected = make_header(REC_SWAP, index, new_gen, epoch_time, 0);
      string names[$] = '{
          "type",
          "channel",
          "generation",
          "sample time",
          "shadow version",
          "secondary-epoch condition"
      };
      int lows[$] = '{0, 8, 16, 64, 128, 132};
      int widths[$] = '{8, 8, 16, 48, 4, 1};
      if (version_unknown) begin
        shadow_version  = field(seen, 128, 4);
        version_unknown = 1'b0;
      end
      expected = put_field(expected, 128, 4, shadow_version);
      expected = put_field(expected, 132, 1, at_sec);
      swaps_checked++;
      void'(store.compare(expected, seen, names, lows, widths));
    endfunction

    // Runs one block of a tracking channel; nothing is committed unless every
    // record the block needs has been read
    function bit run_block(bit final_mode);
      longint unsigned b = block;
      longint unsigned block_start = BLOCK * b;
      ppy_model_track_state s = st.copy();
      ppy_model_loop_state ls = loop_st.copy();
      string deferred[$];
      int taken = 0;
      longint unsigned swap_time = 0;
      int unsigned swap_gen = 0;
      int swap_at = -1;
      bit swap_consumed = 1'b0;
      bit swap_lost = 1'b0;
      bit [511:0] expected_dumps[$];
      due_update_t next_due[$];
      ppy_model_cmd latch_cmd = null;
      ppy_model_track_state latch_view = null;
      int latch_absent = 0;
      int unsigned latch_gen_post;
      int unsigned latch_count_post;
      int unsigned next_frac, next_chip, next_mask, next_sec;
      bit next_epoch, next_sec_epoch;
      int unsigned carrier_word;
      int unsigned code_word;
      int unsigned d1, d2;

      // words for this block from the updates of the previous one
      if (updates_due.size() > 0 && !loops.defined()) begin
        mode = LOST;
        tasks_lost++;
        store.note($sformatf("ch %0d: no loop model, words after block %0d unknown", index, b - 1));
        return 1'b1;
      end
      foreach (updates_due[n]) begin
        s.carrier_word = updates_due[n].carrier_word;
        s.code_word = updates_due[n].code_word;
      end

      // latch on the first sample of this block
      //
      // A LATCH accepted while an earlier one still waits for its block adds nothing, so one
      // record at a block can stand for several commands. A command's record may therefore lie
      // at any block of its window, and covered commands stay open until their window closes.
      begin
        ppy_model_cmd open_cmds[$];
        foreach (latches_covered[n])
        if (b >= first_block(
                latches_covered[n].push_time
            ) && b <= must_block(
                latches_covered[n].ack_time
            ))
          open_cmds.push_back(latches_covered[n]);
        foreach (latches[n])
        if (b >= first_block(latches[n].push_time)) open_cmds.push_back(latches[n]);
        if (open_cmds.size() > 0) begin
          if (latch_queue.size() == 0) begin
            if (!final_mode && !store.lost_before(b)) return 1'b0;
            latch_absent = 1;
          end else begin
            longint unsigned t = field(latch_queue[0], 64, 48);
            if (t == block_start) begin
              latch_cmd = open_cmds[0];
            end else if (t < block_start || t % BLOCK != 0) begin
              store.fail($sformatf(
                         "%s: LATCH id %0d expected on a block start from %0d",
                         record_name(
                             latch_queue[0]
                         ),
                         open_cmds[0].id,
                         BLOCK * first_block(
                             open_cmds[0].push_time
                         )
                         ));
              void'(latch_queue.pop_front());
              latch_absent = 2;
            end else begin
              latch_absent = 2;
            end
          end
        end
      end

      generate_replica(s, next_frac, next_chip, next_mask, next_sec, next_epoch, next_sec_epoch);

      // swap on the first qualifying epoch of the block
      if (s.shadow_pending && b >= shadow_first) begin
        int first_qualifying = -1;
        for (int j = 0; j < BLOCK; j++) begin
          bit qualifies;
          case (shadow_kind)
            SHADOW_WIPE:
            qualifies = epoch_flag[j] && (epoch_sec_index[j] + shadow_advance) % sync_len == 0;
            SHADOW_RESTART: qualifies = epoch_flag[j];
            default: qualifies = shadow_at_sec ? sec_epoch_flag[j] : epoch_flag[j];
          endcase
          if (qualifies) begin
            first_qualifying = j;
            break;
          end
        end
        if (first_qualifying >= 0) begin
          longint unsigned epoch_time = block_start + first_qualifying;
          if (swap_queue.size() == 0) begin
            int dropped;
            if (!final_mode && !store.lost_before(b)) return 1'b0;
            dropped = swap_record_dropped(b, epoch_time, s.generation, final_mode);
            if (dropped < 0) return 1'b0;
            if (dropped > 0) begin
              swap_at = first_qualifying;
              swap_lost = store.required(b);
            end else if (b >= shadow_must && store.required(b))
              store.fail($sformatf(
                         "ch %0d: no SWAP for the %s shadow at epoch %0d",
                         index,
                         shadow_kind.name(),
                         epoch_time
                         ));
          end else begin
            longint unsigned t = field(swap_queue[0], 64, 48);
            if (t == block_start + first_qualifying) begin
              swap_at = first_qualifying;
              swap_consumed = 1'b1;
            end else if (t > epoch_time && store.dropped_allowance > 0 &&
                         swap_record_dropped(b, epoch_time, s.generation, 1'b1) > 0) begin
              // a later SWAP two generations on shows that this one was dropped
              swap_at = first_qualifying;
              swap_lost = 1'b1;
            end else if (t < block_start + first_qualifying) begin
              store.fail(
                  $sformatf(
                  "%s: not a qualifying epoch at or after block %0d", record_name(swap_queue[0]), b
                  ));
              void'(swap_queue.pop_front());
            end else if (b >= shadow_must) begin
              deferred.push_back($sformatf(
                                 "%s: the %s shadow should have applied at %0d",
                                 record_name(
                                     swap_queue[0]
                                 ),
                                 shadow_kind.name(),
                                 block_start + first_qualifying
                                 ));
            end
          end
        end
      end

      if (swap_at >= 0)
        store.note($sformatf("ch %0d: %s swap at %0d%s", index, shadow_kind.name(),
                             block_start + swap_at, swap_consumed ? "" : ", its record lost"));

      // the restart and the wipe move the secondary index from their epoch on
      if (swap_at >= 0 && shadow_kind == SHADOW_RESTART)
        generate_replica(s, next_frac, next_chip, next_mask, next_sec, next_epoch, next_sec_epoch,
                         swap_at, 1'b0, 1'b0, sync_slot, sync_len);
      else if (swap_at >= 0 && shadow_kind == SHADOW_WIPE)
        generate_replica(s, next_frac, next_chip, next_mask, next_sec, next_epoch, next_sec_epoch,
                         swap_at, 1'b1, sync_polarity, sync_slot, sync_len);

      if (store.gap_block(b)) s.gap_pending = 1'b1;
      carrier_word = s.carrier_word;
      code_word = s.code_word;
      d1 = s.active.d1;
      d2 = s.active.d2;
      latch_gen_post = s.generation;
      latch_count_post = s.period_count;
      if (latch_cmd != null) latch_view = s.copy();

      // per-sample correlation
      begin
        int unsigned phase_low = s.phase[31:0];
        longint unsigned start_offset = block_start;
        int sum_i[NUM_TAPS];
        int sum_q[NUM_TAPS];
        bit accumulating = s.accumulating;
        sum_i = s.sum_i;
        sum_q = s.sum_q;
        for (int j = 0; j < BLOCK; j++) begin
          if (epoch_flag[j]) begin
            bit closes;
            longint unsigned epoch_time = start_offset + j;
            int unsigned last_carrier = (j == 0) ? s.prev_carrier_word : carrier_word;
            int unsigned last_code = (j == 0) ? s.prev_code_word : code_word;
            if (accumulating) begin
              s.period_count++;
              closes = s.period_count >= s.active.tcoh;
              if (closes || j == swap_at) begin
                bit [511:0] rec;
                s.sum_i = sum_i;
                s.sum_q = sum_q;
                rec = make_dump(s, epoch_time, !closes, last_carrier, last_code);
                expected_dumps.push_back(rec);
                // truncated dumps update too, with zero discriminators
                begin
                  due_update_t due;
                  due.epoch = epoch_time;
                  due.generation = s.generation;
                  due.effective_block = b + 1;
                  due.settings = s.active;
                  due.next_samples = (j == swap_at) ? shadow.tcoh_samples : s.active.tcoh_samples;
                  due.task_id = task_number;
                  due.record = rec;
                  next_due.push_back(due);
                end
                s.first_of_gen  = 1'b0;
                s.first_of_task = 1'b0;
                s.gap_pending   = 1'b0;
                s.period_count  = 0;
                foreach (sum_i[tap]) begin
                  sum_i[tap] = 0;
                  sum_q[tap] = 0;
                end
              end
            end else begin
              accumulating   = 1'b1;
              s.period_count = 0;
            end
            if (j == swap_at) begin
              s.generation = (s.generation + 1) & GEN_MASK;
              s.active = shadow;
              s.shadow_pending = 1'b0;
              if (shadow_kind != SHADOW_RECFG) begin
                s.sec_wipe = shadow_kind == SHADOW_WIPE;
                s.sec_polarity = shadow_kind == SHADOW_WIPE ? sync_polarity : 1'b0;
                s.sec_slot = sync_slot;
                s.sec_len = sync_len;
              end
              s.first_of_gen = 1'b1;
              s.period_count = 0;
              d1 = s.active.d1;
              d2 = s.active.d2;
              swap_gen = s.generation;
              swap_time = epoch_time;
            end
            if (j == 0) begin
              latch_gen_post   = s.generation;
              latch_count_post = s.period_count;
            end
          end

          if (accumulating) begin
            int pair = store.wipe_table[(phase_low>>27)*256+store.codes[start_offset+j]];
            int wiped_i = int'(signed'(pair[15:0]));
            int wiped_q = int'(signed'(pair[31:16]));
            int center = HISTORY + j;
            if (replica[center+d2]) begin
              sum_i[TAP_VE] -= wiped_i;
              sum_q[TAP_VE] -= wiped_q;
            end else begin
              sum_i[TAP_VE] += wiped_i;
              sum_q[TAP_VE] += wiped_q;
            end
            if (replica[center+d1]) begin
              sum_i[TAP_E] -= wiped_i;
              sum_q[TAP_E] -= wiped_q;
            end else begin
              sum_i[TAP_E] += wiped_i;
              sum_q[TAP_E] += wiped_q;
            end
            if (replica[center]) begin
              sum_i[TAP_P] -= wiped_i;
              sum_q[TAP_P] -= wiped_q;
            end else begin
              sum_i[TAP_P] += wiped_i;
              sum_q[TAP_P] += wiped_q;
            end
            if (replica[center-d1]) begin
              sum_i[TAP_L] -= wiped_i;
              sum_q[TAP_L] -= wiped_q;
            end else begin
              sum_i[TAP_L] += wiped_i;
              sum_q[TAP_L] += wiped_q;
            end
            if (replica[center-d2]) begin
              sum_i[TAP_VL] -= wiped_i;
              sum_q[TAP_VL] -= wiped_q;
            end else begin
              sum_i[TAP_VL] += wiped_i;
              sum_q[TAP_VL] += wiped_q;
            end
          end
          phase_low += carrier_word;
        end
        s.sum_i = sum_i;
        s.sum_q = sum_q;
        s.accumulating = accumulating;
      end

      // every dump of the block must have been read before anything is committed
      if (dump_queue.size() < expected_dumps.size() && !final_mode && !store.lost_before(b))
        return 1'b0;

      foreach (expected_dumps[n]) begin
        if (taken < dump_queue.size() && field(dump_queue[taken], 64, 48) < BLOCK * (b + 1) &&
            !(store.dropped_allowance > 0 &&
              field(dump_queue[taken], 64, 48) > field(expected_dumps[n], 64, 48))) begin
          dumps_checked++;
          void'(check_dump(expected_dumps[n], dump_queue[taken]));
          taken++;
        end else if (store.required(b)) begin
          store.lose($sformatf(
                     "DUMP ch %0d gen %0d t %0d",
                     index,
                     field(
                         expected_dumps[n], 16, 16
                     ),
                     field(
                         expected_dumps[n], 64, 48
                     )
                     ));
        end
      end

      foreach (deferred[n]) store.fail(deferred[n]);
      if (swap_consumed)
        check_swap(swap_queue[0], swap_gen, swap_time,
                   shadow_kind == SHADOW_WIPE || (shadow_kind == SHADOW_RECFG && shadow_at_sec));
      if (latch_cmd != null)
        check_latch(latch_queue[0], latch_view, latch_view.generation, latch_view.period_count,
                    latch_gen_post, latch_count_post, latch_cmd);

      // loop updates in dump order, for the next block and the UPDATE records
      if (loops.defined()) begin
        foreach (next_due[n]) begin
          bit [511:0] expected_update;
          int unsigned loop_words[2];
          loops.update(ls, next_due[n].record, next_due[n].settings, next_due[n].next_samples,
                       next_due[n].task_id, carrier_ratio, modulation, code_len,
                       loop_words[0], loop_words[1], expected_update);
          next_due[n].carrier_word = loop_words[0];
          next_due[n].code_word = loop_words[1];
          if (update_records) expected_update_queue.push_back(expected_update);
        end
      end

      // commit
      dumps_expected += expected_dumps.size();
      for (int n = 0; n < taken; n++) void'(dump_queue.pop_front());
      if (swap_consumed) void'(swap_queue.pop_front());
      if (swap_lost) begin
        store.lose($sformatf("SWAP ch %0d gen %0d t %0d", index, swap_gen, swap_time));
        swaps_lost++;
      end
      if (latch_cmd != null) begin
        void'(latch_queue.pop_front());
        latch_records++;
      end
      commit_latches(b, latch_cmd, latch_absent);
      updates_due = next_due;

      s.phase = st.phase + BLOCK * {{32{carrier_word[31]}}, carrier_word};
      s.code_frac = next_frac;
      s.chip = next_chip;
      s.mask_index = next_mask;
      s.sec_index = next_sec;
      s.start_epoch = next_epoch;
      s.start_sec_epoch = next_sec_epoch;
      s.prev_carrier_word = carrier_word;
      s.prev_code_word = code_word;
      for (int n = 0; n < HISTORY; n++) s.history[n] = replica[BLOCK+n];
      if (swap_at >= 0) begin
        last_swap_valid = 1'b1;
        last_swap_block = b;
        gen_before_last_swap = st.generation;
      end
      st = s;
      loop_st = ls;
      if (swap_at >= 0) sync_after_swap(shadow_kind, swap_gen, swap_time, b);
      foreach (expected_dumps[n]) sync_prompt(expected_dumps[n], b);
      block++;
      blocks_run++;
      match_updates(1'b0);
      return 1'b1;
    endfunction

    // Latch commands after block b. The claimant of a record at b is done, every other open
    // command may have been merged into it or may own a later record until its window closes,
    // and an unclaimed command whose window ends at b without a record is missing.
    function void commit_latches(longint unsigned b, ppy_model_cmd claimant, int absent);
      ppy_model_cmd waiting[$];
      ppy_model_cmd covered[$];
      foreach (latches_covered[n])
      if (latches_covered[n] != claimant && b < must_block(latches_covered[n].ack_time))
        covered.push_back(latches_covered[n]);
      foreach (latches[n]) begin
        ppy_model_cmd cmd = latches[n];
        if (cmd == claimant) continue;
        if (b < first_block(cmd.push_time)) waiting.push_back(cmd);
        else if (claimant != null) begin
          if (b < must_block(cmd.ack_time)) covered.push_back(cmd);
        end else if (absent != 0 && b >= must_block(cmd.ack_time)) begin
          if (latch_optional.exists(cmd.id)) latch_optional.delete(cmd.id);
          else if (absent == 2 && store.dropped_allowance == 0)
            store.fail($sformatf(
                       "%s: LATCH id %0d should have latched ch %0d at %0d",
                       record_name(
                           latch_queue[0]
                       ),
                       cmd.id,
                       index,
                       BLOCK * b
                       ));
          else if (store.required(b)) begin
            store.lose($sformatf("LATCH ch %0d of LATCH id %0d", index, cmd.id));
            latch_records_lost++;
          end
        end else waiting.push_back(cmd);
      end
      latches = waiting;
      latches_covered = covered;
    endfunction

    function bit check_update(bit [511:0] expected, bit [511:0] seen);
      string names[$] = '{
          "type",
          "channel",
          "generation",
          "sample time",
          "flags",
          "new carrier word",
          "new code rate",
          "PLL discriminator",
          "FLL discriminator",
          "DLL discriminator",
          "effective block"
      };
      int lows[$] = '{0, 8, 16, 64, 112, 128, 160, 192, 224, 256, 320};
      int widths[$] = '{8, 8, 16, 48, 16, 32, 32, 32, 32, 32, 38};
      return store.compare(expected, seen, names, lows, widths);
    endfunction
  endclass

  // Register mirror, command checker, sequence checker and channel models
  class ppy_model;
    int num_channels;
    int num_lanes;
    ppy_model_store store;
    ppy_model_loops loops;
    ppy_model_channel channels[];

    // register mirror
    bit [1:0] ctrl;
    bit [BOC_MASK_W-1:0] boc_mask;
    int unsigned desc_cfg[NUM_DESCRIPTORS];
    int unsigned desc_chip_rate[NUM_DESCRIPTORS];
    int unsigned desc_if[NUM_DESCRIPTORS];
    int unsigned desc_ratio[NUM_DESCRIPTORS];
    int unsigned desc_subcarrier[NUM_DESCRIPTORS];
    int unsigned cmd_args[NUM_ARGS];
    int unsigned code_addr;
    int unsigned code_data_lo;
    int unsigned irq_mask;
    longint unsigned ring_base;
    int unsigned ring_size_log2;
    int unsigned ring_read;
    int unsigned ring_watermark;
    bit ring_enable;
    int unsigned snap_threshold;

    // commands by ID
    ppy_model_cmd commands[int unsigned];
    int unsigned next_cmd_id;
    int unsigned commands_pushed;
    int unsigned acks_checked;

    // command-order view of each channel for the acknowledgment checks
    bit cmd_running[];
    int unsigned cmd_len[];
    int unsigned cmd_spc[];
    int unsigned cmd_mod[];
    bit cmd_recfg_since_trk[];
    ppy_model_cmd cmd_last[];
    ppy_model_cmd cmd_sync[];
    ppy_model_cmd cmd_long_sync[];
    int unsigned cmd_tcoh[];
    int unsigned cmd_tcoh_before[];

    // sequence numbers and counts
    longint unsigned next_seq;
    longint unsigned skipped_sequence;
    int unsigned records_checked;
    int unsigned records_by_type[256];
    int unsigned overflow_records;
    int unsigned lost_acks;
    int unsigned core_resets;
    int unsigned fe_resets;

    function new(int channel_count, int lane_count);
      num_channels = channel_count;
      num_lanes = lane_count;
      store = new(num_channels);
      loops = new(store);
      channels = new[num_channels];
      foreach (channels[c]) channels[c] = new(store, loops, c);
      cmd_running = new[num_channels];
      cmd_len = new[num_channels];
      cmd_spc = new[num_channels];
      cmd_mod = new[num_channels];
      cmd_recfg_since_trk = new[num_channels];
      cmd_last = new[num_channels];
      cmd_sync = new[num_channels];
      cmd_long_sync = new[num_channels];
      cmd_tcoh = new[num_channels];
      cmd_tcoh_before = new[num_channels];
      reset_state();
    endfunction

    function void set_verbose(bit verbose);
      store.verbose = verbose;
    endfunction

    function void reset_state();
      ctrl = '0;
      boc_mask = '0;
      foreach (desc_cfg[n]) begin
        desc_cfg[n] = 0;
        desc_chip_rate[n] = 0;
        desc_if[n] = 0;
        desc_ratio[n] = 0;
        desc_subcarrier[n] = 0;
      end
      foreach (cmd_args[n]) cmd_args[n] = 0;
      code_addr = 0;
      code_data_lo = 0;
      irq_mask = 0;
      ring_base = 0;
      ring_size_log2 = 4;
      ring_read = 0;
      ring_watermark = 0;
      ring_enable = 1'b0;
      snap_threshold = 0;
      commands.delete();
      next_cmd_id = 0;
      next_seq = 0;
      store.reset_samples();
      store.clear_losses();
      skipped_sequence = 0;
      foreach (channels[c]) begin
        channels[c].reset();
        cmd_running[c] = 1'b0;
        cmd_len[c] = 0;
        cmd_spc[c] = 0;
        cmd_mod[c] = 0;
        cmd_recfg_since_trk[c] = 1'b0;
        cmd_last[c] = null;
        cmd_sync[c] = null;
        cmd_long_sync[c] = null;
        cmd_tcoh[c] = 0;
        cmd_tcoh_before[c] = 0;
      end
    endfunction

    // Register mirror
    function void write_register(int unsigned addr, int unsigned data);
      if (addr >= ADDR_DESC_BASE && addr < ADDR_DESC_BASE + NUM_DESCRIPTORS * DESC_STRIDE) begin
        int unsigned n = (addr - ADDR_DESC_BASE) / DESC_STRIDE;
        case ((addr - ADDR_DESC_BASE) % DESC_STRIDE)
          0: desc_cfg[n] = data & 32'h0000_133F;
          4: desc_chip_rate[n] = data;
          8: desc_if[n] = data;
          12: desc_ratio[n] = data;
          16: desc_subcarrier[n] = data;
          default: ;
        endcase
        return;
      end
      if (addr >= ADDR_CMD_ARG0 && addr < ADDR_CMD_ARG0 + 4 * NUM_ARGS) begin
        cmd_args[(addr-ADDR_CMD_ARG0)/4] = data;
        return;
      end
      case (addr)
        ADDR_CTRL: ctrl = data[1:0];
        ADDR_IRQ_MASK: irq_mask = data & 32'h7F;
        ADDR_RING_BASE_LO: if (!ring_enable) ring_base[31:0] = {data[31:6], 6'd0};
        ADDR_RING_BASE_HI: if (!ring_enable) ring_base[39:32] = data[7:0];
        ADDR_RING_SIZE_LOG2:
        if (!ring_enable) ring_size_log2 = data[4:0] < 4 ? 4 : (data[4:0] > 20 ? 20 : data[4:0]);
        ADDR_RING_READ: ring_read = data;
        ADDR_RING_WATERMARK: ring_watermark = data;
        ADDR_RING_CTRL: ring_enable = data[0];
        ADDR_SNAP_THRESHOLD: snap_threshold = data[15:0];
        ADDR_CODE_ADDR: code_addr = data & 32'h0001_1FFF;
        ADDR_CODE_DATA_LO: code_data_lo = data;
        ADDR_CODE_DATA_HI: begin
          bit [63:0] word = {data, code_data_lo};
          if (code_addr[16]) begin
            if (code_addr[12:0] < SECONDARY_WORDS) store.secondary[code_addr[12:0]] = word;
          end else store.primary[code_addr[12:0]] = word;
          code_addr = {code_addr[16], 3'd0, 13'(code_addr[12:0] + 1)};
        end
        ADDR_BOC_MASK_LO: boc_mask[31:0] = data;
        ADDR_BOC_MASK_HI: boc_mask[32] = data[0];
        default: ;
      endcase
    endfunction

    // Register value a read should return, for registers the model mirrors
    function bit mirrored_read(int unsigned addr, output int unsigned data);
      data = 0;
      if (addr >= ADDR_DESC_BASE && addr < ADDR_DESC_BASE + NUM_DESCRIPTORS * DESC_STRIDE) begin
        int unsigned n = (addr - ADDR_DESC_BASE) / DESC_STRIDE;
        case ((addr - ADDR_DESC_BASE) % DESC_STRIDE)
          0: data = desc_cfg[n];
          4: data = desc_chip_rate[n];
          8: data = desc_if[n];
          12: data = desc_ratio[n];
          16: data = desc_subcarrier[n];
          default: data = 0;
        endcase
        return 1'b1;
      end
      if (addr >= ADDR_CMD_ARG0 && addr < ADDR_CMD_ARG0 + 4 * NUM_ARGS) begin
        data = cmd_args[(addr-ADDR_CMD_ARG0)/4];
        return 1'b1;
      end
      case (addr)
        'h0000: data = 32'h5050_5942;
        'h0004: data = 32'h0001_0000;
        'h0008: data = {8'd0, 16'(num_lanes), 8'(num_channels)};
        ADDR_CTRL: data = ctrl;
        ADDR_IRQ_MASK: data = irq_mask;
        ADDR_RING_BASE_LO: data = ring_base[31:0];
        ADDR_RING_BASE_HI: data = ring_base[39:32];
        ADDR_RING_SIZE_LOG2: data = ring_size_log2;
        ADDR_RING_READ: data = ring_read;
        ADDR_RING_WATERMARK: data = ring_watermark;
        ADDR_RING_CTRL: data = ring_enable;
        ADDR_SNAP_THRESHOLD: data = snap_threshold;
        ADDR_CODE_ADDR: data = code_addr;
        ADDR_CODE_DATA_LO: data = code_data_lo;
        ADDR_BOC_MASK_LO: data = boc_mask[31:0];
        ADDR_BOC_MASK_HI: data = boc_mask[32];
        default: return 1'b0;
      endcase
      return 1'b1;
    endfunction

    // Ring address of record n
    function longint unsigned ring_address(longint unsigned n);
      return ring_base + 64 * (n % (64'd1 << ring_size_log2));
    endfunction

    function void push_sample(longint unsigned sample_time, bit [3:0] i_code, bit [3:0] q_code,
                              bit gap, real taken_ns = -1.0);
      store.push(sample_time, i_code, q_code, gap, ctrl[0], taken_ns);
    endfunction

    function void push_command(int unsigned cmd_id, int unsigned opcode,
                               int unsigned args[NUM_ARGS]);
      ppy_model_cmd cmd = new();
      int unsigned  desc;
      if (cmd_id != next_cmd_id)
        store.fail($sformatf("command pushed with ID %0d, %0d expected", cmd_id, next_cmd_id));
      next_cmd_id = (cmd_id + 1) & 16'hFFFF;
      commands_pushed++;
      cmd.id = cmd_id;
      cmd.opcode = opcode & 8'hFF;
      cmd.args = args;
      cmd.push_time = store.num_samples;
      desc = opcode == OP_ACQ ? args[0][18:16] : args[0][10:8];
      cmd.desc_cfg = desc_cfg[desc];
      cmd.desc_chip_rate = desc_chip_rate[desc];
      cmd.desc_if = desc_if[desc];
      cmd.desc_ratio = desc_ratio[desc];
      cmd.boc_mask = boc_mask;
      cmd.update_records = ctrl[1];
      if (commands.exists(cmd_id))
        store.fail($sformatf("command ID %0d reused before its ACK", cmd_id));
      commands[cmd_id] = cmd;

      case (cmd.opcode)
        OP_TRK, OP_RECFG, OP_STOP, OP_SYNC:
        if (cmd.channel() < num_channels) channels[cmd.channel()].cmds.push_back(cmd);
        OP_LATCH: foreach (channels[c]) channels[c].cmds.push_back(cmd);
        default: ;
      endcase
    endfunction

    function void core_reset();
      foreach (channels[c]) channels[c].progress(1'b0);
      core_resets++;
      reset_state();
    endfunction

    function void fe_reset();
      longint unsigned kept = (store.num_samples / BLOCK) * BLOCK;
      fe_resets++;
      store.num_samples = kept;
      store.gap_blocks[kept/BLOCK] = 1'b1;
    endfunction

    // Early spacing past the BOC(1,1) main lobe, or past the BOC(6,1) one for TMBOC
    static function bit boc_spacing_bad(longint unsigned d1, longint unsigned modulation,
                                        longint unsigned spc);
      return (modulation == MOD_BOC11 && 3 * d1 >= spc) ||
          (modulation == MOD_TMBOC && 12 * d1 >= spc);
    endfunction

    // Statuses the specification allows for a command, by its ordered checks
    function void allowed_statuses(ppy_model_cmd cmd, ref int unsigned allowed[$]);
      int unsigned ch = cmd.channel();
      allowed.delete();
      case (cmd.opcode)
        OP_TRK: begin
          longint unsigned spc = cmd.desc_cfg[5:0];
          longint unsigned len = cmd.args[1][13:0];
          longint unsigned slot = cmd.args[0][23:16];
          longint unsigned chip = cmd.args[2][31:18];
          longint unsigned tcoh = cmd.args[5][7:0];
          longint unsigned tcoh_samples = tcoh * len * spc;
          longint signed rate = longint'({32'd0, cmd.desc_chip_rate}) +
              ((longint'(signed'(cmd.args[3])) * longint'({32'd0, cmd.desc_ratio})) >>> 32);
          bit early_ok = 1'b0;
          bit early_bad = 1'b0;
          if (ch >= num_channels) allowed.push_back(ACK_BAD_CHANNEL);
          else if (spc == 0) allowed.push_back(ACK_BAD_DESCRIPTOR);
          else if (cmd.args[0][11]) allowed.push_back(ACK_TAG_NOT_FOUND);
          else if (len == 0 || slot * PRIMARY_SLOT_CHIPS + len > PRIMARY_BITS || chip >= len)
            allowed.push_back(ACK_BAD_CODE);
          else if (cmd.args[1][20:16] > cmd.args[1][28:24] ||
                   boc_spacing_bad(cmd.args[1][20:16], cmd.desc_cfg[9:8], spc))
            allowed.push_back(ACK_BAD_SPACING);
          else if (tcoh == 0 || tcoh_samples > MAX_TCOH_SAMPLES) allowed.push_back(ACK_BAD_TCOH);
          else if (bandwidth_too_high(cmd.args[5], tcoh_samples))
            allowed.push_back(ACK_BAD_BANDWIDTH);
          else if (rate < 1 || rate > 64'sh7FFF_FFFF || rate > longint'(len << 22))
            allowed.push_back(ACK_BAD_RATE);
          else begin
            // the start block is the hardware's choice, so a reference time
            // near the limit may pass or fail
            for (
                longint unsigned b = first_block(cmd.push_time);
                b <= must_block(cmd.ack_time) + 2;
                b++
            ) begin
              longint unsigned delta = (BLOCK * b - longint'({32'd0, cmd.args[4]})) & 64'hFFFF_FFFF;
              if (delta < 64'h8000_0000) early_ok = 1'b1;
              else early_bad = 1'b1;
            end
            if (early_ok) allowed.push_back(ACK_OK);
            if (early_bad) allowed.push_back(ACK_BAD_REF_TIME);
          end
        end

        OP_RECFG: begin
          longint unsigned tcoh = cmd.args[5][7:0];
          longint unsigned tcoh_samples = ch < num_channels ? tcoh * cmd_len[ch] * cmd_spc[ch] : 0;
          if (ch >= num_channels) allowed.push_back(ACK_BAD_CHANNEL);
          else if (!cmd_running[ch]) allowed.push_back(ACK_BAD_STATE);
          else if (cmd.args[1][20:16] > cmd.args[1][28:24] ||
                   boc_spacing_bad(cmd.args[1][20:16], cmd_mod[ch], cmd_spc[ch]))
            allowed.push_back(ACK_BAD_SPACING);
          else if (tcoh == 0 || tcoh_samples > MAX_TCOH_SAMPLES) allowed.push_back(ACK_BAD_TCOH);
          else if (bandwidth_too_high(cmd.args[5], tcoh_samples))
            allowed.push_back(ACK_BAD_BANDWIDTH);
          else if (cmd_sync[ch] != null) begin
            // Whether the channel still syncs or has its code wiped depends on timing, which
            // the channel model checks
            if (tcoh != 1) allowed.push_back(ACK_SYNC_TCOH);
            if (cmd.args[0][8]) allowed.push_back(ACK_NOT_WIPED);
            allowed.push_back(ACK_BUSY);
            allowed.push_back(ACK_OK);
            if (cmd_recfg_since_trk[ch]) allowed.push_back(ACK_OK_REPLACED);
          end else if (cmd.args[0][8]) allowed.push_back(ACK_NOT_WIPED);
          else begin
            allowed.push_back(ACK_OK);
            if (cmd_recfg_since_trk[ch]) allowed.push_back(ACK_OK_REPLACED);
          end
        end

        OP_SYNC: begin
          longint unsigned sec_slot = cmd.args[1][9:0];
          longint unsigned sec_len = cmd.args[1][26:16];
          longint unsigned k = cmd.args[1][30:28];
          longint unsigned tcoh = cmd.args[5][7:0];
          longint unsigned tcoh_samples = ch < num_channels ? tcoh * cmd_len[ch] * cmd_spc[ch] : 0;
          bit other_busy = 1'b0;
          bit other_certain = 1'b0;
          if (ch < num_channels)
            foreach (cmd_long_sync[c]) begin
              ppy_model_cmd other = cmd_long_sync[c];
              longint unsigned period;
              if (c == ch || other == null) continue;
              period = longint'(cmd_len[c]) * cmd_spc[c];
              other_busy = 1'b1;
              if (cmd.push_time < other.ack_time + longint'(other.args[1][30:28]) *
                  other.args[1][26:16] * period)
                other_certain = 1'b1;
            end
          if (ch >= num_channels) allowed.push_back(ACK_BAD_CHANNEL);
          else if (!cmd_running[ch]) allowed.push_back(ACK_BAD_STATE);
          else begin
            if (cmd_sync[ch] != null) allowed.push_back(ACK_BAD_STATE);
            if (cmd_tcoh[ch] != 1 || cmd_tcoh_before[ch] != 1) allowed.push_back(ACK_SYNC_TCOH);
            if (cmd_tcoh[ch] == 1 || cmd_tcoh_before[ch] == 1) begin
              if (sec_len < 2 || sec_len > MAX_SEC_LEN ||
                  sec_slot * SECONDARY_SLOT_BITS + sec_len > SECONDARY_WORDS * 64)
                allowed.push_back(ACK_BAD_CODE);
              else if (k < 1 || k > 7) allowed.push_back(ACK_BAD_CODE);
              else if (tcoh == 0 || tcoh_samples > MAX_TCOH_SAMPLES)
                allowed.push_back(ACK_BAD_TCOH);
              else if (bandwidth_too_high(cmd.args[5], tcoh_samples))
                allowed.push_back(ACK_BAD_BANDWIDTH);
              else begin
                if ((sec_len > 128 && other_busy) || cmd_recfg_since_trk[ch])
                  allowed.push_back(ACK_BUSY);
                if (!(sec_len > 128 && other_certain)) allowed.push_back(ACK_OK);
              end
            end
          end
        end

        OP_STOP: begin
          if (ch >= num_channels) allowed.push_back(ACK_BAD_CHANNEL);
          else if (!cmd_running[ch]) allowed.push_back(ACK_BAD_STATE);
          else allowed.push_back(ACK_OK);
        end

        OP_LATCH: allowed.push_back(ACK_OK);
        // The checks that an ACQ's fields decide; the outcome of an accepted one belongs to
        // the search scoreboard
        OP_ACQ: begin
          longint unsigned samples_per_chip = cmd.desc_cfg[5:0];
          longint unsigned spc_code = cmd.args[0][29:28];
          longint unsigned fold_code = cmd.args[0][31:30];
          longint unsigned spc = 64'd1 << spc_code;
          longint unsigned fold = 64'd1 << fold_code;
          longint unsigned len = cmd.args[1][13:0];
          longint unsigned nnc = cmd.args[1][23:16];
          longint unsigned tcoh = cmd.args[1][31:24];
          longint unsigned bin_count = cmd.args[4][7:0];
          longint unsigned window_start = cmd.args[5][13:0];
          longint unsigned window_len = cmd.args[5][29:16];
          longint unsigned slot = cmd.args[0][27:20];
          bit window = cmd.args[4][10];
          if (spc_code == 3 || fold_code == 3) allowed.push_back(ACK_BAD_SEARCH);
          else if (samples_per_chip == 0 || samples_per_chip % spc != 0)
            allowed.push_back(ACK_BAD_DESCRIPTOR);
          else if (len == 0 || slot * PRIMARY_SLOT_CHIPS + len > PRIMARY_BITS)
            allowed.push_back(ACK_BAD_CODE);
          else if (len % fold != 0 || bin_count == 0 || nnc == 0 ||
                   (cmd.args[4][8] && spc != 4) ||
                   (window && (window_start >= len || window_len == 0 || window_len > len / fold)))
            allowed.push_back(ACK_BAD_SEARCH);
          else if (tcoh == 0 || tcoh * len * spc < num_lanes + 64) allowed.push_back(ACK_BAD_TCOH);
          else if (tcoh * len * spc * nnc > MAX_SNAP_SAMPLES) allowed.push_back(ACK_BAD_SEARCH);
          else if (!acq_rates_ok(cmd, samples_per_chip / spc, spc, bin_count))
            allowed.push_back(ACK_BAD_RATE);
          else begin
            allowed.push_back(ACK_OK);
            allowed.push_back(ACK_BUSY);
            allowed.push_back(ACK_BAD_STATE);
            allowed.push_back(ACK_CAPTURE_ERROR);
            allowed.push_back(ACK_ABORTED);
          end
        end
        OP_ABORT: allowed.push_back(ACK_OK);
        default:  allowed.push_back(ACK_BAD_OPCODE);
      endcase
    endfunction

    // Every bin's Doppler word within s32, computed without wrapping, and its replica rate
    // 2^32 / spc + D x ((dop x ratio) >>> 32) within 0 to 2^33 - 1
    static function bit acq_rates_ok(ppy_model_cmd cmd, longint unsigned decimation,
                                     longint unsigned spc, longint unsigned bin_count);
      for (longint unsigned bin = 0; bin < bin_count; bin++) begin
        longint doppler = longint'(signed'(cmd.args[2])) +
            longint'(bin) * longint'(signed'(cmd.args[3]));
        longint rate;
        if (doppler < -(64'sd1 <<< 31) || doppler > (64'sd1 <<< 31) - 1) return 1'b0;
        rate = (64'sd1 <<< 32) / longint'(spc) +
            longint'(decimation) * ((doppler * longint'({32'd0, cmd.desc_ratio})) >>> 32);
        if (rate < 0 || rate > (64'sd1 <<< 33) - 1) return 1'b0;
      end
      return 1'b1;
    endfunction

    static function bit bandwidth_too_high(int unsigned arg5, longint unsigned tcoh_samples);
      return longint'(arg5[15:8]) * tcoh_samples > MAX_BW_PRODUCT ||
          longint'(arg5[23:16]) * tcoh_samples > MAX_BW_PRODUCT ||
          longint'(arg5[31:24]) * tcoh_samples > MAX_BW_PRODUCT;
    endfunction

    // An ACK dropped behind a full FIFO, found missing when a later ACK of its channel or the
    // end of the run came. The command was committed before that time. Its effect follows
    // from the statuses its checks allow, and the command-order view takes it as accepted
    // whenever it may have been.
    function void declare_lost(ppy_model_cmd cmd, longint unsigned bound);
      int unsigned allowed[$];
      bit accept = 1'b0;
      bit reject = 1'b0;
      cmd.ack_lost = 1'b1;
      cmd.ack_time = bound;
      allowed_statuses(cmd, allowed);
      foreach (allowed[n])
      if (allowed[n] inside {ACK_OK, ACK_OK_REPLACED}) accept = 1'b1;
      else reject = 1'b1;
      cmd.lost_outcome = accept && reject ? LOST_EITHER : (accept ? LOST_ACCEPTED : LOST_REJECTED);
      store.lose($sformatf("ACK of command ID %0d opcode 0x%02x", cmd.id, cmd.opcode));
      lost_acks++;
      store.note($sformatf("ACK of command ID %0d opcode 0x%02x dropped before %0d, %s", cmd.id,
                           cmd.opcode, bound, cmd.lost_outcome.name()));
      if (!accept || !(cmd.opcode inside {OP_TRK, OP_RECFG, OP_STOP, OP_SYNC}) ||
          cmd.channel() >= num_channels)
        return;
      update_command_view(cmd);
    endfunction

    function void update_command_view(ppy_model_cmd cmd);
      int unsigned ch = cmd.channel();
      case (cmd.opcode)
        OP_TRK: begin
          cmd_running[ch] = 1'b1;
          cmd_len[ch] = cmd.args[1][13:0];
          cmd_spc[ch] = cmd.desc_cfg[5:0];
          cmd_mod[ch] = cmd.desc_cfg[9:8];
          cmd_recfg_since_trk[ch] = 1'b0;
          cmd_sync[ch] = null;
          cmd_long_sync[ch] = null;
          cmd_tcoh[ch] = cmd.args[5][7:0];
          cmd_tcoh_before[ch] = cmd.args[5][7:0];
        end
        OP_STOP: begin
          cmd_running[ch] = 1'b0;
          cmd_sync[ch] = null;
          cmd_long_sync[ch] = null;
        end
        OP_RECFG: begin
          cmd_recfg_since_trk[ch] = 1'b1;
          cmd_tcoh_before[ch] = cmd_tcoh[ch];
          cmd_tcoh[ch] = cmd.args[5][7:0];
        end
        OP_SYNC: begin
          cmd_sync[ch] = cmd;
          if (cmd.args[1][26:16] > 128) cmd_long_sync[ch] = cmd;
          cmd_tcoh_before[ch] = cmd_tcoh[ch];
          cmd_tcoh[ch] = cmd.args[5][7:0];
        end
        default: ;
      endcase
    endfunction

    function void check_ack(bit [511:0] rec);
      int unsigned id = field(rec, 128, 16);
      int unsigned opcode = field(rec, 144, 8);
      int unsigned status = field(rec, 152, 8);
      int unsigned channel = field(rec, 8, 8);
      longint unsigned t = field(rec, 64, 48);
      ppy_model_cmd cmd;
      int unsigned allowed[$];
      string allowed_text = "";
      bit is_channel_cmd;

      acks_checked++;
      if (!commands.exists(id)) begin
        store.fail($sformatf(
                   "%s: ACK for command ID %0d, which was not pushed", record_name(rec), id));
        return;
      end
      cmd = commands[id];
      if (cmd.acked) begin
        store.fail($sformatf("%s: second ACK for command ID %0d", record_name(rec), id));
        return;
      end
      cmd.acked = 1'b1;
      cmd.status = status;
      cmd.ack_time = t;
      cmd.ack_gen = field(rec, 16, 16);
      cmd.start_block = field(rec, 192, 38);

      if (opcode != cmd.opcode)
        store.fail(
            $sformatf(
            "%s: opcode 0x%02x, command ID %0d was 0x%02x", record_name(rec), opcode, id, cmd.opcode
            ));
      // An ACK can carry the time of a sample in a partial block that a front-end reset
      // discarded, so the bound is the most samples taken, not the count after the reset
      if (t + TIME_SLACK < cmd.push_time || t > store.samples_reached + TIME_SLACK)
        store.fail($sformatf(
                   "%s: acknowledged at %0d, pushed at %0d with %0d samples in",
                   record_name(
                       rec
                   ),
                   t,
                   cmd.push_time,
                   store.num_samples
                   ));

      // channel field
      is_channel_cmd = cmd.opcode inside {OP_TRK, OP_RECFG, OP_STOP, OP_SYNC};
      if (is_channel_cmd && channel != cmd.channel())
        store.fail($sformatf(
                   "%s: channel %0d, command names %0d", record_name(rec), channel, cmd.channel()));
      if (cmd.opcode == OP_SYNC && channel != cmd.channel())
        store.fail($sformatf(
                   "%s: channel %0d, SYNC names %0d", record_name(rec), channel, cmd.channel()));
      if (cmd.opcode != OP_SYNC && !is_channel_cmd && channel != 0)
        store.fail(
            $sformatf(
            "%s: channel %0d in the ACK of a command of no channel", record_name(rec), channel));

      // a command that no channel executed carries generation 0
      if (status inside {ACK_BAD_OPCODE, ACK_BAD_CHANNEL, ACK_BAD_DESCRIPTOR, ACK_UNSUPPORTED} &&
          cmd.ack_gen != 0)
        store.fail($sformatf(
                   "%s: status 0x%02x with generation %0d, 0 expected",
                   record_name(
                       rec
                   ),
                   status,
                   cmd.ack_gen
                   ));

      // status by the ordered checks
      if (is_channel_cmd && cmd.channel() < num_channels) begin
        // The manager acknowledges the commands of a channel in order, so after a drop an
        // earlier ACK of the channel that is still missing was dropped. The dispatcher's own
        // rejections can overtake the manager's, so they tell nothing.
        if (!(status inside {ACK_BAD_OPCODE, ACK_BAD_CHANNEL, ACK_BAD_DESCRIPTOR}))
          foreach (channels[cmd.channel()].cmds[n]) begin
            ppy_model_cmd earlier = channels[cmd.channel()].cmds[n];
            if (earlier == cmd) break;
            if (earlier.acked || earlier.ack_lost || earlier.opcode == OP_LATCH) continue;
            if (store.dropped_allowance > 0 || skipped_sequence > 0) declare_lost(earlier, t);
            else
              store.fail($sformatf("%s: ACK of command ID %0d came before that of ID %0d to the \
same channel", record_name(rec), id, earlier.id));
          end
        cmd_last[cmd.channel()] = cmd;
      end
      allowed_statuses(cmd, allowed);
      if (!(status inside {allowed})) begin
        foreach (allowed[n]) allowed_text = {allowed_text, $sformatf(" 0x%02x", allowed[n])};
        store.fail($sformatf(
                   "%s: command ID %0d opcode 0x%02x status 0x%02x, expected%s",
                   record_name(
                       rec
                   ),
                   id,
                   cmd.opcode,
                   status,
                   allowed_text
                   ));
      end

      // start block of an accepted TRK, 0 in every other acknowledgment
      if (!(cmd.opcode == OP_TRK && cmd.accepted()) && cmd.start_block != 0)
        store.fail($sformatf(
                   "%s: start block field %0d, 0 expected for opcode 0x%02x status 0x%02x",
                   record_name(
                       rec
                   ),
                   cmd.start_block,
                   cmd.opcode,
                   status
                   ));
      if (cmd.opcode == OP_TRK && cmd.accepted() && cmd.start_block < first_block(cmd.push_time))
        store.fail($sformatf(
                   "%s: TRK start block %0d began processing before the push at %0d",
                   record_name(
                       rec
                   ),
                   cmd.start_block,
                   cmd.push_time
                   ));

      // command-order view of the channel
      if (is_channel_cmd && cmd.channel() < num_channels && cmd.accepted())
        update_command_view(cmd);

      if (cmd.opcode == OP_LATCH) foreach (channels[c]) channels[c].progress(1'b0);
      else if (is_channel_cmd && cmd.channel() < num_channels)
        channels[cmd.channel()].progress(1'b0);
    endfunction

    function void check_record(bit [511:0] record);
      int unsigned rtype = field(record, 0, 8);
      int unsigned channel = field(record, 8, 8);
      longint unsigned seq = field(record, 32, 32);

      records_checked++;
      records_by_type[rtype]++;

      // Sequence numbers count every record accepted into the FIFO. Records lost to a write
      // error leave a hole that the next OVERFLOW record must cover.
      if (seq != next_seq) begin
        longint unsigned skipped = (seq - next_seq) & 32'hFFFF_FFFF;
        if (skipped >= 64'h8000_0000)
          store.fail($sformatf("%s: sequence %0d expected", record_name(record), next_seq));
        else skipped_sequence += skipped;
      end
      next_seq = (seq + 1) & 32'hFFFF_FFFF;

      case (rtype)
        REC_ACK: check_ack(record);
        REC_DUMP, REC_UPDATE, REC_SWAP, REC_LATCH, REC_SYNC: begin
          if (channel >= num_channels)
            store.fail($sformatf("%s: channel out of range", record_name(record)));
          else begin
            if (field(record, 64, 48) > store.num_samples + TIME_SLACK)
              store.fail($sformatf(
                         "%s: sample time is ahead of the %0d samples sent",
                         record_name(
                             record
                         ),
                         store.num_samples
                         ));
            channels[channel].receive(record);
            channels[channel].progress(1'b0);
          end
        end
        REC_OVERFLOW: begin
          longint unsigned count = field(record, 128, 32);
          overflow_records++;
          if (channel != 0 || field(record, 16, 16) != 0)
            store.fail($sformatf(
                       "%s: an OVERFLOW record names no channel or generation", record_name(record)
                       ));
          if (count < skipped_sequence)
              store.fail($sformatf("%s: counts %0d dropped records, but %0d sequence numbers were \
skipped before it", record_name(record), count, skipped_sequence));
          skipped_sequence = 0;
          store.dropped_allowance += count;
        end
        default:
        store.fail($sformatf("%s: record type not produced by this release", record_name(record)));
      endcase
    endfunction

    function void final_check();
      store.final_phase = 1'b1;
      foreach (commands[id])
      if (!commands[id].acked && !commands[id].ack_lost) begin
        if (store.dropped_allowance > 0 || skipped_sequence > 0)
          declare_lost(commands[id], store.num_samples);
        else store.lose($sformatf("ACK of command ID %0d opcode 0x%02x", id, commands[id].opcode));
      end
      foreach (channels[c]) channels[c].progress(1'b1);
      if (skipped_sequence != 0)
        store.fail(
            $sformatf(
            "%0d sequence numbers skipped and no OVERFLOW record after them", skipped_sequence));
      if (store.missing > store.dropped_allowance) begin
        store.fail($sformatf(
                   "%0d expected records never read, OVERFLOW records account for %0d",
                   store.missing,
                   store.dropped_allowance
                   ));
        foreach (store.missing_names[n])
        if (n < 20) $display("ppy_model:   not read: %s", store.missing_names[n]);
      end
      store.final_phase = 1'b0;
    endfunction

    function int unsigned error_count();
      return store.errors;
    endfunction

    // LATCH records the model matched and those it expected but never read
    function int unsigned latch_records_expected();
      int unsigned count = 0;
      foreach (channels[c]) count += channels[c].latch_records + channels[c].latch_records_lost;
      return count;
    endfunction

    // Records the model expected and never saw, and drops reported by OVERFLOW records
    function int unsigned records_missing();
      return store.missing;
    endfunction

    function int unsigned swaps_inferred();
      int unsigned count = 0;
      foreach (channels[c]) count += channels[c].swaps_lost;
      return count;
    endfunction

    function int unsigned acks_lost();
      return lost_acks;
    endfunction

    function int unsigned records_reported_dropped();
      return store.dropped_allowance;
    endfunction

    function void report();
      int unsigned dumps = 0;
      int unsigned unchecked = 0;
      int unsigned swaps = 0;
      int unsigned latches = 0;
      int unsigned updates = 0;
      int unsigned blocks = 0;
      int unsigned tasks = 0;
      int unsigned lost = 0;
      int unsigned jobs = 0;
      int unsigned syncs = 0;
      foreach (channels[c]) begin
        dumps += channels[c].dumps_checked;
        unchecked += channels[c].dumps_unchecked + channels[c].updates_unchecked;
        swaps += channels[c].swaps_checked;
        latches += channels[c].latches_checked;
        updates += channels[c].updates_checked;
        blocks += channels[c].blocks_run;
        tasks += channels[c].tasks_started;
        lost += channels[c].tasks_lost;
        jobs += channels[c].sync_jobs;
        syncs += channels[c].syncs_checked;
      end
      $display("ppy_model: totals since construction, %0d core resets", core_resets);
      $display("ppy_model: %0d records in sequence, %0d ACKs checked against %0d commands",
               records_checked, acks_checked, commands_pushed);
      $display("ppy_model: %0d DUMPs bit-exact, %0d SWAPs, %0d LATCHes, %0d UPDATEs", dumps, swaps,
               latches, updates);
      $display("ppy_model: %0d channel blocks simulated over %0d samples, %0d tasks", blocks,
               store.num_samples, tasks);
      if (jobs != 0 || syncs != 0)
        $display("ppy_model: %0d sync jobs ended, %0d SYNC records bit-exact", jobs, syncs);
      if (lost != 0 || unchecked != 0)
          $display("ppy_model: %0d tasks left unchecked after words became unknown, %0d records \
skipped", lost, unchecked);
      if (overflow_records != 0 || store.missing != 0)
        $display(
            "ppy_model: %0d OVERFLOW records report %0d drops, %0d expected records not read",
            overflow_records,
            store.dropped_allowance,
            store.missing
        );
      if (lost_acks != 0 || swaps_inferred() != 0)
        $display("ppy_model: %0d ACKs and %0d SWAPs dropped, the channels followed across them",
                 lost_acks, swaps_inferred());
      if (loops.defined()) $display("ppy_model: loop model loaded from %s", loops.table_path);
      else $display("ppy_model: no loop model, UPDATE records checked for header and block only");
      $display("ppy_model: %0d errors", store.errors);
    endfunction
  endclass

endpackage
