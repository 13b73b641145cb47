// Serval-DSP coherent receiver top: ADC lanes in, soft bits out on AXI4-Stream.
module svl_top
  import svl_pkg::*;
#(
    parameter int P = 32,
    parameter int EQ_FD = 0,  // frequency-domain equalizer in place of the 15-tap one
    localparam int ADC_BUS_W = 2 * P * ADC_W,
    localparam int TDATA_W = P * 2 * LLR_SLOTS * LLR_W,
    localparam int TUSER_W = 2 * P + 4
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // ADC lanes, sample 0 oldest
    input  logic [ADC_BUS_W-1:0] adc_xi_i,
    input  logic [ADC_BUS_W-1:0] adc_xq_i,
    input  logic [ADC_BUS_W-1:0] adc_yi_i,
    input  logic [ADC_BUS_W-1:0] adc_yq_i,
    // APB4
    input  logic                 psel_i,
    input  logic                 penable_i,
    input  logic                 pwrite_i,
    input  logic [   APB_AW-1:0] paddr_i,
    input  logic [   APB_DW-1:0] pwdata_i,
    input  logic [          3:0] pstrb_i,
    input  logic [          2:0] pprot_i,
    output logic [   APB_DW-1:0] prdata_o,
    output logic                 pready_o,
    output logic                 pslverr_o,
    // AXI4-Stream soft bits
    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [  TDATA_W-1:0] m_axis_tdata_o,
    output logic [  TUSER_W-1:0] m_axis_tuser_o,
    output logic                 irq_o
);

  `include "svl_assert.svh"

  localparam int EP = 2 * P;
  localparam int EP4 = P / 4;

  // RESET
  // Each unit takes a reset copy of its own, so no reset net spans two units.
  localparam int RstGlue = 0;
  localparam int RstRegs = 1;
  localparam int RstFe = 2;
  localparam int RstCd = 3;
  localparam int RstInterp = 4;
  localparam int RstEbuf = 5;
  localparam int RstTloop = 6;
  localparam int RstEq = 7;
  localparam int RstFoe = 8;
  localparam int RstCpr = 9;
  localparam int RstPilot = 10;
  localparam int RstDemap = 11;
  localparam int RstMon = 12;
  localparam int RstCopies = 13;

  logic [RstCopies-1:0] unit_rst_n;
  logic                 rst_n;

  svl_reset_sync #(
      .COPIES(RstCopies)
  ) u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(unit_rst_n)
  );

  assign rst_n = unit_rst_n[RstGlue];

  // REGISTERS
  cfg_t                    cfg;
  logic                    epoch;
  logic                    restart;
  logic                    coef_we;
  logic                    coef_bank;
  logic      [COEF_AW-1:0] coef_addr;
  coef_t                   coef_wdata;
  coef_t                   coef_rdata;
  logic                    cd_bank_use;
  logic                    out_epoch;
  logic                    snapshot;
  mon_snap_t               snap;
  logic      [  IRQ_N-1:0] irq_src;
  logic                    tap_snap;
  logic                    tap_we;
  logic      [        8:0] tap_addr;
  logic      [       31:0] tap_wdata;
  logic      [       31:0] tap_rdata;
  stat_fe_t                fe_stat;
  stat_cpr_t               cpr_stat;

  svl_regs #(
      .P    (P),
      .EQ_FD(EQ_FD)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (unit_rst_n[RstRegs]),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .cfg_o        (cfg),
      .epoch_o      (epoch),
      .restart_o    (restart),
      .coef_we_o    (coef_we),
      .coef_bank_o  (coef_bank),
      .coef_addr_o  (coef_addr),
      .coef_wdata_o (coef_wdata),
      .coef_rdata_i (coef_rdata),
      .cd_bank_use_i(cd_bank_use),
      .tap_snap_o   (tap_snap),
      .tap_we_o     (tap_we),
      .tap_addr_o   (tap_addr),
      .tap_wdata_o  (tap_wdata),
      .tap_rdata_i  (tap_rdata),
      .los_i        (fe_stat.los),
      .cpr_lock_i   (cpr_stat.lock),
      .out_epoch_i  (out_epoch),
      .snapshot_o   (snapshot),
      .snap_i       (snap),
      .irq_src_i    (irq_src),
      .irq_o        (irq_o)
  );

  // FRONT END
  smp_t  [EP-1:0] fe_x;
  smp_t  [EP-1:0] fe_y;
  side_t          fe_side;

  svl_fe #(
      .P(P)
  ) u_fe (
      .clk_i    (clk_i),
      .rst_ni   (unit_rst_n[RstFe]),
      .restart_i(restart),
      .cfg_i    (cfg.fe),
      .epoch_i  (epoch),
      .adc_xi_i (adc_xi_i),
      .adc_xq_i (adc_xq_i),
      .adc_yi_i (adc_yi_i),
      .adc_yq_i (adc_yq_i),
      .x_o      (fe_x),
      .y_o      (fe_y),
      .side_o   (fe_side),
      .stat_o   (fe_stat)
  );

  // LOSS OF SIGNAL
  // The loops behind the front end stay in restart for as long as LOS lasts and
  // acquire again when it clears. The front end keeps running to see the signal
  // return, so it only takes the relock pulse.
  logic los_q;
  logic loop_restart;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      los_q <= 1'b0;
    end else begin
      los_q <= fe_stat.los;
    end
  end

  assign loop_restart = restart || los_q;

  // CD COMPENSATION
  smp_t  [EP-1:0] cd_x;
  smp_t  [EP-1:0] cd_y;
  side_t          cd_side;

  svl_cd #(
      .P(P)
  ) u_cd (
      .clk_i       (clk_i),
      .rst_ni      (unit_rst_n[RstCd]),
      .cfg_i       (cfg.cd),
      .x_i         (fe_x),
      .y_i         (fe_y),
      .side_i      (fe_side),
      .x_o         (cd_x),
      .y_o         (cd_y),
      .side_o      (cd_side),
      .coef_we_i   (coef_we),
      .coef_bank_i (coef_bank),
      .coef_addr_i (coef_addr),
      .coef_wdata_i(coef_wdata),
      .coef_rdata_o(coef_rdata),
      .bank_use_o  (cd_bank_use)
  );

  // INTERPOLATOR
  logic  [NCO_FRAC_W-1:0] nco_delta;
  logic                   nco_load;
  logic  [  NCO_FRAC_W:0] nco_phase;
  smp_t  [        EP-1:0] ip_x;
  smp_t  [        EP-1:0] ip_y;
  logic                   ip_skip;
  side_t                  ip_side;

  svl_interp #(
      .P(P)
  ) u_interp (
      .clk_i      (clk_i),
      .rst_ni     (unit_rst_n[RstInterp]),
      .x_i        (cd_x),
      .y_i        (cd_y),
      .side_i     (cd_side),
      .nco_delta_i(nco_delta),
      .nco_load_i (nco_load),
      .nco_phase_i(nco_phase),
      .x_o        (ip_x),
      .y_o        (ip_y),
      .skip_o     (ip_skip),
      .side_o     (ip_side)
  );

  // ELASTIC BUFFER
  smp_t     [EP-1:0] eb_x;
  smp_t     [EP-1:0] eb_y;
  side_t             eb_side;
  logic              eb_parity;
  stat_eb_t          eb_stat;

  svl_ebuf #(
      .P(P)
  ) u_ebuf (
      .clk_i   (clk_i),
      .rst_ni  (unit_rst_n[RstEbuf]),
      .x_i     (ip_x),
      .y_i     (ip_y),
      .skip_i  (ip_skip),
      .side_i  (ip_side),
      .x_o     (eb_x),
      .y_o     (eb_y),
      .side_o  (eb_side),
      .parity_o(eb_parity),
      .stat_o  (eb_stat)
  );

  // TIMING LOOP
  stat_tl_t           tl_stat;
  logic signed [15:0] eq_centroid;
  logic               eq_centroid_valid;
  logic signed [15:0] eq_centroid_y;
  logic               eq_centroid_joint;

  svl_tloop #(
      .P(P)
  ) u_tloop (
      .clk_i           (clk_i),
      .rst_ni          (unit_rst_n[RstTloop]),
      .restart_i       (loop_restart),
      .cfg_i           (cfg.tl),
      .cd_x_i          (cd_x),
      .cd_y_i          (cd_y),
      .cd_side_i       (cd_side),
      .eb_x_i          (eb_x),
      .eb_y_i          (eb_y),
      .eb_side_i       (eb_side),
      .eb_parity_i     (eb_parity),
      .centroid_i      (eq_centroid),
      .centroid_valid_i(eq_centroid_valid),
      .centroid_y_i    (eq_centroid_y),
      .centroid_joint_i(eq_centroid_joint),
      .nco_delta_o     (nco_delta),
      .nco_load_o      (nco_load),
      .nco_phase_o     (nco_phase),
      .stat_o          (tl_stat)
  );

  // An acquisition time-out restarts the loops behind the timing loop, as a relock does.
  logic chain_restart;

  assign chain_restart = loop_restart || tl_stat.acq_restart;

  // EQUALIZER
  sym_t      [  P-1:0] eq_x;
  sym_t      [  P-1:0] eq_y;
  sym_side_t           eq_side;
  sym_t      [EP4-1:0] err_x;
  sym_t      [EP4-1:0] err_y;
  side_t               err_side;
  logic      [    1:0] err_phase;
  stat_eq_t            eq_stat;

  if (EQ_FD == 0) begin : g_eq
    // The 15-tap equalizer has a read-only window of 60 words.
    logic [$bits(tap_wdata)+3:0] tap_port_unused;

    assign tap_port_unused = {tap_we, tap_wdata, tap_addr[8:6]};

    svl_eq #(
        .P(P)
    ) u_eq (
        .clk_i           (clk_i),
        .rst_ni          (unit_rst_n[RstEq]),
        .restart_i       (chain_restart),
        .cfg_i           (cfg.eq),
        .mod_i           (cfg.mod),
        .x_i             (eb_x),
        .y_i             (eb_y),
        .side_i          (eb_side),
        .x_o             (eq_x),
        .y_o             (eq_y),
        .side_o          (eq_side),
        .err_x_i         (err_x),
        .err_y_i         (err_y),
        .err_side_i      (err_side),
        .err_phase_i     (err_phase),
        .centroid_o      (eq_centroid),
        .centroid_valid_o(eq_centroid_valid),
        .centroid_y_o    (eq_centroid_y),
        .centroid_joint_o(eq_centroid_joint),
        .tap_snap_i      (tap_snap),
        .tap_addr_i      (tap_addr[5:0]),
        .tap_rdata_o     (tap_rdata),
        .stat_o          (eq_stat)
    );
  end else begin : g_fdeq
    svl_fdeq #(
        .P(P)
    ) u_fdeq (
        .clk_i           (clk_i),
        .rst_ni          (unit_rst_n[RstEq]),
        .restart_i       (chain_restart),
        .cfg_i           (cfg.fdeq),
        .mod_i           (cfg.mod),
        .x_i             (eb_x),
        .y_i             (eb_y),
        .side_i          (eb_side),
        .x_o             (eq_x),
        .y_o             (eq_y),
        .side_o          (eq_side),
        .err_x_i         (err_x),
        .err_y_i         (err_y),
        .err_side_i      (err_side),
        .err_phase_i     (err_phase),
        .centroid_o      (eq_centroid),
        .centroid_y_o    (eq_centroid_y),
        .centroid_valid_o(eq_centroid_valid),
        .centroid_joint_o(eq_centroid_joint),
        .tap_snap_i      (tap_snap),
        .tap_addr_i      (tap_addr),
        .tap_rdata_o     (tap_rdata),
        .tap_wdata_i     (tap_wdata),
        .tap_we_i        (tap_we),
        .stat_o          (eq_stat)
    );
  end

  // FREQUENCY OFFSET
  sym_t      [      P-1:0] foe_x;
  sym_t      [      P-1:0] foe_y;
  sym_side_t               foe_side;
  logic      [PHASE_W-1:0] foe_ph0;
  logic      [PHASE_W-1:0] foe_dw;
  stat_foe_t               foe_stat;

  svl_foe #(
      .P(P)
  ) u_foe (
      .clk_i    (clk_i),
      .rst_ni   (unit_rst_n[RstFoe]),
      .restart_i(chain_restart),
      .cfg_i    (cfg.foe),
      .x_i      (eq_x),
      .y_i      (eq_y),
      .side_i   (eq_side),
      .x_o      (foe_x),
      .y_o      (foe_y),
      .side_o   (foe_side),
      .ph0_o    (foe_ph0),
      .dw_o     (foe_dw),
      .stat_o   (foe_stat)
  );

  // CARRIER PHASE
  // A loss of pilot lock comes back from the pilot status and re-arms the aid.
  sym_t        [P-1:0] cpr_x;
  sym_t        [P-1:0] cpr_y;
  sym_side_t           cpr_side;
  stat_pilot_t         pl_stat;

  svl_cpr #(
      .P    (P),
      .EQ_FD(EQ_FD)
  ) u_cpr (
      .clk_i       (clk_i),
      .rst_ni      (unit_rst_n[RstCpr]),
      .restart_i   (chain_restart),
      .pilot_lock_i(pl_stat.lock),
      .cfg_i       (cfg.cpr),
      .mod_i       (cfg.mod),
      .x_i         (foe_x),
      .y_i         (foe_y),
      .side_i      (foe_side),
      .foe_ph0_i   (foe_ph0),
      .foe_dw_i    (foe_dw),
      .x_o         (cpr_x),
      .y_o         (cpr_y),
      .side_o      (cpr_side),
      .err_x_o     (err_x),
      .err_y_o     (err_y),
      .err_side_o  (err_side),
      .err_phase_o (err_phase),
      .stat_o      (cpr_stat)
  );

  // PILOT SYNC
  sym_t  [P-1:0] pl_x;
  sym_t  [P-1:0] pl_y;
  logic  [P-1:0] pl_flag_x;
  logic  [P-1:0] pl_flag_y;
  logic  [  1:0] pl_lock;
  side_t         pl_side;

  svl_pilot #(
      .P    (P),
      .EQ_FD(EQ_FD)
  ) u_pilot (
      .clk_i    (clk_i),
      .rst_ni   (unit_rst_n[RstPilot]),
      .restart_i(chain_restart),
      .cfg_i    (cfg.pilot),
      .x_i      (cpr_x),
      .y_i      (cpr_y),
      .side_i   (cpr_side),
      .x_o      (pl_x),
      .y_o      (pl_y),
      .flag_x_o (pl_flag_x),
      .flag_y_o (pl_flag_y),
      .lock_o   (pl_lock),
      .side_o   (pl_side),
      .stat_o   (pl_stat)
  );

  // DEMAPPER AND OUTPUT
  stat_demap_t dm_stat;
  logic        dm_drop;

  svl_demap #(
      .P(P)
  ) u_demap (
      .clk_i          (clk_i),
      .rst_ni         (unit_rst_n[RstDemap]),
      .restart_i      (chain_restart),
      .cfg_i          (cfg.demap),
      .mod_i          (cfg.mod),
      .x_i            (pl_x),
      .y_i            (pl_y),
      .flag_x_i       (pl_flag_x),
      .flag_y_i       (pl_flag_y),
      .lock_i         (pl_lock),
      .side_i         (pl_side),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .out_epoch_o    (out_epoch),
      .drop_o         (dm_drop),
      .stat_o         (dm_stat)
  );

  // MONITOR
  svl_mon #(
      .P(P)
  ) u_mon (
      .clk_i     (clk_i),
      .rst_ni    (unit_rst_n[RstMon]),
      .restart_i (restart),
      .snapshot_i(snapshot),
      .dd_en_i   ((EQ_FD != 0) ? cfg.fdeq.dd_en : cfg.eq.dd_en),
      .mod_i     (cfg.mod),
      .fe_i      (fe_stat),
      .tl_i      (tl_stat),
      .eb_i      (eb_stat),
      .eb_valid_i(eb_side.valid),
      .eq_i      (eq_stat),
      .foe_i     (foe_stat),
      .cpr_i     (cpr_stat),
      .pilot_i   (pl_stat),
      .demap_i   (dm_stat),
      .drop_i    (dm_drop),
      .snap_o    (snap),
      .irq_src_o (irq_src)
  );

  `SVL_ASSERT_INIT(a_p_supported, P == 32 || P == 96)
  `SVL_ASSERT_INIT(a_eq_fd_supported, EQ_FD == 0 || EQ_FD == 1)
  `SVL_ASSERT(a_tvalid_known, !$isunknown(m_axis_tvalid_o), clk_i, rst_n)
  `SVL_ASSERT(a_irq_known, !$isunknown(irq_o), clk_i, rst_n)

endmodule
