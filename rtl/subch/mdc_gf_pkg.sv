// GF(2^8) arithmetic for the chipkill code

package mdc_gf_pkg;
  import mdc_pkg::*;

  typedef logic [SYMBOL_W-1:0] symbol_t;

  // Field x^8 + x^4 + x^3 + x^2 + 1, primitive element alpha = 2
  localparam symbol_t GF_REDUCE = 8'h1D;
  localparam int GF_ORDER = 255;
  localparam int CODE_LENGTH = NUM_DEVICES;

  // Multiply by alpha
  function automatic symbol_t gf_times_alpha(symbol_t value);
    return {value[SYMBOL_W-2:0], 1'b0} ^ (value[SYMBOL_W-1] ? GF_REDUCE : '0);
  endfunction

  // Multiply two symbols
  // With a constant second operand this reduces to a small XOR network.
  function automatic symbol_t gf_mul(symbol_t value, symbol_t factor);
    symbol_t product;
    symbol_t term;
    product = '0;
    term = value;
    for (int bit_index = 0; bit_index < SYMBOL_W; bit_index++) begin
      if (factor[bit_index]) begin
        product ^= term;
      end
      term = gf_times_alpha(term);
    end
    return product;
  endfunction

  // Raise alpha to a power, taken modulo the group order
  function automatic symbol_t gf_alpha_pow(int exponent);
    symbol_t power;
    int reduced;
    reduced = exponent % GF_ORDER;
    if (reduced < 0) begin
      reduced += GF_ORDER;
    end
    power = 8'h01;
    for (int step = 0; step < reduced; step++) begin
      power = gf_times_alpha(power);
    end
    return power;
  endfunction

  // Generator (x - alpha)(x - alpha^2) = x^2 + G1 x + G0
  localparam symbol_t GEN_G1 = 8'h06;
  localparam symbol_t GEN_G0 = 8'h08;

  // Remainder of x^degree modulo the generator, as {x^1, x^0} coefficients
  function automatic logic [2*SYMBOL_W-1:0] gen_remainder(int degree);
    symbol_t high;
    symbol_t low;
    symbol_t carry;
    high = '0;
    low  = 8'h01;
    for (int step = 0; step < degree; step++) begin
      carry = high;
      high  = low ^ gf_mul(carry, GEN_G1);
      low   = gf_mul(carry, GEN_G0);
    end
    return {high, low};
  endfunction

  // Power of x that carries codeword array index
  function automatic int symbol_power(int array_index);
    return CODE_LENGTH - 1 - array_index;
  endfunction

endpackage
