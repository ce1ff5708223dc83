// Reference rounding and widening of one float, shared by the unit testbenches

// Single to binary16 by roundTiesToEven on the integer significand. The value is m * 2^(e-150)
// and the result counts units of 2^(q-10), q being the binary16 exponent or -14 below it.
function automatic logic [HALF_W-1:0] half_of(logic [FLOAT_W-1:0] value);
  logic sign;
  int exponent;
  longint significand;
  int shift;
  longint units;
  longint rest;
  longint tie;
  int field;
  int code;
  sign = value[31];
  exponent = int'(value[30:23]);
  if (exponent == 255) begin
    if (value[22:0] == 0) return {sign, 15'h7C00};
    return {sign, 5'h1F, 1'b1, value[21:13]};
  end
  if (exponent == 0) return {sign, 15'd0};
  significand = longint'({1'b1, value[22:0]});
  if (exponent - 127 >= -14) begin
    shift = 13;
    field = exponent - 127 + 15;
  end else begin
    shift = 13 + (-14 - (exponent - 127));
    field = 0;
  end
  if (shift > 40) shift = 40;
  units = significand >> shift;
  rest = significand - (units << shift);
  tie = longint'(1) << (shift - 1);
  if (rest > tie || (rest == tie && units[0])) units++;
  // A carry out of the significand moves into the exponent field by itself
  code = (field << 10) + int'(units) - ((field > 0) ? 1024 : 0);
  if (code >= 'h7C00) return {sign, 15'h7C00};
  return {sign, 15'(code)};
endfunction

// Binary16 to single, exact
function automatic logic [FLOAT_W-1:0] single_of(logic [HALF_W-1:0] value);
  logic sign;
  int field;
  int mantissa;
  int top;
  sign = value[15];
  field = int'(value[14:10]);
  mantissa = int'(value[9:0]);
  if (field == 31) return {sign, 8'hFF, 10'(mantissa), 13'd0};
  if (field > 0) return {sign, 8'(field - 15 + 127), 10'(mantissa), 13'd0};
  if (mantissa == 0) return {sign, 31'd0};
  top = 9;
  while (mantissa[top] == 1'b0) top--;
  // The value is mantissa * 2^-24, and its leading one leaves the fraction
  return {sign, 8'(top - 24 + 127), 23'((mantissa - (1 << top)) << (23 - top))};
endfunction
