// One satellite signal in double precision, independent of the block's arithmetic
class ppy_tb_signal;
  // Spreading codes and modulation
  bit         code                [];
  bit         secondary           [];
  int         secondary_offset;
  int         modulation;
  bit  [32:0] boc_mask;

  // Dynamics, all at sample time 0 of the generator
  real        chip_rate_hz;
  real        rf_hz;
  real        if_hz;
  real        doppler_hz;
  real        doppler_rate_hz_s;
  real        code_rate_offset_hz;
  real        chips_at_zero;
  real        phase_at_zero;
  real        amplitude;

  function new();
    modulation = MOD_BPSK;
    secondary_offset = 0;
    boc_mask = '0;
    chip_rate_hz = 10.23e6;
    rf_hz = 0.0;
    if_hz = 0.0;
    doppler_hz = 0.0;
    doppler_rate_hz_s = 0.0;
    code_rate_offset_hz = 0.0;
    chips_at_zero = 0.0;
    phase_at_zero = 0.0;
    amplitude = 0.0;
  endfunction

  function real carrier_cycles(real t);
    return phase_at_zero + (if_hz + doppler_hz) * t + 0.5 * doppler_rate_hz_s * t * t;
  endfunction

  // Total chips since the generator's zero, periods included
  function real code_chips(real t);
    real doppler_cycles = doppler_hz * t + 0.5 * doppler_rate_hz_s * t * t;
    real aiding = (rf_hz > 0.0) ? chip_rate_hz * doppler_cycles / rf_hz : 0.0;
    return chips_at_zero + (chip_rate_hz + code_rate_offset_hz) * t + aiding;
  endfunction

  // Code phase in_period the period, in chips
  function real code_phase(real t);
    real chips = code_chips(t);
    real len = real'(code.size());
    return chips - len * $floor(chips / len);
  endfunction

  function real chip_value(real t);
    real    chips = code_chips(t);
    real    len = real'(code.size());
    real    period = $floor(chips / len);
    real    in_period = chips - len * period;
    int     chip = int'($floor(in_period));
    real    frac;
    bit     sub;
    bit     sec_bit;
    longint sec_index;
    if (chip >= code.size()) chip = code.size() - 1;
    if (chip < 0) chip = 0;
    frac = in_period - real'(chip);

    case (modulation)
      MOD_BOC11: sub = frac >= 0.5;
      MOD_TMBOC:
      if (boc_mask[chip%33]) sub = (int'($floor(12.0 * frac)) % 2) == 1;
      else sub = frac >= 0.5;
      default: sub = 0;
    endcase

    sec_bit = 0;
    if (secondary.size() > 0) begin
      sec_index = (longint'(period) + secondary_offset) % longint'(secondary.size());
      if (sec_index < 0) sec_index += secondary.size();
      sec_bit = secondary[sec_index];
    end
    return (code[chip] ^ sub ^ sec_bit) ? -1.0 : 1.0;
  endfunction

  // Secondary index of the period that starts at a code epoch near time t
  function int secondary_index_at_epoch(real t);
    longint period = longint'($floor(code_chips(t) / real'(code.size()) + 0.5));
    longint index = (period + secondary_offset) % longint'(secondary.size());
    return int'(index < 0 ? index + secondary.size() : index);
  endfunction

  // Adds this signal at time t to a complex sample
  function void add_to(real t, inout real re, inout real im);
    real value = amplitude * chip_value(t);
    real phase = carrier_cycles(t);
    phase = 2.0 * 3.141592653589793 * (phase - $floor(phase));
    re += value * $cos(phase);
    im += value * $sin(phase);
  endfunction
endclass
