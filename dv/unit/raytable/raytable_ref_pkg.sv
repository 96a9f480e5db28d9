package raytable_ref_pkg;

  import ftb_pkg::*;

  function automatic int bit_length(longint unsigned x);
    int n = 0;
    while (x != 0) begin
      n++;
      x >>= 1;
    end
    return n;
  endfunction

  // fp16(x, F) with round to nearest even, flush below 2^-14, infinity from 2^16
  function automatic logic [15:0] fp16_of_fixed(longint unsigned x, int frac);
    int e;
    int shift;
    int exponent;
    longint unsigned mant;
    longint unsigned rest;
    longint unsigned half;
    if (x == 0) begin
      return 16'h0000;
    end
    e = bit_length(x) - 1;
    if (e > 10) begin
      shift = e - 10;
      mant  = x >> shift;
      rest  = x & ((64'd1 << shift) - 1);
      half  = 64'd1 << (shift - 1);
      if (rest > half || (rest == half && mant[0])) begin
        mant++;
      end
      if (mant == 2048) begin
        mant = 1024;
        e++;
      end
    end else begin
      mant = x << (10 - e);
    end
    exponent = e - frac;
    if (exponent < -14) begin
      return 16'h0000;
    end
    if (exponent >= 16) begin
      return 16'h7C00;
    end
    return {1'b0, 5'(exponent + 15), 10'(mant - 1024)};
  endfunction

  function automatic longint unsigned min_u(longint unsigned a, longint unsigned b);
    return (a < b) ? a : b;
  endfunction

  // finished pixel of a ray from its accumulators
  function automatic logic [3:0][15:0] ref_rgba(acc_t acc, logic [2:0][15:0] bg);
    logic [3:0][15:0] rgba;
    longint unsigned bgq;
    longint unsigned value;
    for (int ch = 0; ch < 3; ch++) begin
      bgq = min_u(bg[ch], 64'h8000) << 8;
      value = longint'(acc.color[ch]) + ((longint'(acc.trans) * bgq) >> 23);
      rgba[ch] = fp16_of_fixed(min_u(value, 64'd1 << 23), 23);
    end
    rgba[3] = fp16_of_fixed((64'd1 << 23) - longint'(acc.trans), 23);
    return rgba;
  endfunction

  function automatic logic [15:0] ref_depth(acc_t acc, logic [15:0] scale);
    return 16'(min_u(64'hFFFF, (longint'(acc.depth) * longint'(scale)) >> 19));
  endfunction

  // the front of the first sample of nonzero alpha, zero when the ray had none
  function automatic logic [HINT_W-1:0] ref_hint(acc_t acc);
    return acc.front_found ? acc.front : '0;
  endfunction

  function automatic int seg_length(logic [3:0] entry);
    return (entry >= 1 && entry <= 8) ? int'(entry) : 8;
  endfunction

  function automatic int trans_band(logic [23:0] trans);
    if (trans >= 24'h600000) return 0;
    if (trans >= 24'h400000) return 1;
    if (trans >= 24'h200000) return 2;
    return 3;
  endfunction

endpackage
