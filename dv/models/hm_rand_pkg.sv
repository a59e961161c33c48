// Seeded number generator shared by the testbench models.
package hm_rand_pkg;

  // SPLITMIX64
  // Each model keeps its own state, so streams do not depend on process order.
  function automatic longint unsigned next_random(ref longint unsigned state);
    longint unsigned z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Uniform in [0, 1)
  function automatic real next_uniform(ref longint unsigned state);
    longint unsigned bits;
    bits = next_random(state) >> 11;
    return real'(bits) / 9007199254740992.0;
  endfunction

  // Standard normal, Box-Muller
  function automatic real next_normal(ref longint unsigned state);
    real u1;
    real u2;
    u1 = next_uniform(state);
    u2 = next_uniform(state);
    if (u1 < 1.0e-300) u1 = 1.0e-300;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // Round half away from zero
  function automatic longint round_to_int(real value);
    return (value >= 0.0) ? longint'($floor(value + 0.5)) : -longint'($floor(-value + 0.5));
  endfunction

endpackage
