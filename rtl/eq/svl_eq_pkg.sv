// Equalizer widths, tap type and start-up phases.
package svl_eq_pkg;

  import svl_pkg::*;

  // WIDTHS
  localparam int HIST = EQ_TAPS - 2;  // samples kept from the previous valid block
  localparam int TAP_FRAC = 12;  // 4096 is a gain of 1.0
  localparam int PROD_SHIFT = 8;  // rounding of every filter product
  localparam int PROD_W = TAP_W + SMP_W + 1 - PROD_SHIFT;
  localparam int ACC_W = 24;  // filter accumulator, 4 fraction bits
  localparam int OUT_SHIFT = TAP_FRAC - PROD_SHIFT;
  localparam int GPROD_W = SYM_W + 8 + 1;  // error times 8-bit sample
  localparam int GRAD_W = 28;  // block and window gradient sums

  // DELAY LINE
  localparam int DL_DEPTH = 64;
  localparam int DL_DELAY = D_RET + LAT_EQ;  // input port to error port
  localparam int DL_TAG_DEPTH = DL_DELAY;  // tag registers from filtering to read-out
  localparam int READY_DELAY = 8;  // error port to the new tap set
  // Valid blocks from an error's input block to the first block filtered with its update
  localparam int LEAD = DL_DELAY + READY_DELAY;
  localparam int SEQ_W = 7;  // valid block numbers, modulo 2 * LEAD

  // PIPELINE
  localparam int FIR_LAT = 7;  // input port to filter output register
  localparam int CTL_PIPE = 5;  // delay-line read-out to accumulation
  localparam int ACC_AT = DL_DELAY + CTL_PIPE + 1;  // input port to accumulation
  localparam int STAT_AT = ACC_AT - FIR_LAT;  // filter output to block statistics

  // FILTERS
  localparam int FILTERS = 4;
  localparam int F_XX = 0;  // X output from the X input
  localparam int F_XY = 1;  // X output from the Y input
  localparam int F_YX = 2;
  localparam int F_YY = 3;
  localparam int TAP_INIT = 4 << TAP_FRAC;  // centre tap gain of 4.0

  typedef struct packed {
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
  } tap_t;

  typedef tap_t [FILTERS-1:0][EQ_TAPS-1:0] tap_bank_t;

  typedef struct packed {
    logic signed [GRAD_W-1:0] re;
    logic signed [GRAD_W-1:0] im;
  } grad_t;

  typedef enum logic [1:0] {
    PH_CMA_X  = 2'd0,
    PH_CMA_XY = 2'd1,
    PH_DD     = 2'd2,
    PH_RDE    = 2'd3
  } eq_phase_e;

  // Travels with every block from filtering to the gradient.
  typedef struct packed {
    logic             valid;
    logic             epoch;
    eq_phase_e        phase;
    logic             gen;
    logic [SEQ_W-1:0] seq;
  } eq_tag_t;

  // BLOCK STATISTICS
  localparam int DISP_LANES = 32;  // X symbols 0..31
  localparam int DISP_W = 21;  // block dispersion sum
  localparam int CORR_FIRST = 8;  // later symbols 8..31 of the pairs at lags -7..7
  localparam int CORR_LANES = 24;
  localparam int LAGS = 15;
  localparam int MAX_LAG = 7;
  localparam int CORR_W = 7;  // block correlation sums, -48..48
  localparam int RING_QPSK = 1 << 19;
  localparam int RING_CMA16 = 692221;  // 13.2 * SYM_QAM_D**2

  typedef struct packed {
    logic [DISP_W-1:0]                  disp;
    logic signed [LAGS-1:0][CORR_W-1:0] corr_u;  // A_d + B_d
    logic signed [LAGS-1:0][CORR_W-1:0] corr_v;  // A_d - B_d
  } blk_stat_t;

  // X RESTART START
  localparam int START_XX = 14189;  // 4 cos(30 degrees)
  localparam int START_XY = 8192;

  function automatic tap_bank_t initial_taps();
    tap_bank_t bank = '0;
    bank[F_XX][EQ_CENTRE].re = TAP_W'(TAP_INIT);
    bank[F_YY][EQ_CENTRE].re = TAP_W'(TAP_INIT);
    return bank;
  endfunction

  localparam tap_bank_t TAP_RESET = initial_taps();

  function automatic logic signed [TAP_W-1:0] neg_sat(logic signed [TAP_W-1:0] v);
    return (v == {1'b1, {(TAP_W - 1) {1'b0}}}) ? {1'b0, {(TAP_W - 1) {1'b1}}} : -v;
  endfunction

endpackage
