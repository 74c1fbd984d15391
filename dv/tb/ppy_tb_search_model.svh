// Search reference model: snapshot writer, main passes, peak list, post-passes and handoff

// One ACQ as pushed, with the descriptor it names
class ppy_tb_acq_config;
  int unsigned tag;
  int unsigned descriptor;
  int unsigned slot;
  int unsigned spc_code;
  int unsigned fold_code;
  int unsigned len;
  int unsigned nnc;
  int unsigned tcoh;
  bit [31:0] first_doppler;
  bit [31:0] step;
  int unsigned bin_count;
  bit sideband;
  bit reuse;
  bit window;
  int unsigned window_start;
  int unsigned window_len;

  int unsigned samples_per_chip;
  int unsigned modulation;
  bit [31:0] chip_rate;
  bit [31:0] if_word;
  bit [31:0] ratio;
  bit [31:0] subcarrier;

  function void decode(bit [31:0] args[6]);
    tag = args[0][15:0];
    descriptor = args[0][18:16];
    slot = args[0][27:20];
    spc_code = args[0][29:28];
    fold_code = args[0][31:30];
    len = args[1][13:0];
    nnc = args[1][23:16];
    tcoh = args[1][31:24];
    first_doppler = args[2];
    step = args[3];
    bin_count = args[4][7:0];
    sideband = args[4][8];
    reuse = args[4][9];
    window = args[4][10];
    window_start = args[5][13:0];
    window_len = args[5][29:16];
  endfunction

  function void take_descriptor(ppy_model model);
    samples_per_chip = model.desc_cfg[descriptor][5:0];
    modulation = model.desc_cfg[descriptor][9:8];
    chip_rate = model.desc_chip_rate[descriptor];
    if_word = model.desc_if[descriptor];
    ratio = model.desc_ratio[descriptor];
    subcarrier = model.desc_subcarrier[descriptor];
  endfunction

  function int unsigned spc();
    return 1 << spc_code;
  endfunction

  function int unsigned fold();
    return 1 << fold_code;
  endfunction

  function int unsigned decimation();
    return samples_per_chip / spc();
  endfunction

  function longint unsigned coherent_samples();
    return longint'(tcoh) * len * spc();
  endfunction

  function longint unsigned snapshot_samples();
    return coherent_samples() * nnc;
  endfunction

  function int unsigned folded_phases();
    return len * spc() / fold();
  endfunction

  function int unsigned first_phase();
    return window ? window_start * spc() : 0;
  endfunction

  // Lane index of the first lane, the window start reduced modulo the folded phases
  function int unsigned start_index();
    return first_phase() % folded_phases();
  endfunction

  function int unsigned phases();
    return window ? window_len * spc() : folded_phases();
  endfunction

  function int unsigned lanes_per_pass(int num_lanes);
    return sideband ? num_lanes / 2 : num_lanes;
  endfunction

  function int unsigned groups(int num_lanes);
    return (phases() + lanes_per_pass(num_lanes) - 1) / lanes_per_pass(num_lanes);
  endfunction

  function bit [31:0] bin_doppler(int unsigned bin);
    return first_doppler + 32'(bin) * step;
  endfunction

  // Status of the ordered checks, before the queue check
  function int unsigned check_status(int num_lanes);
    if (spc_code == 3 || fold_code == 3) return ACK_BAD_SEARCH;
    if (samples_per_chip == 0 || samples_per_chip % spc() != 0) return ACK_BAD_DESCRIPTOR;
    if (len == 0 || longint'(slot) * 2048 + len > 524288) return ACK_BAD_CODE;
    if (len % fold() != 0 || bin_count == 0 || nnc == 0) return ACK_BAD_SEARCH;
    if (sideband && spc() != 4) return ACK_BAD_SEARCH;
    if (window && (window_start >= len || window_len == 0 || window_len > len / fold()))
      return ACK_BAD_SEARCH;
    if (tcoh == 0 || coherent_samples() < longint'(num_lanes) + 64) return ACK_BAD_TCOH;
    if (snapshot_samples() > MAX_SNAP_SAMPLES) return ACK_BAD_SEARCH;
    for (int unsigned bin = 0; bin < bin_count; bin++) if (!bin_rate_ok(bin)) return ACK_BAD_RATE;
    return ACK_OK;
  endfunction

  // Doppler word first + b x step without wrapping, and the replica rate of the Replica formula
  function bit bin_rate_ok(int unsigned bin);
    longint doppler = longint'(signed'(first_doppler)) + longint'(bin) * longint'(signed'(step));
    longint rate;
    if (doppler < -(64'sd1 <<< 31) || doppler > (64'sd1 <<< 31) - 1) return 0;
    rate = (64'sd1 <<< 32) / longint'(spc()) +
        longint'(decimation()) * ((doppler * longint'({32'd0, ratio})) >>> 32);
    return rate >= 0 && rate <= (64'sd1 <<< 33) - 1;
  endfunction

  function string describe();
    return $sformatf(
        "tag %0d len %0d spc %0d fold %0d tcoh %0d nnc %0d bins %0d sideband %0b window %0b %0d+%0d",
        tag,
        len,
        spc(),
        fold(),
        tcoh,
        nnc,
        bin_count,
        sideband,
        window,
        window_start,
        window_len
    );
  endfunction
endclass

// One entry of the peak list
class ppy_tb_acq_peak;
  bit valid;
  int unsigned slot;
  int unsigned bin;
  int unsigned folded;
  int unsigned lane_index;
  int unsigned resolved;
  int offset;
  int code_refinement;
  longint unsigned value;
  longint unsigned phase;
  longint unsigned resolved_phase;
  longint unsigned refined_phase;
  bit [31:0] doppler;
  int unsigned handoff_chip;
  bit [31:0] handoff_frac;
endclass

// What one search should report
class ppy_tb_acq_result;
  ppy_tb_acq_peak peaks[4];
  longint unsigned noise;
  longint unsigned cells;
  int unsigned main_passes;
  int unsigned post_passes;

  function new();
    foreach (peaks[i]) peaks[i] = new();
  endfunction

  function int unsigned passes();
    return main_passes + post_passes;
  endfunction

  function int unsigned valid_peaks();
    int unsigned n = 0;
    foreach (peaks[i]) if (peaks[i].valid) n++;
    return n;
  endfunction
endclass

class ppy_tb_search_model;
  int num_lanes;
  ppy_model model;

  // Snapshot levels, -3 to 3
  byte snap_i[];
  byte snap_q[];
  longint unsigned snap_start;
  int unsigned snap_decimation;
  longint unsigned snap_samples;
  bit snap_valid;

  // Code values of the ACQ being modelled, +1 or -1
  local int code_value[];

  // Wiped snapshot for one carrier word
  local int wiped_i[];
  local int wiped_q[];

  function new(ppy_model scoreboard, int lanes);
    model = scoreboard;
    num_lanes = lanes;
    snap_valid = 0;
  endfunction

  // Snapshot writer

  function bit capture(longint unsigned start, int unsigned decimation, longint unsigned samples,
                       bit [31:0] if_word, int unsigned threshold);
    longint unsigned last = start + samples * decimation;
    longint unsigned position;
    bit [31:0] phase = 0;
    if (last > model.store.num_samples) begin
      $error("search model: capture to sample %0d, only %0d samples known", last,
             model.store.num_samples);
      return 0;
    end
    snap_i   = new[int'(samples)];
    snap_q   = new[int'(samples)];
    position = start;
    for (longint unsigned j = 0; j < samples; j++) begin
      int sum_i = 0;
      int sum_q = 0;
      for (int d = 0; d < decimation; d++) begin
        bit [7:0] code;
        int level_i, level_q, index;
        code = model.store.codes[position];
        level_i = ppy_model_store::level(code[7:4]);
        level_q = ppy_model_store::level(code[3:0]);
        index = phase[31:27];
        sum_i += level_i * model.store.cos_table[index] + level_q * model.store.sin_table[index];
        sum_q += level_q * model.store.cos_table[index] - level_i * model.store.sin_table[index];
        phase += if_word;
        position++;
      end
      snap_i[j] = requantize(sum_i, threshold);
      snap_q[j] = requantize(sum_q, threshold);
    end
    snap_start = start;
    snap_decimation = decimation;
    snap_samples = samples;
    snap_valid = 1;
    return 1;
  endfunction

  static function byte requantize(int sum, int unsigned threshold);
    int magnitude = (sum < 0 ? -sum : sum) >= int'(threshold) ? 3 : 1;
    return byte'(sum < 0 ? -magnitude : magnitude);
  endfunction

  // Arithmetic helpers

  static function int bit_length(longint unsigned value);
    int n = 0;
    while (value != 0) begin
      value >>= 1;
      n++;
    end
    return n;
  endfunction

  static function longint sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  // Replica rate in chips per snapshot sample x 2^32
  static function longint replica_rate(ppy_tb_acq_config cfg, bit [31:0] doppler);
    longint product = longint'(signed'(doppler)) * longint'({32'd0, cfg.ratio});
    return (64'sd1 << 32) / longint'(cfg.spc()) + longint'(cfg.decimation()) * (product >>> 32);
  endfunction

  static function longint wrap_position(longint position, int unsigned len);
    longint span = longint'(len) << 32;
    longint wrapped = position % span;
    return wrapped < 0 ? wrapped + span : wrapped;
  endfunction

  // Value field: 11 significant bits and an exponent
  static function bit [15:0] value_field(longint unsigned value);
    int exponent = bit_length(value) - 11;
    if (exponent < 0) exponent = 0;
    return {5'(exponent), 11'(value >> exponent)};
  endfunction

  local function void wipe(bit [31:0] carrier, longint unsigned samples);
    bit [31:0] phase = 0;
    wiped_i = new[int'(samples)];
    wiped_q = new[int'(samples)];
    for (longint unsigned k = 0; k < samples; k++) begin
      int index = phase[31:27];
      int c = model.store.cos_table[index];
      int s = model.store.sin_table[index];
      wiped_i[k] = int'(snap_i[k]) * c + int'(snap_q[k]) * s;
      wiped_q[k] = int'(snap_q[k]) * c - int'(snap_i[k]) * s;
      phase += carrier;
    end
  endfunction

  // Replica values and phases of a stream from start, count indices
  local function void make_stream(ppy_tb_acq_config cfg, longint start, longint rate, int count,
                                  int substreams, bit sideband_pass, ref int values[],
                                  ref longint phases[]);
    longint span = longint'(cfg.len) << 32;
    longint position = wrap_position(start, cfg.len);
    int unsigned stride = cfg.len / cfg.fold();
    bit boc = cfg.modulation == MOD_BOC11 || cfg.modulation == MOD_TMBOC;
    values = new[count];
    phases = new[count];
    for (int j = 0; j < count; j++) begin
      int unsigned chip = int'(position >> 32);
      int sum = 0;
      for (int m = 0; m < substreams; m++) sum += code_value[(chip+m*stride)%cfg.len];
      if (boc && !sideband_pass && position[31]) sum = -sum;
      values[j] = sum;
      phases[j] = position;
      position += rate;
      while (position >= span) position -= span;
      while (position < 0) position += span;
    end
  endfunction

  // Noncoherent sum of a lane whose replica index starts at offset
  local function longint unsigned lane_sum(ppy_tb_acq_config cfg, const ref int values[],
                                           input int offset);
    longint unsigned total = 0;
    int interval = int'(cfg.coherent_samples());
    int shift = bit_length(longint'(interval)) / 2 - 1;
    if (shift < 0) shift = 0;
    for (int n = 0; n < int'(cfg.nnc); n++) begin
      longint sum_i = 0;
      longint sum_q = 0;
      longint a, b;
      int base = interval * n;
      for (int k = base; k < base + interval; k++) begin
        int r;
        r = values[offset+k];
        sum_i += longint'(r * wiped_i[k]);
        sum_q += longint'(r * wiped_q[k]);
      end
      a = sat16(sum_i >>> shift);
      b = sat16(sum_q >>> shift);
      total += longint'(a * a + b * b) >> 7;
    end
    return total > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : total;
  endfunction

  local function bit near(ppy_tb_acq_config cfg, ppy_tb_acq_peak held, int unsigned bin,
                          int unsigned folded);
    int unsigned phases = cfg.folded_phases();
    int unsigned distance = held.folded > folded ? held.folded - folded : folded - held.folded;
    int bin_distance = int'(held.bin) - int'(bin);
    if (phases - distance < distance) distance = phases - distance;
    return (bin_distance >= -1 && bin_distance <= 1) && distance <= cfg.spc();
  endfunction

  local function void offer(ppy_tb_acq_config cfg, ppy_tb_acq_peak list[4], int unsigned bin,
                            int unsigned folded, int unsigned lane_index, longint unsigned value,
                            longint phase);
    int target = -1;
    foreach (list[i])
    if (list[i].valid && near(cfg, list[i], bin, folded)) begin
      target = i;
      break;
    end
    if (target >= 0) begin
      if (value <= list[target].value) return;
    end else begin
      foreach (list[i])
      if (!list[i].valid) begin
        target = i;
        break;
      end
      if (target < 0) begin
        target = 0;
        foreach (list[i]) if (list[i].value <= list[target].value) target = i;
        if (value <= list[target].value) return;
      end
    end
    list[target].valid = 1;
    list[target].slot = target;
    list[target].bin = bin;
    list[target].folded = folded;
    list[target].lane_index = lane_index;
    list[target].value = value;
    list[target].phase = phase;
  endfunction

  // Whole search on the current snapshot

  function void search(ppy_tb_acq_config cfg, ppy_tb_acq_result result);
    ppy_tb_acq_peak list[4];
    int lanes = int'(cfg.lanes_per_pass(num_lanes));
    int unsigned phases = cfg.phases();
    int unsigned folded_phases = cfg.folded_phases();
    int unsigned spc = cfg.spc();
    int unsigned fold = cfg.fold();
    int unsigned decimation = cfg.decimation();
    longint unsigned samples = cfg.snapshot_samples();
    longint unsigned noise = 0;
    longint unsigned cells = 0;
    int values[];
    longint stream_phases[];
    longint unsigned cell_value[];
    ppy_tb_acq_peak sorted[$];

    code_value = new[cfg.len];
    foreach (code_value[c]) code_value[c] = model.store.primary_bit(cfg.slot, c) ? -1 : 1;
    foreach (list[i]) list[i] = new();

    // Main passes
    for (int unsigned bin = 0; bin < cfg.bin_count; bin++) begin
      bit [31:0] doppler = cfg.bin_doppler(bin);
      bit [31:0] carrier = 32'(decimation) * doppler;
      longint rate = replica_rate(cfg, doppler);
      make_stream(cfg, (longint'(cfg.start_index() / spc) << 32) + (longint'(1) << 31) / longint'(spc),
                  rate, int'(phases + samples), fold,
                  cfg.sideband, values, stream_phases);
      cell_value = new[phases];
      if (cfg.sideband) begin
        bit [31:0] offset = 32'(decimation) * cfg.subcarrier;
        wipe(carrier + offset, samples);
        for (int unsigned j = 0; j < phases; j++) cell_value[j] = lane_sum(cfg, values, j);
        wipe(carrier - offset, samples);
        for (int unsigned j = 0; j < phases; j++) begin
          cell_value[j] += lane_sum(cfg, values, j);
          if (cell_value[j] > 64'hFFFF_FFFF) cell_value[j] = 64'hFFFF_FFFF;
        end
      end else begin
        wipe(carrier, samples);
        for (int unsigned j = 0; j < phases; j++) cell_value[j] = lane_sum(cfg, values, j);
      end

      if ($test$plusargs("search_cells")) begin
        string line = $sformatf(
            "search model: bin %0d cells from phase %0d:", bin, cfg.start_index()
        );
        for (int j = 0; j < int'(phases); j++) line = {line, $sformatf(" %0d", cell_value[j])};
        $display("%s", line);
      end

      // Peak scan, neighbours within one pass
      for (int unsigned j = 0; j < phases; j++) begin
        int unsigned lane = j % lanes;
        bit first = lane == 0;
        bit last = lane == lanes - 1 || j == phases - 1;
        noise += cell_value[j];
        cells++;
        if ((first || cell_value[j] > cell_value[j-1]) && (last || cell_value[j] >= cell_value[j+1]))
          offer(cfg, list, bin, (cfg.start_index() + j) % folded_phases, cfg.start_index() + j,
                cell_value[j], stream_phases[j]);
      end
    end
    result.noise = noise > 64'hFF_FFFF_FFFF ? 64'hFF_FFFF_FFFF : noise;
    result.cells = cells;
    result.main_passes = cfg.bin_count * cfg.groups(num_lanes);

    // Sort by value, lower slot first among equals
    foreach (list[i])
    if (list[i].valid) begin
      int at = 0;
      while (at < sorted.size() && sorted[at].value >= list[i].value) at++;
      sorted.insert(at, list[i]);
    end
    foreach (result.peaks[i]) begin
      if (i < sorted.size()) result.peaks[i] = sorted[i];
      else result.peaks[i] = new();
    end

    // Unfolding
    result.post_passes = 0;
    foreach (result.peaks[i]) begin
      ppy_tb_acq_peak peak = result.peaks[i];
      if (!peak.valid) continue;
      if (fold == 1) begin
        peak.resolved = peak.folded;
        peak.resolved_phase = peak.phase;
      end else begin
        int chain_lanes = num_lanes / int'(fold);
        bit [31:0] doppler = cfg.bin_doppler(peak.bin);
        longint rate = replica_rate(cfg, doppler);
        longint unsigned best = 0;
        bit found = 0;
        wipe(32'(decimation) * doppler, samples);
        for (int m = 0; m < int'(fold); m++) begin
          longint start = longint'(peak.phase) + (longint'(m * cfg.len / fold) << 32) -
              longint'(chain_lanes / 2) * rate;
          make_stream(cfg, start, rate, chain_lanes + int'(samples), 1, 0, values, stream_phases);
          for (int e = 0; e < chain_lanes; e++) begin
            longint unsigned s = lane_sum(cfg, values, e);
            if (!found || s > best) begin
              longint resolved = longint'(peak.lane_index) + longint'(m) * folded_phases -
                  chain_lanes / 2 + e;
              longint span = longint'(cfg.len) * spc;
              found = 1;
              best = s;
              peak.resolved = int'(((resolved % span) + span) % span);
              peak.resolved_phase = stream_phases[e];
            end
          end
        end
        result.post_passes++;
      end
    end

    // Refinement, sub-stream 0 only from the resolved phase
    if (result.valid_peaks() > 0) begin
      int group_lanes = num_lanes / 16;
      int offsets[4] = '{-3, -1, 1, 3};
      foreach (result.peaks[i]) begin
        ppy_tb_acq_peak peak = result.peaks[i];
        bit [31:0] doppler;
        longint rate;
        longint unsigned best = 0;
        longint unsigned winner[];
        if (!peak.valid) continue;
        doppler = cfg.bin_doppler(peak.bin);
        rate = replica_rate(cfg, doppler);
        make_stream(cfg, longint'(peak.resolved_phase) - longint'(group_lanes / 2) * rate, rate,
                    group_lanes + int'(samples), 1, 0, values, stream_phases);
        for (int q = 0; q < 4; q++) begin
          longint shift = (longint'(offsets[q]) * longint'(signed'(cfg.step))) >>> 3;
          longint unsigned group_best = 0;
          longint unsigned sums[] = new[group_lanes];
          wipe(32'(decimation) * doppler + 32'(longint'(decimation) * shift), samples);
          for (int e = 0; e < group_lanes; e++) begin
            sums[e] = lane_sum(cfg, values, e);
            if (sums[e] > group_best) group_best = sums[e];
          end
          if (q == 0 || group_best > best) begin
            best = group_best;
            peak.offset = offsets[q];
            winner = sums;
          end
        end
        peak.doppler = doppler + 32'((longint'(peak.offset) * longint'(signed'(cfg.step))) >>> 3);
        peak.code_refinement = code_refinement(cfg, winner[group_lanes/2-1], winner[group_lanes/2],
                                               winner[group_lanes/2+1]);
        peak.refined_phase = wrap_position(
            longint'(peak.resolved_phase) + ((longint'(peak.code_refinement) * rate) >>> 3),
            cfg.len);
        handoff(cfg, peak);
      end
      result.post_passes++;
    end
  endfunction

  // Code refinement in eighths of a lane from the winning group's centre lane and its neighbours
  static function int code_refinement(ppy_tb_acq_config cfg, longint unsigned left,
                                      longint unsigned centre, longint unsigned right);
    longint thresholds[3];
    longint low = longint'(left < right ? left : right);
    longint x = longint'(left > right ? left : right) - low;
    longint y = longint'(centre) - low;
    int count = 0;
    if (cfg.modulation != MOD_BPSK || left == right) return 0;
    case (cfg.spc())
      1: thresholds = '{1, 14, 53};
      2: thresholds = '{22, 73, 135};
      default: return 0;
    endcase
    foreach (thresholds[n]) if (256 * x > thresholds[n] * y) count++;
    return right > left ? count : -count;
  endfunction

  // Code phase at S0 for the channel manager
  function void handoff(ppy_tb_acq_config cfg, ppy_tb_acq_peak peak);
    longint product = longint'(signed'(peak.doppler)) * longint'({32'd0, cfg.ratio});
    longint input_rate = longint'({32'd0, cfg.chip_rate}) + (product >>> 32);
    longint back = (input_rate * longint'(cfg.decimation() - 1)) >>> 1;
    longint position = wrap_position(longint'(peak.refined_phase) - back, cfg.len);
    peak.handoff_chip = int'(position >> 32);
    peak.handoff_frac = position[31:0];
  endfunction

  // Expected beat of peak i in the ACQ record
  static function bit [63:0] peak_beat(ppy_tb_acq_peak peak);
    bit [63:0] beat = '0;
    if (!peak.valid) return beat;
    beat[15:0] = 16'(peak.resolved);
    beat[31:16] = 16'(peak.folded);
    beat[39:32] = 8'(peak.bin);
    beat[43:40] = 4'(peak.offset);
    beat[44] = 1'b1;
    beat[47:45] = 3'(peak.code_refinement);
    beat[63:48] = value_field(peak.value);
    return beat;
  endfunction
endclass
