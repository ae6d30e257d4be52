// Testbench random draws

package sol_tb_random_pkg;

  localparam real PI = 3.14159265358979;

  // Step an xorshift generator, so that both simulators see the same stimulus
  function automatic int unsigned draw(ref longint unsigned state, input int unsigned low,
                                       input int unsigned high);
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return low + 32'((state >> 11) % 64'(high - low + 1));
  endfunction

  // Form unit Gaussian noise from two uniform draws
  function automatic real gauss(ref longint unsigned state);
    real u1;
    real u2;
    u1 = (real'(draw(state, 1, 1_000_000)) / 1_000_001.0);
    u2 = (real'(draw(state, 0, 1_000_000)) / 1_000_001.0);
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

endpackage
