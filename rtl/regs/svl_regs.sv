// APB4 register block with shadow configuration, data-aligned commit and interrupts.
module svl_regs
  import svl_pkg::*;
#(
    parameter int P     = 32,
    parameter int EQ_FD = 0    // frequency-domain equalizer registers in place of the 15-tap ones
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic      [ APB_AW-1:0] paddr_i,
    input  logic      [ APB_DW-1:0] pwdata_i,
    input  logic      [        3:0] pstrb_i,
    input  logic      [        2:0] pprot_i,
    output logic      [ APB_DW-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,
    // configuration
    output cfg_t                    cfg_o,
    output logic                    epoch_o,
    output logic                    restart_o,
    // CD coefficient banks
    output logic                    coef_we_o,
    output logic                    coef_bank_o,
    output logic      [COEF_AW-1:0] coef_addr_o,
    output coef_t                   coef_wdata_o,
    input  coef_t                   coef_rdata_i,
    input  logic                    cd_bank_use_i,
    // equalizer tap snapshot and tap writes
    output logic                    tap_snap_o,
    output logic                    tap_we_o,
    output logic      [        8:0] tap_addr_o,
    output logic      [       31:0] tap_wdata_o,
    input  logic      [       31:0] tap_rdata_i,
    // drain and status
    input  logic                    los_i,
    input  logic      [        1:0] cpr_lock_i,
    input  logic                    out_epoch_i,
    output logic                    snapshot_o,
    input  mon_snap_t               snap_i,
    input  logic      [  IRQ_N-1:0] irq_src_i,
    output logic                    irq_o
);

  `include "svl_assert.svh"

  localparam int N = frame_len(P);
  localparam logic [31:0] ID_VALUE = 32'h5356_4C01;
  localparam logic [3:0] KP_RESET = (P == 32) ? 4'd5 : 4'd6;
  localparam logic [4:0] TL_KP_RESET = (P == 32) ? 5'd8 : 5'd11;
  localparam logic [4:0] TL_KI_RESET = (P == 32) ? 5'd7 : 5'd10;
  // An equalizer update sums the errors of P symbols, so the large build steps finer.
  localparam logic [4:0] MU_CMA_RESET = (P == 32) ? 5'd12 : 5'd13;
  localparam logic [4:0] MU_DD_RESET = (P == 32) ? 5'd12 : 5'd13;
  localparam logic [4:0] MU_RDE_RESET = (P == 32) ? 5'd13 : 5'd14;
  localparam logic [4:0] FD_MU_CMA_RESET = (P == 32) ? 5'd9 : 5'd10;
  localparam logic [4:0] FD_MU_DD_RESET = (P == 32) ? 5'd9 : 5'd10;
  localparam logic [4:0] FD_MU_RDE_RESET = (P == 32) ? 5'd10 : 5'd11;
  localparam logic AID_EN_RESET = 1'b1;
  localparam logic [3:0] AID_SHIFT_RESET = 4'd3;
  localparam logic [7:0] AID_COUNT_RESET = 8'd16;
  localparam logic [15:0] AID_THRESH_RESET = 16'd1049;
  localparam logic [15:0] NOLOCK_RESET = 16'd1536;
  localparam logic [15:0] REOPEN_THRESH_RESET = (P == 32) ? 16'd2048 : 16'd640;
  localparam logic [3:0] REOPEN_SHIFT_RESET = 4'd9;
  localparam logic [11:0] REOPEN_COUNT_RESET = 12'd64;
  localparam logic [15:0] TL_ACQ_TIMEOUT_RESET = (P == 32) ? 16'd1024 : 16'd384;
  localparam logic [3:0] U_LOG2_MIN = 4'(FD_U_MIN_LOG2);
  localparam logic [3:0] U_LOG2_MAX = 4'(FD_U_MAX_LOG2);

  // ADDRESS MAP
  localparam int unsigned WordW = APB_AW - 2;
  typedef logic [WordW-1:0] word_addr_t;

  localparam word_addr_t AddrId = word_addr_t'('h000 >> 2);
  localparam word_addr_t AddrBuild = word_addr_t'('h004 >> 2);
  localparam word_addr_t AddrLatency = word_addr_t'('h008 >> 2);
  localparam word_addr_t AddrCtrl = word_addr_t'('h010 >> 2);
  localparam word_addr_t AddrStatus = word_addr_t'('h014 >> 2);
  localparam word_addr_t AddrIrqStatus = word_addr_t'('h018 >> 2);
  localparam word_addr_t AddrIrqEnable = word_addr_t'('h01C >> 2);
  localparam word_addr_t AddrMode = word_addr_t'('h040 >> 2);
  localparam word_addr_t AddrFeDeskew = word_addr_t'('h044 >> 2);
  localparam word_addr_t AddrFeCtrl = word_addr_t'('h048 >> 2);
  localparam word_addr_t AddrFeAgc = word_addr_t'('h04C >> 2);
  localparam word_addr_t AddrCdCtrl = word_addr_t'('h050 >> 2);
  localparam word_addr_t AddrTlCtrl = word_addr_t'('h054 >> 2);
  localparam word_addr_t AddrEqCtrl = word_addr_t'('h058 >> 2);
  localparam word_addr_t AddrEqCmaLen = word_addr_t'('h05C >> 2);
  localparam word_addr_t AddrFoeCtrl = word_addr_t'('h060 >> 2);
  localparam word_addr_t AddrFoeDw = word_addr_t'('h064 >> 2);
  localparam word_addr_t AddrCprCtrl = word_addr_t'('h068 >> 2);
  localparam word_addr_t AddrPilotCtrl = word_addr_t'('h06C >> 2);
  localparam word_addr_t AddrDemapCtrl = word_addr_t'('h070 >> 2);
  localparam word_addr_t AddrFeFracXi = word_addr_t'('h074 >> 2);
  localparam word_addr_t AddrFeFracXq = word_addr_t'('h078 >> 2);
  localparam word_addr_t AddrFeFracYi = word_addr_t'('h07C >> 2);
  localparam word_addr_t AddrFeFracYq = word_addr_t'('h080 >> 2);
  localparam word_addr_t AddrFeLos = word_addr_t'('h084 >> 2);
  localparam word_addr_t AddrFeLosHold = word_addr_t'('h088 >> 2);
  localparam word_addr_t AddrTlLock = word_addr_t'('h08C >> 2);
  localparam word_addr_t AddrTlCent = word_addr_t'('h090 >> 2);
  localparam word_addr_t AddrEqConv = word_addr_t'('h094 >> 2);
  localparam word_addr_t AddrEqRdeLen = word_addr_t'('h098 >> 2);
  localparam word_addr_t AddrEqCorr = word_addr_t'('h09C >> 2);
  localparam word_addr_t AddrCprAid = word_addr_t'('h0A0 >> 2);
  localparam word_addr_t AddrCprNolock = word_addr_t'('h0A4 >> 2);
  localparam word_addr_t AddrTlAcq = word_addr_t'('h0A8 >> 2);
  localparam word_addr_t AddrCprReopen = word_addr_t'('h0AC >> 2);
  localparam word_addr_t AddrSnapFirst = word_addr_t'('h100 >> 2);
  localparam word_addr_t AddrSnapLast = word_addr_t'('h160 >> 2);
  localparam word_addr_t AddrTapFirst = word_addr_t'('h200 >> 2);
  localparam word_addr_t AddrCoefFirst = word_addr_t'('h400 >> 2);
  localparam word_addr_t AddrFdTapFirst = word_addr_t'('h800 >> 2);
  localparam word_addr_t AddrFdCtrl = word_addr_t'('hC40 >> 2);
  localparam word_addr_t AddrFdCmaLen = word_addr_t'('hC44 >> 2);
  localparam word_addr_t AddrFdConv = word_addr_t'('hC48 >> 2);
  localparam word_addr_t AddrFdRdeLen = word_addr_t'('hC4C >> 2);
  localparam word_addr_t AddrFdCorr = word_addr_t'('hC50 >> 2);
  localparam int TapWords = 4 * EQ_TAPS;
  localparam int FdTapWords = 4 * FD_TAPS;

  localparam int CtrlCommit = 0;
  localparam int CtrlSwap = 1;
  localparam int CtrlRelock = 2;
  localparam int CtrlSnapshot = 3;
  localparam int CtrlTapSnapshot = 4;

  // RESET CONFIGURATION
  function automatic cfg_t cfg_reset();
    cfg_t cfg;
    cfg = '0;
    cfg.mod = MOD_QPSK;
    cfg.fe.dc_en = 1'b1;
    cfg.fe.dc_shift = 4'd4;
    cfg.fe.agc_en = 1'b1;
    cfg.fe.agc_shift = 4'd4;
    cfg.fe.agc_target = 16'd32768;
    for (int lane = 0; lane < 4; lane++) begin
      cfg.fe.frac_coef[lane][1] = 8'd64;
    end
    cfg.fe.iq_shift = 4'd6;
    cfg.fe.los_low = 16'd64;
    cfg.fe.los_high = 16'd128;
    cfg.fe.los_hold = 8'd16;
    cfg.cd.bypass = 1'b1;
    cfg.tl.acq_en = 1'b1;
    cfg.tl.acq_log2 = (P == 32) ? 4'd7 : 4'd6;
    cfg.tl.kp_shift = TL_KP_RESET;
    cfg.tl.ki_shift = TL_KI_RESET;
    cfg.tl.lock_win_log2 = (P == 32) ? 4'd7 : 4'd5;
    cfg.tl.lock_on = 16'd31457;
    cfg.tl.lock_off = 16'd32113;
    cfg.tl.cent_shift = 5'd5;
    cfg.tl.cent_dead = 8'd128;
    cfg.tl.acq_timeout = TL_ACQ_TIMEOUT_RESET;
    if (EQ_FD == 0) begin
      cfg.eq.dd_en = 1'b1;
      cfg.eq.mu_cma_shift = MU_CMA_RESET;
      cfg.eq.mu_dd_shift = MU_DD_RESET;
      cfg.eq.cma_x_updates = 16'd256;
      cfg.eq.cma_xy_updates = 16'd256;
      cfg.eq.mu_rde_shift = MU_RDE_RESET;
      cfg.eq.rde_updates = 16'd256;
      cfg.eq.conv_thresh = 16'd4096;
      cfg.eq.conv_count = 8'd8;
      cfg.eq.corr_thresh = 16'd32768;
    end else begin
      cfg.fdeq.dd_en = 1'b1;
      cfg.fdeq.u_log2 = U_LOG2_MIN;
      cfg.fdeq.mu_cma_shift = FD_MU_CMA_RESET;
      cfg.fdeq.mu_dd_shift = FD_MU_DD_RESET;
      cfg.fdeq.mu_rde_shift = FD_MU_RDE_RESET;
      cfg.fdeq.cma_x_updates = 16'd64;
      cfg.fdeq.cma_xy_updates = 16'd64;
      cfg.fdeq.rde_updates = 16'd64;
      cfg.fdeq.conv_thresh = 16'd4096;
      cfg.fdeq.conv_count = 8'd4;
      cfg.fdeq.corr_thresh = 16'd32768;
    end
    cfg.foe.en = 1'b1;
    cfg.foe.win_log2 = 4'd4;
    cfg.foe.avg_shift = 4'd3;
    cfg.cpr.dpll_en = 1'b1;
    cfg.cpr.vv_n = 5'd8;
    cfg.cpr.kp_shift = KP_RESET;
    cfg.cpr.ki_shift = 5'd10;
    cfg.cpr.aid_en = AID_EN_RESET;
    cfg.cpr.aid_shift = AID_SHIFT_RESET;
    cfg.cpr.aid_count = AID_COUNT_RESET;
    cfg.cpr.aid_thresh = AID_THRESH_RESET;
    cfg.cpr.nolock_blocks = NOLOCK_RESET;
    cfg.cpr.reopen_thresh = REOPEN_THRESH_RESET;
    cfg.cpr.reopen_shift = REOPEN_SHIFT_RESET;
    cfg.cpr.reopen_count = REOPEN_COUNT_RESET;
    cfg.pilot.spacing = 9'd64;
    cfg.pilot.lock_count = 4'd4;
    cfg.pilot.err_limit = 6'd8;
    cfg.demap.noise_shift = 4'd6;
    return cfg;
  endfunction

  // SHADOW REGISTER FIELDS
  function automatic logic [31:0] cfg_word(cfg_t cfg, word_addr_t addr);
    logic [31:0] word;
    word = '0;
    unique case (addr)
      AddrMode:      word[0] = (cfg.mod == MOD_16QAM);
      AddrFeDeskew: begin
        word[4:0]   = cfg.fe.deskew[0];
        word[12:8]  = cfg.fe.deskew[1];
        word[20:16] = cfg.fe.deskew[2];
        word[28:24] = cfg.fe.deskew[3];
      end
      AddrFeCtrl: begin
        word[0]     = cfg.fe.dc_en;
        word[7:4]   = cfg.fe.dc_shift;
        word[8]     = cfg.fe.agc_en;
        word[15:12] = cfg.fe.agc_shift;
        word[16]    = cfg.fe.frac_en;
        word[20]    = cfg.fe.iq_en;
        word[27:24] = cfg.fe.iq_shift;
      end
      AddrFeAgc:     word[15:0] = cfg.fe.agc_target;
      AddrFeFracXi:  word = cfg.fe.frac_coef[0];
      AddrFeFracXq:  word = cfg.fe.frac_coef[1];
      AddrFeFracYi:  word = cfg.fe.frac_coef[2];
      AddrFeFracYq:  word = cfg.fe.frac_coef[3];
      AddrFeLos:     word = {cfg.fe.los_high, cfg.fe.los_low};
      AddrFeLosHold: word[7:0] = cfg.fe.los_hold;
      AddrCdCtrl:    word[0] = cfg.cd.bypass;
      AddrTlCtrl: begin
        word[0]     = cfg.tl.acq_en;
        word[1]     = cfg.tl.ted_det;
        word[7:4]   = cfg.tl.acq_log2;
        word[12:8]  = cfg.tl.kp_shift;
        word[20:16] = cfg.tl.ki_shift;
        word[27:24] = cfg.tl.lock_win_log2;
      end
      AddrTlLock:    word = {cfg.tl.lock_off, cfg.tl.lock_on};
      AddrTlCent: begin
        word[0]     = cfg.tl.cent_en;
        word[12:8]  = cfg.tl.cent_shift;
        word[23:16] = cfg.tl.cent_dead;
      end
      AddrEqCtrl: begin
        word[0]     = cfg.eq.freeze;
        word[1]     = cfg.eq.dd_en;
        word[12:8]  = cfg.eq.mu_cma_shift;
        word[20:16] = cfg.eq.mu_dd_shift;
        word[28:24] = cfg.eq.mu_rde_shift;
      end
      AddrEqConv: begin
        word[15:0]  = cfg.eq.conv_thresh;
        word[23:16] = cfg.eq.conv_count;
      end
      AddrEqRdeLen:  word[15:0] = cfg.eq.rde_updates;
      AddrEqCorr:    word[15:0] = cfg.eq.corr_thresh;
      AddrEqCmaLen: begin
        word[15:0]  = cfg.eq.cma_x_updates;
        word[31:16] = cfg.eq.cma_xy_updates;
      end
      AddrFoeCtrl: begin
        word[0]     = cfg.foe.en;
        word[11:8]  = cfg.foe.win_log2;
        word[19:16] = cfg.foe.avg_shift;
      end
      AddrFoeDw:     word[15:0] = cfg.foe.dw_manual;
      AddrCprCtrl: begin
        word[0]     = cfg.cpr.vv_en;
        word[1]     = cfg.cpr.dpll_en;
        word[2]     = cfg.cpr.l2;
        word[12:8]  = cfg.cpr.vv_n;
        word[19:16] = cfg.cpr.kp_shift;
        word[28:24] = cfg.cpr.ki_shift;
      end
      AddrCprAid: begin
        word[0]     = cfg.cpr.aid_en;
        word[7:4]   = cfg.cpr.aid_shift;
        word[15:8]  = cfg.cpr.aid_count;
        word[31:16] = cfg.cpr.aid_thresh;
      end
      AddrCprNolock: word[15:0] = cfg.cpr.nolock_blocks;
      AddrTlAcq:     word[15:0] = cfg.tl.acq_timeout;
      AddrCprReopen: begin
        word[15:0]  = cfg.cpr.reopen_thresh;
        word[19:16] = cfg.cpr.reopen_shift;
        word[31:20] = cfg.cpr.reopen_count;
      end
      AddrPilotCtrl: begin
        word[8:0]   = cfg.pilot.spacing;
        word[15:12] = cfg.pilot.lock_count;
        word[21:16] = cfg.pilot.err_limit;
        word[24]    = cfg.pilot.diff_en;
      end
      AddrDemapCtrl: word[3:0] = cfg.demap.noise_shift;
      AddrFdCtrl: begin
        word[0]     = cfg.fdeq.freeze;
        word[1]     = cfg.fdeq.dd_en;
        word[7:4]   = cfg.fdeq.u_log2;
        word[12:8]  = cfg.fdeq.mu_cma_shift;
        word[20:16] = cfg.fdeq.mu_dd_shift;
        word[28:24] = cfg.fdeq.mu_rde_shift;
      end
      AddrFdCmaLen: begin
        word[15:0]  = cfg.fdeq.cma_x_updates;
        word[31:16] = cfg.fdeq.cma_xy_updates;
      end
      AddrFdConv: begin
        word[15:0]  = cfg.fdeq.conv_thresh;
        word[23:16] = cfg.fdeq.conv_count;
      end
      AddrFdRdeLen:  word[15:0] = cfg.fdeq.rde_updates;
      AddrFdCorr:    word[15:0] = cfg.fdeq.corr_thresh;
      default:       word = '0;
    endcase
    return word;
  endfunction

  // U is stored within its range, so a read shows the interval in use.
  function automatic logic [3:0] u_limit(logic [3:0] value);
    if (value < U_LOG2_MIN) return U_LOG2_MIN;
    if (value > U_LOG2_MAX) return U_LOG2_MAX;
    return value;
  endfunction

  function automatic cfg_t cfg_write(cfg_t cfg, word_addr_t addr, logic [31:0] word);
    cfg_t next;
    next = cfg;
    unique case (addr)
      AddrMode:      next.mod = word[0] ? MOD_16QAM : MOD_QPSK;
      AddrFeDeskew: begin
        next.fe.deskew[0] = word[4:0];
        next.fe.deskew[1] = word[12:8];
        next.fe.deskew[2] = word[20:16];
        next.fe.deskew[3] = word[28:24];
      end
      AddrFeCtrl: begin
        next.fe.dc_en     = word[0];
        next.fe.dc_shift  = word[7:4];
        next.fe.agc_en    = word[8];
        next.fe.agc_shift = word[15:12];
        next.fe.frac_en   = word[16];
        next.fe.iq_en     = word[20];
        next.fe.iq_shift  = word[27:24];
      end
      AddrFeAgc:     next.fe.agc_target = word[15:0];
      AddrFeFracXi:  next.fe.frac_coef[0] = word;
      AddrFeFracXq:  next.fe.frac_coef[1] = word;
      AddrFeFracYi:  next.fe.frac_coef[2] = word;
      AddrFeFracYq:  next.fe.frac_coef[3] = word;
      AddrFeLos: begin
        next.fe.los_low  = word[15:0];
        next.fe.los_high = word[31:16];
      end
      AddrFeLosHold: next.fe.los_hold = word[7:0];
      AddrCdCtrl:    next.cd.bypass = word[0];
      AddrTlCtrl: begin
        next.tl.acq_en = word[0];
        next.tl.ted_det = word[1];
        next.tl.acq_log2 = word[7:4];
        next.tl.kp_shift = word[12:8];
        next.tl.ki_shift = word[20:16];
        next.tl.lock_win_log2 = word[27:24];
      end
      AddrTlLock: begin
        next.tl.lock_on  = word[15:0];
        next.tl.lock_off = word[31:16];
      end
      AddrTlCent: begin
        next.tl.cent_en    = word[0];
        next.tl.cent_shift = word[12:8];
        next.tl.cent_dead  = word[23:16];
      end
      AddrEqCtrl: begin
        next.eq.freeze       = word[0];
        next.eq.dd_en        = word[1];
        next.eq.mu_cma_shift = word[12:8];
        next.eq.mu_dd_shift  = word[20:16];
        next.eq.mu_rde_shift = word[28:24];
      end
      AddrEqConv: begin
        next.eq.conv_thresh = word[15:0];
        next.eq.conv_count  = word[23:16];
      end
      AddrEqRdeLen:  next.eq.rde_updates = word[15:0];
      AddrEqCorr:    next.eq.corr_thresh = word[15:0];
      AddrEqCmaLen: begin
        next.eq.cma_x_updates  = word[15:0];
        next.eq.cma_xy_updates = word[31:16];
      end
      AddrFoeCtrl: begin
        next.foe.en        = word[0];
        next.foe.win_log2  = word[11:8];
        next.foe.avg_shift = word[19:16];
      end
      AddrFoeDw:     next.foe.dw_manual = word[15:0];
      AddrCprCtrl: begin
        next.cpr.vv_en    = word[0];
        next.cpr.dpll_en  = word[1];
        next.cpr.l2       = word[2];
        next.cpr.vv_n     = word[12:8];
        next.cpr.kp_shift = word[19:16];
        next.cpr.ki_shift = word[28:24];
      end
      AddrCprAid: begin
        next.cpr.aid_en     = word[0];
        next.cpr.aid_shift  = word[7:4];
        next.cpr.aid_count  = word[15:8];
        next.cpr.aid_thresh = word[31:16];
      end
      AddrCprNolock: next.cpr.nolock_blocks = word[15:0];
      AddrTlAcq:     next.tl.acq_timeout = word[15:0];
      AddrCprReopen: begin
        next.cpr.reopen_thresh = word[15:0];
        next.cpr.reopen_shift  = word[19:16];
        next.cpr.reopen_count  = word[31:20];
      end
      AddrPilotCtrl: begin
        next.pilot.spacing    = word[8:0];
        next.pilot.lock_count = word[15:12];
        next.pilot.err_limit  = word[21:16];
        next.pilot.diff_en    = word[24];
      end
      AddrDemapCtrl: next.demap.noise_shift = word[3:0];
      AddrFdCtrl: begin
        next.fdeq.freeze       = word[0];
        next.fdeq.dd_en        = word[1];
        next.fdeq.u_log2       = u_limit(word[7:4]);
        next.fdeq.mu_cma_shift = word[12:8];
        next.fdeq.mu_dd_shift  = word[20:16];
        next.fdeq.mu_rde_shift = word[28:24];
      end
      AddrFdCmaLen: begin
        next.fdeq.cma_x_updates  = word[15:0];
        next.fdeq.cma_xy_updates = word[31:16];
      end
      AddrFdConv: begin
        next.fdeq.conv_thresh = word[15:0];
        next.fdeq.conv_count  = word[23:16];
      end
      AddrFdRdeLen:  next.fdeq.rde_updates = word[15:0];
      AddrFdCorr:    next.fdeq.corr_thresh = word[15:0];
      default:       next = cfg;
    endcase
    return next;
  endfunction

  function automatic logic [31:0] merge_strb(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] word;
    for (int b = 0; b < 4; b++) begin
      word[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return word;
  endfunction

  // SNAPSHOT READBACK
  function automatic logic [31:0] snap_word(mon_snap_t snap, word_addr_t addr);
    logic [31:0] word;
    word = '0;
    unique case (addr)
      word_addr_t'('h100 >> 2): word = {snap.fe.agc_gain[1], snap.fe.agc_gain[0]};
      word_addr_t'('h104 >> 2): word[0] = snap.fe.los;
      word_addr_t'('h108 >> 2): word[1:0] = {snap.tl.lock, snap.tl.acq_done};
      word_addr_t'('h10C >> 2): word = snap.tl.freq;
      word_addr_t'('h110 >> 2): begin
        word[9:0]   = snap.eb.fill;
        word[19:10] = snap.eb_fill_min;
        word[29:20] = snap.eb_fill_max;
      end
      word_addr_t'('h114 >> 2): word = snap.eb.wr_count[31:0];
      word_addr_t'('h118 >> 2): word[15:0] = snap.eb.wr_count[47:32];
      word_addr_t'('h11C >> 2): word = snap.eb.rd_count[31:0];
      word_addr_t'('h120 >> 2): word[15:0] = snap.eb.rd_count[47:32];
      word_addr_t'('h124 >> 2): begin
        word[2:0]   = snap.eq.phase;
        word[31:16] = snap.eq.updates;
      end
      word_addr_t'('h128 >> 2): word[15:0] = snap.foe.dw;
      word_addr_t'('h12C >> 2): word = {snap.cpr.freq[1], snap.cpr.freq[0]};
      word_addr_t'('h130 >> 2): begin
        word[1:0]   = snap.pilot.lock;
        word[15:8]  = snap.pilot.offset[0];
        word[23:16] = snap.pilot.offset[1];
      end
      word_addr_t'('h134 >> 2): word = {snap.pilot.err_count[1], snap.pilot.err_count[0]};
      word_addr_t'('h138 >> 2): word = {snap.pilot.slip_count[1], snap.pilot.slip_count[0]};
      word_addr_t'('h13C >> 2): word = snap.demap.drop_count;
      word_addr_t'('h140 >> 2): word = {snap.demap.noise[1], snap.demap.noise[0]};
      word_addr_t'('h144 >> 2): word = {snap.fe.power[1], snap.fe.power[0]};
      word_addr_t'('h148 >> 2): word = {snap.fe.iq_rho[1], snap.fe.iq_rho[0]};
      word_addr_t'('h14C >> 2): word[15:0] = snap.tl.lock_metric;
      word_addr_t'('h150 >> 2): word = {snap.eq.centroid, snap.eq.reseeds, snap.eq.restarts};
      word_addr_t'('h154 >> 2): word = {snap.demap.signal[1], snap.demap.signal[0]};
      word_addr_t'('h158 >> 2): word[15:0] = {snap.snr[1], snap.snr[0]};
      word_addr_t'('h15C >> 2): begin
        word[7:0]   = snap.los_count;
        word[15:8]  = snap.tl_loss_count;
        word[23:16] = snap.pilot_loss_count;
        word[31:24] = snap.tl_restart_count;
      end
      word_addr_t'('h160 >> 2): begin
        word[1:0]  = snap.cpr.lock;
        word[15:8] = snap.cpr_loss_count;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  // APB PHASES
  logic       ready_q;
  logic       access;
  word_addr_t word_addr;
  logic       is_config;
  logic       is_ctrl;
  logic       is_snap;
  logic       is_tap;
  logic       is_eq_config;
  logic       is_fd_config;
  logic       is_fd_tap;
  logic       is_absent;  // registers of the equalizer that the build does not have
  logic       is_tap_window;
  logic       is_coef;
  logic       is_coef_window;
  logic       is_known;
  logic       is_read_only;

  assign access = psel_i && penable_i && ready_q;
  assign word_addr = paddr_i[APB_AW-1:2];

  always_comb begin
    unique case (word_addr)
      AddrMode, AddrFeDeskew, AddrFeCtrl, AddrFeAgc, AddrCdCtrl, AddrTlCtrl, AddrEqCtrl,
          AddrEqCmaLen, AddrFoeCtrl, AddrFoeDw, AddrCprCtrl, AddrPilotCtrl, AddrDemapCtrl,
          AddrFeFracXi, AddrFeFracXq, AddrFeFracYi, AddrFeFracYq, AddrFeLos, AddrFeLosHold,
          AddrTlLock, AddrTlCent, AddrEqConv, AddrEqRdeLen, AddrEqCorr, AddrCprAid, AddrCprNolock,
          AddrTlAcq, AddrCprReopen, AddrFdCtrl, AddrFdCmaLen, AddrFdConv, AddrFdRdeLen, AddrFdCorr:
      is_config = 1'b1;
      default: is_config = 1'b0;
    endcase
  end

  always_comb begin
    unique case (word_addr)
      AddrEqCtrl, AddrEqCmaLen, AddrEqConv, AddrEqRdeLen, AddrEqCorr: is_eq_config = 1'b1;
      default: is_eq_config = 1'b0;
    endcase
  end

  assign is_fd_config = (word_addr >= AddrFdCtrl) && (word_addr <= AddrFdCorr);
  assign is_fd_tap = (word_addr >= AddrFdTapFirst)
      && (word_addr < AddrFdTapFirst + word_addr_t'(FdTapWords));

  assign is_ctrl = (word_addr == AddrCtrl);
  assign is_snap = (word_addr >= AddrSnapFirst) && (word_addr <= AddrSnapLast);
  assign is_tap = (word_addr >= AddrTapFirst) && (word_addr < AddrTapFirst + word_addr_t'(TapWords));
  assign is_coef_window = (word_addr >= AddrCoefFirst)
      && (word_addr < AddrCoefFirst + word_addr_t'(256));
  assign is_coef = is_coef_window && (word_addr - AddrCoefFirst < word_addr_t'(N));
  assign is_read_only = is_snap || is_tap || (word_addr == AddrId) || (word_addr == AddrBuild)
      || (word_addr == AddrLatency) || (word_addr == AddrStatus);
  assign is_known = is_config || is_read_only || is_coef_window || is_ctrl || is_fd_tap
      || (word_addr == AddrIrqStatus) || (word_addr == AddrIrqEnable);
  assign is_absent = (EQ_FD != 0) ? (is_eq_config || is_tap) : (is_fd_config || is_fd_tap);
  assign is_tap_window = (EQ_FD != 0) ? is_fd_tap : is_tap;

  // STATE
  cfg_t             shadow_q;
  cfg_t             active_q;
  logic             epoch_q;
  logic             pending_q;
  logic             restart_q;
  logic [IRQ_N-1:0] irq_status_q;
  logic [IRQ_N-1:0] irq_enable_q;
  logic             irq_q;
  logic [     31:0] rdata_q;
  logic             swap_pending;

  assign swap_pending = (cd_bank_use_i != active_q.cd.bank);

  // ERROR AND WRITE STROBES
  logic        error;
  logic        write_ok;
  logic        ctrl_write;
  logic        commit;
  logic [31:0] ctrl_bits;

  assign ctrl_bits = pstrb_i[0] ? pwdata_i : '0;

  always_comb begin
    error = 1'b0;
    if (!is_known) begin
      error = 1'b1;
    end else if (pwrite_i) begin
      if (is_read_only || is_absent) begin
        error = 1'b1;
      end else if (is_coef_window && (!is_coef || swap_pending)) begin
        error = 1'b1;
      end else if (is_ctrl && ctrl_bits[CtrlCommit] && pending_q) begin
        error = 1'b1;
      end
    end
  end

  assign write_ok = access && pwrite_i && !error;
  assign ctrl_write = write_ok && is_ctrl;
  assign commit = ctrl_write && ctrl_bits[CtrlCommit];

  // SHADOW AND ACTIVE CONFIGURATION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= cfg_reset();
      active_q <= cfg_reset();
      epoch_q  <= 1'b0;
    end else begin
      if (write_ok && is_config) begin
        shadow_q <= cfg_write(shadow_q, word_addr,
                              merge_strb(cfg_word(shadow_q, word_addr), pwdata_i, pstrb_i));
      end
      if (commit) begin
        active_q <= shadow_q;
        active_q.cd.bank <= active_q.cd.bank ^ ctrl_bits[CtrlSwap];
        epoch_q <= !epoch_q;
      end
    end
  end

  // Pending clears once a block of the current epoch reaches the demapper.
  logic pending_d;

  always_comb begin
    pending_d = pending_q;
    if (commit) begin
      pending_d = 1'b1;
    end else if (out_epoch_i == epoch_q) begin
      pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= pending_d;
    end
  end

  // WRITE STROBES TO OTHER UNITS
  // The strobes are registered at the end of the setup phase, because APB holds
  // the address and data until the access phase, which always follows and
  // completes. The coefficient strobe still drops in the access cycle while a
  // bank swap is pending, because the CD unit may finish the swap at that edge.
  logic        setup;
  logic        coef_write_q;
  logic        snapshot_q;
  logic        tap_snap_q;
  logic [31:0] wdata_q;
  logic [ 3:0] strb_q;
  logic        ctrl_next;

  assign setup = psel_i && !access;
  assign ctrl_next = setup && pwrite_i && is_ctrl && !(ctrl_bits[CtrlCommit] && pending_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_write_q <= 1'b0;
      snapshot_q   <= 1'b0;
      tap_snap_q   <= 1'b0;
    end else begin
      coef_write_q <= setup && pwrite_i && is_coef;
      snapshot_q   <= ctrl_next && ctrl_bits[CtrlSnapshot];
      tap_snap_q   <= ctrl_next && ctrl_bits[CtrlTapSnapshot];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_q <= '0;
      strb_q  <= '0;
    end else if (setup) begin
      wdata_q <= pwdata_i;
      strb_q  <= pstrb_i;
    end
  end

  // CONTROL PULSES
  // Both snapshots are taken at the end of the CTRL access itself, so a read in
  // the very next transfer, whose data is fetched in its setup phase, already
  // sees them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
    end else begin
      restart_q <= ctrl_write && ctrl_bits[CtrlRelock];
    end
  end

  assign snapshot_o = snapshot_q;
  assign tap_snap_o = tap_snap_q;

  // INTERRUPTS
  logic [IRQ_N-1:0] irq_clear;

  assign irq_clear = (write_ok && (word_addr == AddrIrqStatus)) ? IRQ_N'(merge_strb(
      '0, pwdata_i, pstrb_i
  )) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_src_i;
      if (write_ok && (word_addr == AddrIrqEnable)) begin
        irq_enable_q <= IRQ_N'(merge_strb(32'(irq_enable_q), pwdata_i, pstrb_i));
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // READ DATA
  // The word is taken in the setup phase, and again in any access cycle that
  // waits for pready_o after reset, so the completing cycle drives a register.
  // Coefficient and tap reads come from the registered read ports of the CD
  // unit and the equalizer instead.
  logic [31:0] status_word;
  logic [31:0] read_word;

  assign status_word = {
    24'd0, cpr_lock_i, los_i, epoch_q, cd_bank_use_i, active_q.cd.bank, swap_pending, pending_q
  };

  always_comb begin
    read_word = '0;
    if (is_absent) begin
      read_word = '0;
    end else if (is_config) begin
      read_word = cfg_word(shadow_q, word_addr);
    end else if (is_snap) begin
      read_word = snap_word(snap_i, word_addr);
    end else begin
      unique case (word_addr)
        AddrId: read_word = ID_VALUE;
        AddrBuild: read_word = {7'd0, EQ_FD != 0, 6'd0, 10'(N), 8'(P)};
        AddrLatency: read_word = 32'(lat_total(P, EQ_FD));
        AddrStatus: read_word = status_word;
        AddrIrqStatus: read_word = 32'(irq_status_q);
        AddrIrqEnable: read_word = 32'(irq_enable_q);
        default: read_word = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (psel_i && !access) begin
      rdata_q <= read_word;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  always_comb begin
    prdata_o = '0;
    if (access && !pwrite_i && !error) begin
      if (is_coef_window) begin
        prdata_o = coef_rdata_i;
      end else if (is_tap_window) begin
        prdata_o = tap_rdata_i;
      end else begin
        prdata_o = rdata_q;
      end
    end
  end

  assign pready_o = ready_q;
  assign pslverr_o = access && error;

  // COEFFICIENT PORT
  assign coef_bank_o = !active_q.cd.bank;
  assign coef_addr_o = COEF_AW'(word_addr - AddrCoefFirst);
  assign coef_we_o = coef_write_q && !swap_pending;
  assign coef_wdata_o = coef_t'(merge_strb(coef_rdata_i, wdata_q, strb_q));

  // TAP WINDOW
  if (EQ_FD != 0) begin : g_fd_taps
    logic write_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q <= 1'b0;
      end else begin
        write_q <= setup && pwrite_i && is_fd_tap;
      end
    end

    assign tap_addr_o = 9'(word_addr - AddrFdTapFirst);
    assign tap_we_o = write_q;
    assign tap_wdata_o = merge_strb(tap_rdata_i, wdata_q, strb_q);
  end else begin : g_eq_taps
    assign tap_addr_o = 9'(word_addr - AddrTapFirst);
    assign tap_we_o = 1'b0;
    assign tap_wdata_o = '0;
  end

  // OUTPUTS
  assign cfg_o = active_q;
  assign epoch_o = epoch_q;
  assign restart_o = restart_q;
  assign irq_o = irq_q;

  // ASSERTIONS
  `SVL_ASSERT(a_access_after_setup, access |-> $past(psel_i), clk_i, rst_ni)
  `SVL_ASSERT(a_commit_not_pending, commit |-> !pending_q, clk_i, rst_ni)
  `SVL_ASSERT(a_coef_write_idle_bank, coef_we_o |-> !swap_pending, clk_i, rst_ni)
  `SVL_ASSERT(a_addr_stable, access |-> $stable(paddr_i) && $stable(pwrite_i), clk_i, rst_ni)
  `SVL_ASSERT(a_snapshot_one_cycle, snapshot_o |=> !snapshot_o, clk_i, rst_ni)
  `SVL_ASSERT(a_tap_snap_one_cycle, tap_snap_o |=> !tap_snap_o, clk_i, rst_ni)
  `SVL_ASSERT(a_tap_write_in_window, tap_we_o |-> access && pwrite_i && is_fd_tap, clk_i, rst_ni)
  `SVL_ASSERT(a_setup_then_access, setup |=> access, clk_i, rst_ni)
  `SVL_ASSERT(a_data_stable, access |-> pwdata_i == wdata_q && pstrb_i == strb_q, clk_i, rst_ni)
  `SVL_ASSERT(a_coef_write, coef_we_o == (write_ok && is_coef), clk_i, rst_ni)
  `SVL_ASSERT(a_snapshot, snapshot_o == (ctrl_write && ctrl_bits[CtrlSnapshot]), clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_pready_known, pready_o, clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)

endmodule
