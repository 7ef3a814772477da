// Seeded generator, so every fault source repeats on its own seed
class tb_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) begin
      state = 64'h1;
    end
    void'(next());
  endfunction

  // xorshift64*
  function bit [31:0] next();
    bit [63:0] product;
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    product = state * 64'h2545_F491_4F6C_DD1D;
    return product[63:32];
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) begin
      return low;
    end
    return low + (next() % (high - low + 1));
  endfunction

  function bit chance_ppm(int unsigned ppm);
    return (next() % 1_000_000) < ppm;
  endfunction

  function bit chance_pct(int unsigned pct);
    return (next() % 100) < pct;
  endfunction
endclass
