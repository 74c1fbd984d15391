// Seeded generator for stimulus and delays, separate from the simulator's own
class ppy_tb_rng;
  local longint unsigned state;
  local bit have_spare;
  local real spare;

  function new(longint unsigned seed);
    state = seed ^ 64'h5851_f42d_4c95_7f2d;
    have_spare = 0;
  endfunction

  // splitmix64
  function longint unsigned next64();
    longint unsigned z;
    state = state + 64'h9e37_79b9_7f4a_7c15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function int unsigned next32();
    longint unsigned z = next64();
    return z[63:32];
  endfunction

  function int unsigned below(int unsigned n);
    if (n == 0) return 0;
    return int'(next64() % longint'(n));
  endfunction

  function int range(int lo, int hi);
    return lo + int'(below(int'(hi - lo + 1)));
  endfunction

  function bit percent(int unsigned p);
    return below(100) < p;
  endfunction

  // Uniform in (0, 1)
  function real uniform();
    longint unsigned z = next64() >> 11;
    return (real'(z) + 0.5) / 9007199254740992.0;
  endfunction

  // Box-Muller, unit variance
  function real gauss();
    real u1, u2, radius;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    u1 = uniform();
    u2 = uniform();
    radius = $sqrt(-2.0 * $ln(u1));
    spare = radius * $sin(2.0 * 3.141592653589793 * u2);
    have_spare = 1;
    return radius * $cos(2.0 * 3.141592653589793 * u2);
  endfunction
endclass
