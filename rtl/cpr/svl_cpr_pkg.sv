// Constants, tables and the per-block tag of the carrier phase recovery.
package svl_cpr_pkg;
  import svl_pkg::*;

  // WIDTHS
  localparam int QW = 14;  // bits of pi/2 in a 16-bit angle
  localparam int FRAC_W = 24;  // fraction bits of the aid increment, ramp frequency and lane base
  localparam int LOOP_W = PHASE_W + FRAC_W;
  localparam int CORR_FRAC_W = 8;  // fraction bits of the ramp correction
  localparam int CORR_W = LOOP_W - FRAC_W + CORR_FRAC_W;  // ramp correction per symbol
  localparam int SUM_FRAC_W = 16;  // fraction bits of the integral sum
  localparam int KI_SHIFT_MAX = 31;  // largest ki_shift, five bits
  localparam int FREQ_W = 79;  // stored frequency and the integral sum pair, beyond any step
  localparam int AID_LAG = 5;  // blocks from an aid measure to the frequency it moves
  localparam int AID_AVG_SHIFT = 3;  // leak of the aid gate average
  localparam int AID_AVG_W = 24;  // gate average, 3 fraction bits
  localparam int AID_RUN_W = 8;
  localparam int AID_IDLE_W = 16;
  localparam int RAMP_LAG = 3;  // blocks from a frequency to the ramp that uses it
  localparam int COPY_LANES = 8;  // lanes served by one copy of a loop register
  localparam int VV_W = 14;  // squared and fourth-power components
  localparam int VV_SHIFT = 10;  // rounding after each squaring
  localparam int VV_HALF_MAX = 16;  // largest V&V half window
  localparam int TRIG_W = 14;  // table cosine and sine, 4096 is 1.0
  localparam int TRIG_SHIFT = 12;
  localparam int TABLE_INDEX_W = 10;
  localparam int TABLE_BIAS = 32;  // half a table step, added once to the total phase
  localparam int CORDIC_ITER = 16;
  localparam int CORDIC_ANG_W = 20;
  localparam int CMA_SHIFT = 19;  // modulus error scale

  // 16QAM
  localparam int QAM_D2 = SYM_QAM_D * SYM_QAM_D;
  localparam int RING_LOW = 6 * QAM_D2;  // inner below, middle from here
  localparam int RING_HIGH = 14 * QAM_D2;  // outer from here
  localparam int MID_OFFSET = 3356;  // nearer middle-ring point in a quarter turn
  localparam int MID_SPAN = 9672;  // between the two middle-ring points
  localparam int CMA_R_QPSK = 1 << 19;
  localparam int CMA_R_QAM = 692221;  // round(13.2 d^2)
  localparam int RDE_R_INNER = 2 * QAM_D2;
  localparam int RDE_R_MIDDLE = 10 * QAM_D2;
  localparam int RDE_R_OUTER = 18 * QAM_D2;
  localparam int DD_LEVEL_QPSK = SYM_ONE;
  localparam int DD_LEVEL_QAM = SYM_QAM_D;

  // PIPELINE STAGES, register index after the input port
  // The V&V CORDIC works on 22 bits, where two iterations do not fit a cycle.
  localparam int VEC_PER_STAGE = 1;  // CORDIC iterations per register, V&V
  localparam int VEC_STAGES = CORDIC_ITER - 1;  // the last iteration joins the rounding
  localparam int POLAR_PER_STAGE = 2;  // CORDIC iterations per register, symbols
  localparam int POLAR_STAGES = 1 + (CORDIC_ITER + POLAR_PER_STAGE - 1) / POLAR_PER_STAGE;
  localparam int ST_IN = 1;
  localparam int ST_RING = 2;  // ring class of the input symbols
  localparam int ST_VV_CUR = 7;  // block whose window is summed
  localparam int ST_VV_WIN = 11;  // folded window sums
  localparam int ST_VV_ANG = ST_VV_WIN + VEC_STAGES;
  localparam int ST_VV = ST_VV_ANG + 2;  // V&V phase
  localparam int ST_POLAR = ST_VV - POLAR_STAGES - 2;  // symbols entering the polar conversion
  localparam int ST_THETA = ST_VV - 1;  // symbol angles
  localparam int ST_PHI = ST_VV;  // DPLL input phase
  localparam int ST_RAMP = ST_PHI + 1;
  localparam int ST_SUMS = ST_RAMP + 1;  // lane low bits and their sums, loop input
  localparam int ST_EPS = ST_SUMS + 1;  // lane errors and block state
  localparam int ST_DPLL = ST_EPS + 4;  // DPLL lane phase
  localparam int ST_PHASE = ST_DPLL;  // total phase plus 32, for the table
  localparam int ST_AID = ST_EPS + 2;  // aid block sum after the lane differences
  localparam int CLEAR_LEAD = ST_AID + 1;  // blocks from a no-lock count to its DPLL clear
  localparam int ST_OUT = LAT_CPR;
  localparam int ST_ERR_OUT = LAT_CPR_ERR;
  localparam int TAGS = LAT_CPR_ERR + 1;

  // BLOCK TAG
  typedef struct packed {
    sym_side_t       side;           // sideband as it entered
    mod_e            modulation;
    logic [1:0]      phase;          // error phase c, block number mod 4
    logic            first;          // first block after reset or restart
    logic [3:0]      age;            // block number, saturated at 15
    logic            vv_en;
    logic [4:0]      vv_n;           // already limited to VV_HALF_MAX
    logic            dpll_en;
    logic [3:0]      kp_shift;
    logic [4:0]      ki_shift;
    logic            l2;
    logic            aid_en;
    logic [3:0]      aid_shift;
    logic [7:0]      aid_count;
    logic [15:0]     aid_thresh;
    logic [15:0]     nolock_blocks;
    logic [15:0]     reopen_thresh;
    logic [3:0]      reopen_shift;
    logic [11:0]     reopen_count;
    logic [1:0]      clear;          // first block of a DPLL clear, per polarization
    logic [1:0]      pilot_loss;     // aid re-arm after a loss of pilot lock, per polarization
    logic            rearm;          // pilot_loss of the loop's own polarization, loop tags only
    logic [1:0][3:0] loop_age;       // DPLL block number, saturated at 15
  } cpr_tag_t;

  // ERROR LANE TAG
  // What the error lanes of one pipeline register work on: a block, or in the
  // frequency-domain builds one quarter of a marked block.
  typedef struct packed {
    logic       valid;
    logic       epoch;
    err_mode_e  mode;
    mod_e       modulation;
    logic [1:0] phase;       // error phase c
  } cpr_err_tag_t;

  // Fraction bits of the loop phase and frequency: those of the integral sum
  // plus the largest integral shift, so aligning the sum drops no bit.
  function automatic int loop_frac_w(int p);
    return SUM_FRAC_W + KI_SHIFT_MAX + $clog2(p);
  endfunction

  // round(4096 * sin(2*pi*i/1024)), i = 0..256
  localparam int SIN_TABLE[257] = '{
      0,
      25,
      50,
      75,
      101,
      126,
      151,
      176,
      201,
      226,
      251,
      276,
      301,
      326,
      351,
      376,
      401,
      426,
      451,
      476,
      501,
      526,
      551,
      576,
      601,
      626,
      651,
      675,
      700,
      725,
      750,
      774,
      799,
      824,
      848,
      873,
      897,
      922,
      946,
      971,
      995,
      1020,
      1044,
      1068,
      1092,
      1117,
      1141,
      1165,
      1189,
      1213,
      1237,
      1261,
      1285,
      1309,
      1332,
      1356,
      1380,
      1404,
      1427,
      1451,
      1474,
      1498,
      1521,
      1544,
      1567,
      1591,
      1614,
      1637,
      1660,
      1683,
      1706,
      1729,
      1751,
      1774,
      1797,
      1819,
      1842,
      1864,
      1886,
      1909,
      1931,
      1953,
      1975,
      1997,
      2019,
      2041,
      2062,
      2084,
      2106,
      2127,
      2149,
      2170,
      2191,
      2213,
      2234,
      2255,
      2276,
      2296,
      2317,
      2338,
      2359,
      2379,
      2399,
      2420,
      2440,
      2460,
      2480,
      2500,
      2520,
      2540,
      2559,
      2579,
      2598,
      2618,
      2637,
      2656,
      2675,
      2694,
      2713,
      2732,
      2751,
      2769,
      2788,
      2806,
      2824,
      2843,
      2861,
      2878,
      2896,
      2914,
      2932,
      2949,
      2967,
      2984,
      3001,
      3018,
      3035,
      3052,
      3068,
      3085,
      3102,
      3118,
      3134,
      3150,
      3166,
      3182,
      3198,
      3214,
      3229,
      3244,
      3260,
      3275,
      3290,
      3305,
      3320,
      3334,
      3349,
      3363,
      3378,
      3392,
      3406,
      3420,
      3433,
      3447,
      3461,
      3474,
      3487,
      3500,
      3513,
      3526,
      3539,
      3551,
      3564,
      3576,
      3588,
      3600,
      3612,
      3624,
      3636,
      3647,
      3659,
      3670,
      3681,
      3692,
      3703,
      3713,
      3724,
      3734,
      3745,
      3755,
      3765,
      3775,
      3784,
      3794,
      3803,
      3812,
      3822,
      3831,
      3839,
      3848,
      3857,
      3865,
      3873,
      3881,
      3889,
      3897,
      3905,
      3912,
      3920,
      3927,
      3934,
      3941,
      3948,
      3954,
      3961,
      3967,
      3973,
      3979,
      3985,
      3991,
      3996,
      4002,
      4007,
      4012,
      4017,
      4022,
      4027,
      4031,
      4036,
      4040,
      4044,
      4048,
      4052,
      4055,
      4059,
      4062,
      4065,
      4068,
      4071,
      4074,
      4076,
      4079,
      4081,
      4083,
      4085,
      4087,
      4088,
      4090,
      4091,
      4092,
      4093,
      4094,
      4095,
      4095,
      4096,
      4096,
      4096
  };

  typedef struct packed {
    logic signed [TRIG_W-1:0] cos;
    logic signed [TRIG_W-1:0] sin;
  } trig_t;

  // Table entry of a ten-bit index, a quarter wave per 256 steps, as magnitudes
  // and signs, so no negation follows the table.
  typedef struct packed {
    logic              cos_neg;
    logic [TRIG_W-2:0] cos_mag;
    logic              sin_neg;
    logic [TRIG_W-2:0] sin_mag;
  } trig_split_t;

  function automatic trig_split_t trig_split(logic [TABLE_INDEX_W-1:0] index);
    logic [7:0] offset;
    logic [TRIG_W-2:0] near;
    logic [TRIG_W-2:0] far;
    trig_split_t result;
    offset = index[7:0];
    near = (TRIG_W - 1)'(SIN_TABLE[int'(offset)]);
    far = (TRIG_W - 1)'(SIN_TABLE[256-int'(offset)]);
    result.cos_mag = index[8] ? near : far;
    result.sin_mag = index[8] ? far : near;
    result.cos_neg = index[9] ^ index[8];
    result.sin_neg = index[9];
    return result;
  endfunction

  // The same entry as signed values
  function automatic trig_t trig_table(logic [TABLE_INDEX_W-1:0] index);
    trig_split_t split;
    trig_t result;
    split = trig_split(index);
    result.cos = split.cos_neg ? -TRIG_W'(split.cos_mag) : TRIG_W'(split.cos_mag);
    result.sin = split.sin_neg ? -TRIG_W'(split.sin_mag) : TRIG_W'(split.sin_mag);
    return result;
  endfunction

  // Sine and cosine of an angle, rounded to the nearest table step.
  function automatic trig_t trig_lookup(logic [PHASE_W-1:0] angle);
    return trig_table(TABLE_INDEX_W'((angle + PHASE_W'(TABLE_BIAS)) >> (PHASE_W - TABLE_INDEX_W)));
  endfunction

  // Round half up by shift bits, then saturate to width bits.
  function automatic logic signed [63:0] round_sat(logic signed [63:0] value, int shift, int width);
    logic signed [63:0] rounded;
    logic signed [63:0] high;
    logic signed [63:0] low;
    rounded = (value + (64'sd1 <<< (shift - 1))) >>> shift;
    high = (64'sd1 <<< (width - 1)) - 1;
    low = -(64'sd1 <<< (width - 1));
    if (rounded > high) return high;
    if (rounded < low) return low;
    return rounded;
  endfunction

  function automatic logic signed [63:0] sat(logic signed [63:0] value, int width);
    logic signed [63:0] high;
    logic signed [63:0] low;
    high = (64'sd1 <<< (width - 1)) - 1;
    low  = -(64'sd1 <<< (width - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

endpackage
