// Fixed-point arithmetic of the engine for the reference model and the unit benches
package bnp_arith_pkg;

  localparam int TABLE_POINTS = 129;

  // Round to nearest, ties to even
  function automatic longint rq(longint value, longint mult, int shift);
    longint product = value * mult;
    longint quotient;
    longint remainder;
    longint half;
    if (shift == 0) return product;
    quotient = product >>> shift;
    remainder = product - (quotient <<< shift);
    half = longint'(1) <<< (shift - 1);
    if (remainder > half || (remainder == half && quotient[0])) return quotient + 1;
    return quotient;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Saturation formats
  function automatic longint sat32(longint value);
    return clamp(value, -(longint'(1) <<< 31), (longint'(1) <<< 31) - 1);
  endfunction

  function automatic longint sat24(longint value);
    return clamp(value, -(longint'(1) <<< 23), (longint'(1) <<< 23) - 1);
  endfunction

  function automatic longint sat_act(longint value);
    return clamp(value, -32767, 32767);
  endfunction

  function automatic longint sat8(longint value);
    return clamp(value, -128, 127);
  endfunction

  function automatic longint sat_cell(longint value);
    return clamp(value, -32768, 32767);
  endfunction

  // Activation table
  function automatic real exact_activation(bit use_tanh, real x);
    return use_tanh ? $tanh(x) : 1.0 / (1.0 + $exp(-x));
  endfunction

  // Filled at the first call, because a package cannot hold an initial block
  longint table_point[2][TABLE_POINTS];
  bit table_built = 1'b0;

  function automatic longint activation_point(bit use_tanh, int k);
    if (!table_built) begin
      for (int select = 0; select < 2; select++) begin
        for (int point = 0; point < TABLE_POINTS; point++) begin
          real exact = exact_activation(select[0], real'(point) / 16.0);
          table_point[select][point] = longint'($floor(exact * 16384.0 + 0.5));
        end
      end
      table_built = 1'b1;
    end
    return table_point[use_tanh][k];
  endfunction

  // Q12 input to Q14 output
  function automatic longint activate(bit use_tanh, longint a);
    longint magnitude = a < 0 ? -a : a;
    longint k = magnitude >>> 8;
    longint u = magnitude & 255;
    longint base;
    longint y;
    if (k > 127) k = 127;
    base = activation_point(use_tanh, int'(k));
    y = base + (((activation_point(use_tanh, int'(k) + 1) - base) * u + 128) >>> 8);
    if (a < 0) return use_tanh ? -y : 16384 - y;
    return y;
  endfunction

  function automatic longint sigmoid(longint a);
    return activate(1'b0, a);
  endfunction

  function automatic longint tanh(longint a);
    return activate(1'b1, a);
  endfunction

endpackage
