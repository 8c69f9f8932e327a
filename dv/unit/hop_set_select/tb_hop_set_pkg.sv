// Hop set stimulus and the frequency-spread statistics, shared by the hop set benches
package tb_hop_set_pkg;
  import blx_pkg::*;
  import blx_ref_pkg::*;

  localparam int MIN_SET_SIZE = 20;

  // A set of a drawn size with its members drawn uniformly
  // The size is drawn as a roll and a middle value and the members are placed in post_randomize,
  // because Verilator's solver does not draw dist weights and is slow on a count over 40 bits.
  class tb_set_draw;
    rand int roll;
    rand int middle;
    rand bit [31:0] shuffle_seed;
    int size;
    blx_ref_freq_set_t set;

    constraint roll_range {roll inside {[0 : 9]};}
    constraint middle_range {middle inside {[MIN_SET_SIZE + 1 : NUM_FREQS - 1]};}

    function void post_randomize();
      if (roll < 3) size = MIN_SET_SIZE;
      else if (roll < 5) size = NUM_FREQS;
      else size = middle;
      fill();
    endfunction

    function void fill();
      int order[NUM_FREQS];
      bit [31:0] state;
      state = (shuffle_seed == 0) ? 32'd1 : shuffle_seed;
      foreach (order[i]) order[i] = i;
      for (int i = NUM_FREQS - 1; i > 0; i--) begin
        int j;
        int swap;
        state = state ^ (state << 13);
        state = state ^ (state >> 17);
        state = state ^ (state << 5);
        j = int'(state % (i + 1));
        swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
      set = '0;
      for (int i = 0; i < size; i++) set[order[i]] = 1'b1;
    endfunction

    // A set of a given size, from 1 to 40, also below the floor that active sets keep
    function blx_ref_freq_set_t draw_set(int wanted_size);
      size = wanted_size;
      shuffle_seed = $urandom();
      fill();
      return set;
    endfunction
  endclass

  // Chi-square distribution
  class tb_chi_square;
    static function real log_gamma(real x);
      real coefficients[6] = '{
          76.18009172947146,
          -86.50532032941677,
          24.01409824083091,
          -1.231739572450155,
          0.1208650973866179e-2,
          -0.5395239384953e-5
      };
      real sum;
      real shifted;
      sum = 1.000000000190015;
      for (int i = 0; i < 6; i++) sum += coefficients[i] / (x + i + 1.0);
      shifted = x + 5.5;
      return (x + 0.5) * $ln(shifted) - shifted + $ln(2.5066282746310005 * sum / x);
    endfunction

    // Regularized lower incomplete gamma P(a, x) by its series, which converges for x < a + 60
    static function real lower_gamma(real a, real x);
      real term;
      real sum;
      if (x <= 0.0) return 0.0;
      term = 1.0 / a;
      sum = term;
      for (int n = 1; n < 1000; n++) begin
        term *= x / (a + n);
        sum += term;
        if (term < sum * 1.0e-15) break;
      end
      return sum * $exp(-x + a * $ln(x) - log_gamma(a));
    endfunction

    static function real cdf(int degrees, real statistic);
      return lower_gamma(degrees / 2.0, statistic / 2.0);
    endfunction

    // The value that a chi-square variable exceeds with the given probability, by bisection
    static function real critical(int degrees, real tail);
      real low;
      real high;
      low = 0.0;
      high = 10.0 * degrees + 100.0;
      repeat (200) begin
        real middle;
        middle = (low + high) / 2.0;
        if (1.0 - cdf(degrees, middle) > tail) low = middle;
        else high = middle;
      end
      return (low + high) / 2.0;
    endfunction

    // Wilson and Hilferty's cube approximation, as a cross-check of the bisection
    static function real critical_approximation(int degrees, real normal_quantile);
      real scale;
      scale = 2.0 / (9.0 * degrees);
      return degrees * (1.0 - scale + normal_quantile * $sqrt(scale)) ** 3;
    endfunction

    static function real statistic(int counts[], real expected);
      real total;
      total = 0.0;
      foreach (counts[i]) total += (counts[i] - expected) ** 2 / expected;
      return total;
    endfunction
  endclass
endpackage
