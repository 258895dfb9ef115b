// Seeded random numbers, independent of the simulator's generator
class ndb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
  endfunction

  function int unsigned next();
    longint unsigned product;
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    product = state * 64'h2545_F491_4F6C_DD1D;
    return product[63:32];
  endfunction

  function int range(int low, int high);
    return low + int'(next() % $unsigned(high - low + 1));
  endfunction

  function bit chance(int percent);
    return int'(next() % 100) < percent;
  endfunction

  // Two 16-bit values in the APB word format
  function int unsigned word(int amplitude);
    int re;
    int im;
    re = range(-amplitude, amplitude);
    im = range(-amplitude, amplitude);
    return {16'(im), 16'(re)};
  endfunction
endclass
