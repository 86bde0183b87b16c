class sby_tb_rng;
  bit [63:0] state;

  function new(longint seed);
    reseed(seed);
  endfunction

  function void reseed(longint seed);
    state = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
    if (state == 0) state = 1;
    void'(next());
  endfunction

  // xorshift64*
  function bit [31:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function int below(int limit);
    if (limit <= 1) return 0;
    return int'(next() % 32'(limit));
  endfunction

  function bit percent(int chance);
    return below(100) < chance;
  endfunction

  function real uniform();
    return real'(next()) / 4294967296.0;
  endfunction
endclass
