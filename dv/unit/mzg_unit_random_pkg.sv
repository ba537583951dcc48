// Stimulus generator of the unit benches, one state a stream.
package mzg_unit_random_pkg;

  class stimulus_random;
    local longint unsigned state;
    int unsigned           draws;  // count and digest of the draws, printed to compare runs
    int unsigned           digest;

    function new(int unsigned seed, int unsigned stream);
      longint unsigned mixed;
      mixed = {32'(stream), 32'(seed)} + 64'h9E37_79B9_7F4A_7C15;
      mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
      state = mixed ^ (mixed >> 31);
      if (state == 0) state = 64'd1;
      draws = 0;
      digest = 32'h811C_9DC5;
    endfunction

    // xorshift64*, upper word
    function int unsigned next();
      int unsigned value;
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      value = 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
      draws++;
      digest = (digest ^ value) * 32'h0100_0193;
      return value;
    endfunction

    // low to high, both included
    function int unsigned range(int unsigned low, int unsigned high);
      return low + next() % (high - low + 1);
    endfunction
  endclass

endpackage
