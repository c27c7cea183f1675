// Seeded generator for all stimulus
class tb_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h2545_F491_4F6C_DD1D;
    if (state == 0) state = 1;
    void'(next());
  endfunction

  function bit [31:0] next();
    bit [63:0] product;
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    product = state * 64'h2545_F491_4F6C_DD1D;
    return product[63:32];
  endfunction

  function bit [63:0] next64();
    return {next(), next()};
  endfunction

  function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return next() % limit;
  endfunction

  function int unsigned between(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + below(high - low + 1);
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction
endclass
