// Common library testbench helpers

package ats_common_tb_pkg;

  // Xorshift generator, so both simulators draw the same numbers
  /* verilator lint_off DECLFILENAME */
  class tb_random;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h2545_f491 : seed;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    // Value in lo..hi
    function int unsigned range(int unsigned lo, int unsigned hi);
      return lo + (next() % (hi - lo + 1));
    endfunction

    // True with the given percentage
    function bit chance(int unsigned percent);
      return (next() % 100) < percent;
    endfunction

    function logic [255:0] bits256();
      logic [255:0] value;
      for (int i = 0; i < 8; i++) begin
        value[32*i+:32] = next();
      end
      return value;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  function automatic int unsigned plusarg_seed(int unsigned fallback);
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = fallback;
    return seed;
  endfunction

endpackage
