// Stimulus random source

package tb_xorshift_pkg;

  // 32-bit xorshift from a fixed start, independent of the simulator seed
  class tb_xorshift;
    int unsigned rng_state;

    function new(input int unsigned seed);
      rng_state = seed;
    endfunction

    function int unsigned rnd();
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 17;
      rng_state ^= rng_state << 5;
      return rng_state;
    endfunction
  endclass

endpackage
