// =============================================================================
// tb_rng_pkg.sv : stimulus random source shared by the register benches
// =============================================================================

// A 32-bit xorshift. Each bench seeds it once from its +seed plusarg.
package tb_rng_pkg;

  bit [31:0] rng_state;

  // Seed from the +seed plusarg (1 when absent), salted per bench
  function automatic void rng_seed(input bit [31:0] salt);
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = salt ^ (seed * 32'h0100_0193);
  endfunction

  function automatic bit [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

endpackage
