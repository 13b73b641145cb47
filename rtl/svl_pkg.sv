// Shared widths, sample and sideband types, configuration and latency budget.
package svl_pkg;

  // WIDTHS
  localparam int ADC_W = 8;  // ADC lane sample
  localparam int SMP_W = 10;  // FE output through EQ input
  localparam int CD_W = 16;  // CD transform data and coefficients
  localparam int SYM_W = 12;  // EQ output through demapper input
  localparam int TAP_W = 16;  // EQ tap
  localparam int PHASE_W = 16;  // binary angle, 2*pi = 2**PHASE_W
  localparam int LLR_W = 6;
  localparam int LLR_SLOTS = 4;  // LLRs per symbol on the output beat
  localparam int CNT_W = 48;  // EB sample counters
  localparam int NCO_FRAC_W = 24;  // fraction bits of the interpolator NCO
  localparam int APB_AW = 12;
  localparam int APB_DW = 32;
  localparam int COEF_AW = 8;  // CD coefficient index, N <= 256
  localparam int FILL_W = 10;  // EB fill, 4P - 1 <= 383

  // FRAME AND FILTER CONSTANTS
  localparam int OVERLAP = 64;  // CD overlap-save history
  localparam int BULK_DELAY = 32;  // CD bulk delay of every coefficient set and bypass
  localparam int EQ_TAPS = 15;
  localparam int EQ_CENTRE = 7;
  localparam int FD_TAPS = 65;  // frequency-domain equalizer, T/2 taps per filter
  localparam int FD_CENTRE = 32;
  localparam int FD_ROUND = 32;  // valid blocks per adaptation engine round
  localparam int FD_U_MIN_LOG2 = 5;  // update interval U = 2**u_log2, 32..256
  localparam int FD_U_MAX_LOG2 = 8;
  localparam int SYM_ONE = 512;  // nominal QPSK component amplitude at the EQ output
  // 16QAM levels are +/-1 and +/-3 steps, with the QPSK mean power. Pilots in a
  // 16QAM payload sit on the outer corners (+/-3 steps).
  localparam int SYM_QAM_D = 229;
  localparam int PILOT_MIN = 32;
  localparam int PILOT_MAX = 256;

  // CORDIC ANGLES
  // atan(2^-i) as a binary angle with 2^20 per turn, rounded to nearest
  localparam int CORDIC_TABLE_ITER = 16;
  localparam int CORDIC_TABLE_W = 20;
  localparam logic [CORDIC_TABLE_W-1:0] CORDIC_ATAN_TABLE[CORDIC_TABLE_ITER] = '{
      20'd131072,
      20'd77376,
      20'd40884,
      20'd20753,
      20'd10417,
      20'd5213,
      20'd2607,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41,
      20'd20,
      20'd10,
      20'd5
  };

  // LATENCY BUDGET
  localparam int LAT_FE = 10;
  localparam int LAT_CD = 40;
  localparam int LAT_INTERP = 10;
  localparam int LAT_EB = 2;
  localparam int LAT_EQ = 10;
  localparam int LAT_FDEQ = 40;
  localparam int LAT_PILOT_FD = 1;  // extra pilot delay of the wider X/Y realignment of the FD builds
  localparam int LAT_FOE = 8;
  localparam int LAT_CPR = 37;
  localparam int LAT_CPR_ERR = 38;  // CPR input to equalizer error output
  localparam int LAT_DEMAP = 6;
  localparam int D_RET = LAT_FOE + LAT_CPR_ERR;  // EQ output to error return

  function automatic int frame_len(int p);
    return 2 * p + OVERLAP;
  endfunction

  function automatic int lat_pilot(int p, int eq_fd = 0);
    return (PILOT_MAX + p - 1) / p + 6 + (eq_fd != 0 ? LAT_PILOT_FD : 0);
  endfunction

  function automatic int lat_eq(int eq_fd);
    return eq_fd != 0 ? LAT_FDEQ : LAT_EQ;
  endfunction

  function automatic int lat_total(int p, int eq_fd = 0);
    return LAT_FE + LAT_CD + LAT_INTERP + LAT_EB + lat_eq(eq_fd) + LAT_FOE + LAT_CPR +
        lat_pilot(p, eq_fd) + LAT_DEMAP;
  endfunction

  // SAMPLES
  typedef struct packed {
    logic signed [SMP_W-1:0] re;
    logic signed [SMP_W-1:0] im;
  } smp_t;

  typedef struct packed {
    logic signed [SYM_W-1:0] re;
    logic signed [SYM_W-1:0] im;
  } sym_t;

  typedef struct packed {
    logic signed [7:0] re;
    logic signed [7:0] im;
  } smp8_t;

  typedef struct packed {
    logic signed [CD_W-1:0] re;
    logic signed [CD_W-1:0] im;
  } coef_t;

  // MODES
  typedef enum logic [1:0] {
    MOD_QPSK  = 2'd0,
    MOD_16QAM = 2'd1
  } mod_e;

  typedef enum logic [1:0] {
    ERR_NONE = 2'd0,
    ERR_CMA  = 2'd1,
    ERR_RDE  = 2'd2,
    ERR_DD   = 2'd3
  } err_mode_e;

  // SIDEBANDS
  typedef struct packed {
    logic valid;
    logic epoch;
  } side_t;

  typedef struct packed {
    logic      valid;
    logic      epoch;
    err_mode_e mode;    // error the equalizer wants for this block
    logic      usable;  // equalizer past its X-only phase
    logic      mark;    // block whose errors the frequency-domain equalizer takes
  } sym_side_t;

  // CONFIGURATION
  typedef struct packed {
    logic [3:0][4:0]      deskew;      // per lane XI, XQ, YI, YQ, in samples
    logic                 dc_en;
    logic [3:0]           dc_shift;
    logic                 agc_en;
    logic [15:0]          agc_target;  // mean |x|^2 per polarization at the FE output
    logic [3:0]           agc_shift;
    logic                 frac_en;
    logic [3:0][3:0][7:0] frac_coef;   // per lane XI, XQ, YI, YQ, tap 0..3
    logic                 iq_en;
    logic [3:0]           iq_shift;
    logic [15:0]          los_low;     // power below this starts the LOS hold count
    logic [15:0]          los_high;    // power above this ends LOS
    logic [7:0]           los_hold;    // blocks below los_low before LOS
  } cfg_fe_t;

  typedef struct packed {
    logic bypass;
    logic bank;    // coefficient bank for blocks of this epoch
  } cfg_cd_t;

  typedef struct packed {
    logic        acq_en;
    logic [3:0]  acq_log2;       // acquisition window, 2**acq_log2 blocks
    logic [4:0]  kp_shift;
    logic [4:0]  ki_shift;
    logic [3:0]  lock_win_log2;  // lock detector window, 2**lock_win_log2 blocks
    logic [15:0] lock_on;        // metric at or below this enters lock
    logic [15:0] lock_off;       // metric above this leaves lock
    logic        cent_en;
    logic [4:0]  cent_shift;     // tap-centroid gain 2**-cent_shift
    logic [7:0]  cent_dead;      // tap-centroid dead band
    logic [15:0] acq_timeout;    // blocks without lock that restart acquisition, 0 never
    logic        ted_det;        // determinant form of the detector
  } cfg_tl_t;

  typedef struct packed {
    logic        freeze;
    logic        dd_en;
    logic [4:0]  mu_cma_shift;
    logic [4:0]  mu_dd_shift;
    logic [15:0] cma_x_updates;   // X-only CMA time-out
    logic [15:0] cma_xy_updates;  // length of the joint CMA phase
    logic [4:0]  mu_rde_shift;
    logic [15:0] rde_updates;     // length of the RDE phase (16QAM)
    logic [15:0] conv_thresh;     // X-only dispersion threshold
    logic [7:0]  conv_count;      // updates below conv_thresh that end X-only CMA
    logic [15:0] corr_thresh;     // X/Y output correlation that re-seeds Y
  } cfg_eq_t;

  typedef struct packed {
    logic        freeze;
    logic        dd_en;
    logic [3:0]  u_log2;          // update every 2**u_log2 valid blocks
    logic [4:0]  mu_cma_shift;
    logic [4:0]  mu_dd_shift;
    logic [4:0]  mu_rde_shift;
    logic [15:0] cma_x_updates;   // X-only CMA time-out
    logic [15:0] cma_xy_updates;  // length of the joint CMA phase
    logic [15:0] rde_updates;     // length of the RDE phase (16QAM)
    logic [15:0] conv_thresh;     // X-only dispersion threshold
    logic [7:0]  conv_count;      // updates below conv_thresh that end X-only CMA
    logic [15:0] corr_thresh;     // X/Y output correlation that re-seeds Y
  } cfg_fdeq_t;

  typedef struct packed {
    logic               en;
    logic [3:0]         win_log2;   // estimator window, 2**win_log2 blocks
    logic [3:0]         avg_shift;
    logic [PHASE_W-1:0] dw_manual;  // per-symbol phase step when disabled
  } cfg_foe_t;

  typedef struct packed {
    logic        vv_en;
    logic [4:0]  vv_n;           // half window, 2N+1 symbols
    logic        dpll_en;
    logic [3:0]  kp_shift;       // Kp = 2**-kp_shift
    logic [4:0]  ki_shift;       // Ki = 2**-ki_shift
    logic        l2;             // integral latency L = 2P instead of P
    logic        aid_en;         // frequency-aided pull-in
    logic [3:0]  aid_shift;      // aid gain 2**-aid_shift
    logic [7:0]  aid_count;      // blocks below aid_thresh that close the aid
    logic [15:0] aid_thresh;     // residual frequency that closes the aid
    logic [15:0] nolock_blocks;  // blocks without lock that clear the frequency, 0 never
    logic [15:0] reopen_thresh;  // slow residual frequency that reopens the aid, 0 never
    logic [3:0]  reopen_shift;   // slow average over 2**reopen_shift blocks
    logic [11:0] reopen_count;   // blocks above reopen_thresh that reopen the aid
  } cfg_cpr_t;

  typedef struct packed {
    logic [8:0] spacing;     // S, 32..256
    logic [3:0] lock_count;  // consecutive pilot matches to lock
    logic [5:0] err_limit;   // pilot errors in 64 that drop lock
    logic       diff_en;     // differential decoding of the data symbols
  } cfg_pilot_t;

  typedef struct packed {
    logic [3:0] noise_shift;  // leak of the noise average
  } cfg_demap_t;

  typedef struct packed {
    mod_e       mod;
    cfg_fe_t    fe;
    cfg_cd_t    cd;
    cfg_tl_t    tl;
    cfg_eq_t    eq;
    cfg_fdeq_t  fdeq;
    cfg_foe_t   foe;
    cfg_cpr_t   cpr;
    cfg_pilot_t pilot;
    cfg_demap_t demap;
  } cfg_t;

  // STATUS
  typedef struct packed {
    logic [1:0][15:0] agc_gain;  // per polarization
    logic             los;
    logic [1:0][15:0] power;     // block power per polarization
    logic [1:0][15:0] iq_rho;    // IQ correlation estimate per polarization
  } stat_fe_t;

  typedef struct packed {
    logic               acq_done;
    logic               lock;
    logic signed [31:0] freq;         // loop integrator
    logic [15:0]        lock_metric;
    logic               acq_restart;  // acquisition time-out pulse, restarts the loops behind
  } stat_tl_t;

  typedef struct packed {
    logic [FILL_W-1:0] fill;
    logic [CNT_W-1:0]  wr_count;
    logic [CNT_W-1:0]  rd_count;
  } stat_eb_t;

  typedef struct packed {
    logic [2:0] phase;  // start-up sequence state
    logic [15:0] updates;
    logic [7:0] restarts;  // X-only CMA time-outs
    logic [7:0] reseeds;  // Y re-seeds by the correlation guard
    logic signed [15:0] centroid;
  } stat_eq_t;

  typedef struct packed {
    logic signed [PHASE_W-1:0] dw;  // current per-symbol phase step
  } stat_foe_t;

  typedef struct packed {
    logic signed [1:0][PHASE_W-1:0] freq;  // integral path per polarization
    logic [1:0]                     lock;  // aid off, per polarization
  } stat_cpr_t;

  typedef struct packed {
    logic [1:0]       lock;
    logic [1:0][15:0] err_count;   // pilot errors since restart
    logic [1:0][15:0] slip_count;  // confirmed quadrant slips since restart
    logic [1:0][7:0]  offset;      // found pilot position
  } stat_pilot_t;

  typedef struct packed {
    logic [31:0]      drop_count;
    logic [1:0][15:0] noise;       // sigma^2 per polarization
    logic [1:0][15:0] signal;      // mean |z|^2 per polarization
  } stat_demap_t;

  typedef struct packed {
    stat_fe_t          fe;
    stat_tl_t          tl;
    stat_eb_t          eb;
    logic [FILL_W-1:0] eb_fill_min;
    logic [FILL_W-1:0] eb_fill_max;
    stat_eq_t          eq;
    stat_foe_t         foe;
    stat_cpr_t         cpr;
    stat_pilot_t       pilot;
    stat_demap_t       demap;
    logic [1:0][7:0]   snr;               // per polarization, 0.25 dB steps
    logic [7:0]        los_count;
    logic [7:0]        tl_loss_count;
    logic [7:0]        pilot_loss_count;
    logic [7:0]        tl_restart_count;  // acquisition time-outs
    logic [7:0]        cpr_loss_count;
  } mon_snap_t;

  // INTERRUPT SOURCES
  typedef enum int {
    IRQ_DROP       = 0,
    IRQ_PILOT_LOSS = 1,
    IRQ_TL_LOSS    = 2,
    IRQ_LOS        = 3,
    IRQ_CPR_LOSS   = 4
  } irq_e;
  localparam int IRQ_N = 5;

endpackage
