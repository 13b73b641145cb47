// Adaptation types and engine schedule of the frequency-domain equalizer.
package svl_fdeq_pkg;

  import svl_pkg::*;
  import svl_eq_pkg::tap_t;
  import svl_eq_pkg::eq_phase_e;

  // FILTERS AND TAPS
  localparam int FD_FILTERS = 4;  // xx, xy, yx, yy
  localparam int FD_FILTER_W = 2;
  localparam int FD_TAP_WORDS = FD_FILTERS * FD_TAPS;  // snapshot and tap port words
  localparam int FD_TAP_AW = 9;
  localparam int FD_START_XX = 14189;  // 4 cos(30 degrees), X restart
  localparam int FD_START_XY = 8192;

  typedef tap_t [FD_TAPS-1:0] fd_filter_t;
  typedef fd_filter_t [FD_FILTERS-1:0] fd_taps_t;

  // STEPS AND ROUNDS
  localparam int FD_BIN_STAGE = 19;  // register of the bin products
  localparam int FD_FFT_LAT = 18;  // forward transform of N points, issue to result
  localparam int FD_STEP_W = 8;  // step count, modulo 256
  localparam int FD_SLOT_W = $clog2(FD_ROUND);
  localparam int FD_ROUND_W = FD_STEP_W - FD_SLOT_W;
  // marked step to the last error cycle, plus one
  localparam int FD_D_E = (LAT_FDEQ - FD_BIN_STAGE) + LAT_FOE + LAT_CPR_ERR + 4;
  localparam int FD_ERR_FIRST = FD_D_E - 4;  // marked step to the first error cycle
  localparam int FD_S_MARK = (FD_ROUND - (FD_D_E % FD_ROUND)) % FD_ROUND;
  localparam int FD_OUT_PIPE = LAT_FDEQ - FD_BIN_STAGE;  // bin products to the output port

  // SLOTS
  localparam int SLOT_ERR_X = 0;  // pass one issues
  localparam int SLOT_ERR_Y = 1;
  localparam int SLOT_E_X = FD_FFT_LAT;  // E registers written
  localparam int SLOT_E_Y = FD_FFT_LAT + 1;
  localparam int SLOT_FIFO = FD_ROUND - 2;  // spectrum read, round before pass two
  localparam int SLOT_PROD = 3;  // pass two issues, four slots
  localparam int SLOT_MUL = SLOT_PROD - 4 + FD_ROUND;  // first product multiply
  localparam int SLOT_SCALE = SLOT_PROD + FD_FFT_LAT;  // gradient scaled
  localparam int SLOT_ACC = SLOT_SCALE + 1;  // taps accumulated, four slots
  localparam int SLOT_DECIDE = FD_FFT_LAT + 8;
  localparam int SLOT_SEED = FD_FFT_LAT + 9;
  localparam int SLOT_TAPS = 7;  // pass three issues, four slots
  localparam int SLOT_CONVERT = SLOT_TAPS + FD_FFT_LAT;  // bank words formed
  localparam int SLOT_WRITE = SLOT_CONVERT + 1;  // bank written, four slots
  localparam int SLOT_FLIP = FD_ROUND - 1;

  // SPECTRA AND EXPONENTS
  localparam int FD_EXP_W = 5;
  localparam int FD_FIFO_DEPTH = 8;
  localparam int FD_STAT_DEPTH = 8;

  // BLOCK STATISTICS
  localparam int FD_DISP_LANES = 32;  // X symbols 0..31
  localparam int FD_CORR_FIRST = 16;  // first symbol j of every lag
  localparam int FD_MAX_LAG = 32;
  localparam int FD_LAGS = 2 * FD_MAX_LAG + 1;
  localparam int FD_HISTORY = FD_MAX_LAG - FD_CORR_FIRST;  // symbols of the previous block
  localparam int FD_GUARD_W = 5;  // guard count h, 32 updates
  localparam int FD_CORR_W = 13;  // M, at most 64 (P - 16)

  typedef struct packed {
    logic [15:0]          disp;  // D = S >> 5
    logic [FD_CORR_W-1:0] corr;  // M of the guard sums with this block's
    logic                 last;  // this update brings h to 32
  } fd_stat_t;

  // UPDATES IN FLIGHT
  typedef struct packed {
    logic      valid;  // a marked block
    logic      live;   // of the current update epoch
    cfg_fdeq_t cfg;    // working configuration of the marking step
    mod_e      mod;
    eq_phase_e phase;  // phase in force when it was filtered
    eq_phase_e next;   // phase decided in pass two
  } fd_update_t;

endpackage
