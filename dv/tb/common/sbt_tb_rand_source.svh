class rand_source;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 1;
    void'(next());
  endfunction

  // xorshift64*
  function int unsigned next();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return 32'((state * 64'h2545_f491_4f6c_dd1d) >> 32);
  endfunction

  function int unsigned below(int unsigned bound);
    return (bound == 0) ? 0 : next() % bound;
  endfunction

  function int between(int low, int high);
    return low + int'(below(32'(high - low + 1)));
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction
endclass
