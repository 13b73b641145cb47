// Widths, twiddle access and index helpers of the shared radix-2^2 transforms.
package svl_fft_pkg;
  import svl_fft_twiddle_pkg::QUARTER_COS;

  localparam int TW_W = 16;  // twiddle and coefficient component
  localparam int TW_FRAC = 14;  // 16384 is 1.0
  localparam int TW_TABLE = 256;  // one turn of the twiddle table
  localparam int DATA_W = 16;  // transform data between sections
  localparam int BFLY_W = 18;  // after a butterfly pair
  localparam int ROT_W = 19;  // after a rotation or the coefficient product
  localparam int PROD_W = BFLY_W + TW_W;  // one real product
  localparam int EXP_W = 5;  // accumulated block exponent, at most 26
  localparam int IN_SHIFT = 6;  // 10-bit samples enter as 16 bits

  // cos(2*pi*m/256) with 14 fraction bits
  function automatic logic signed [TW_W-1:0] tw_cos(int m);
    int k;
    k = m % TW_TABLE;
    if (k <= 64) return QUARTER_COS[k];
    else if (k <= 128) return -QUARTER_COS[128-k];
    else if (k <= 192) return -QUARTER_COS[k-128];
    else return QUARTER_COS[256-k];
  endfunction

  function automatic logic signed [TW_W-1:0] tw_sin(int m);
    return tw_cos((m + 3 * 64) % TW_TABLE);
  endfunction

  // radix-2^2 sections of an N-point transform, the last of 2 or 4 points
  function automatic int fft_sections(int n);
    return ($clog2(n) + 1) / 2;
  endfunction

  // registers from input to output: five per rotating section, then the last
  // section, with its block floating point step in the forward transform
  function automatic int fft_latency(int n, bit inverse);
    return 5 * (fft_sections(n) - 1) + (inverse ? 1 : 3);
  endfunction

  function automatic int bitrev(int value, int bits);
    int result;
    result = 0;
    for (int b = 0; b < bits; b++) begin
      result = (result << 1) | ((value >> b) & 1);
    end
    return result;
  endfunction

endpackage
