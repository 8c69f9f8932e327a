// Integer helpers, the CORDIC vectoring model and the Newton-Raphson reciprocal

typedef struct {
  longint re;
  longint im;
} blx_ref_cint_t;

localparam real REF_PI = 3.14159265358979323846;

function automatic longint ref_sat(longint value, int width);
  longint high;
  high = (longint'(1) <<< (width - 1)) - 1;
  if (value > high) return high;
  if (value < -high - 1) return -high - 1;
  return value;
endfunction

// Value mod 2^width, in 0 to 2^width - 1
function automatic longint ref_umod(longint value, int width);
  return value & ((longint'(1) <<< width) - 1);
endfunction

// Two's complement wrap to width bits
function automatic longint ref_wrap(longint value, int width);
  longint low;
  low = ref_umod(value, width);
  if (low >= (longint'(1) <<< (width - 1))) low -= longint'(1) <<< width;
  return low;
endfunction

// floor(value * 2^shift)
function automatic longint ref_shift(longint value, int shift);
  if (shift >= 0) return value <<< shift;
  if (shift <= -63) return (value < 0) ? -1 : 0;
  return value >>> (-shift);
endfunction

// floor(value * 2^shift + 1/2)
function automatic longint ref_rnd_shift(longint value, int shift);
  if (shift >= 0) return value <<< shift;
  if (shift <= -62) return 0;
  return (value + (longint'(1) <<< (-shift - 1))) >>> (-shift);
endfunction

// Bit length of a value that is 0 or more
function automatic int ref_bitlen(longint value);
  int length;
  length = 0;
  while (value > 0) begin
    value = value >>> 1;
    length++;
  end
  return length;
endfunction

// Bit length of v, or of -v - 1 for negative v
function automatic int ref_sbitlen(longint value);
  return ref_bitlen((value < 0) ? -value - 1 : value);
endfunction

function automatic longint ref_round_real(real value);
  return longint'($floor(value + 0.5));
endfunction

// Round to nearest, halves away from zero
function automatic longint ref_round_away(real value);
  return (value >= 0.0) ? longint'($floor(value + 0.5)) : -longint'($floor(-value + 0.5));
endfunction

function automatic blx_ref_cint_t ref_cmul(blx_ref_cint_t a, blx_ref_cint_t b);
  blx_ref_cint_t product;
  product.re = a.re * b.re - a.im * b.im;
  product.im = a.re * b.im + a.im * b.re;
  return product;
endfunction

// a times the conjugate of b
function automatic blx_ref_cint_t ref_cmul_conj(blx_ref_cint_t a, blx_ref_cint_t b);
  blx_ref_cint_t product;
  product.re = a.re * b.re + a.im * b.im;
  product.im = a.im * b.re - a.re * b.im;
  return product;
endfunction

function automatic blx_ref_cint_t ref_cint(longint re, longint im);
  blx_ref_cint_t value;
  value.re = re;
  value.im = im;
  return value;
endfunction

// Tile word {Q, I} to a complex sample
function automatic blx_ref_cint_t ref_unpack_iq(logic [IQ_W-1:0] word);
  return ref_cint(longint'($signed(word[SAMPLE_W-1:0])), longint'($signed(word[IQ_W-1:SAMPLE_W])));
endfunction

// CORDIC vectoring with the default parameters of the shared block
class blx_ref_cordic;
  localparam int STAGES = 14;
  localparam int GUARD = 4;
  localparam int ANGLE_GUARD = 4;
  localparam int ANGLE_W = 16;
  localparam int Z_W = ANGLE_W + ANGLE_GUARD;

  static longint angle_step[STAGES];
  static longint gain;
  static bit built;

  static function void build();
    real scale;
    scale = 1.0;
    for (int i = 0; i < STAGES; i++) begin
      longint table_entry;
      table_entry = ref_round_real($atan(2.0 ** (-i)) / (2.0 * REF_PI) * (2.0 ** 32));
      angle_step[i] = (table_entry + (longint'(1) <<< (31 - Z_W))) >>> (32 - Z_W);
      scale = scale * $sqrt(1.0 + 2.0 ** (-2 * i));
    end
    gain  = ref_round_real((2.0 ** 18) / scale);
    built = 1;
  endfunction

  static function void vector(longint in_x, longint in_y, output longint magnitude,
                              output longint angle);
    longint x;
    longint y;
    longint z;
    if (!built) build();

    // Quarter-turn pre-rotation
    if (in_x >= 0) begin
      x = in_x;
      y = in_y;
      z = 0;
    end else if (in_y >= 0) begin
      x = in_y;
      y = -in_x;
      z = longint'(1) <<< (Z_W - 2);
    end else begin
      x = -in_y;
      y = in_x;
      z = -(longint'(1) <<< (Z_W - 2));
    end
    x = x <<< GUARD;
    y = y <<< GUARD;

    for (int i = 0; i < STAGES; i++) begin
      longint next_x;
      longint next_y;
      if (y < 0) begin
        next_x = x - (y >>> i);
        next_y = y + (x >>> i);
        z = z - angle_step[i];
      end else begin
        next_x = x + (y >>> i);
        next_y = y - (x >>> i);
        z = z + angle_step[i];
      end
      x = next_x;
      y = next_y;
    end

    magnitude = (x * gain + (longint'(1) <<< 21)) >>> 22;
    angle =
        ref_wrap((ref_wrap(z, Z_W) + (longint'(1) <<< (ANGLE_GUARD - 1))) >>> ANGLE_GUARD, ANGLE_W);
  endfunction
endclass

// Newton-Raphson reciprocal: 1/x is about mantissa * 2^-(15 + lead)
class blx_ref_recip;
  static function void recip(longint x, output longint mantissa, output int lead);
    longint x_norm;
    longint seed;
    longint divisor;
    longint product;
    longint error;
    lead = ref_bitlen(x) - 1;
    x_norm = ref_shift(x, 15 - lead);
    divisor = 257 + 2 * ((x_norm >>> 8) & 127);
    seed = ((longint'(1) <<< 24) + divisor) / (2 * divisor);
    product = x_norm * seed;
    error = (longint'(1) <<< 31) - 1 - product;
    mantissa = (seed * (error >>> 14)) >>> 16;
  endfunction
endclass
