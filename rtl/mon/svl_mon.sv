// Status collection, snapshot capture and interrupt events.
module svl_mon
  import svl_pkg::*;
#(
    parameter int P = 32
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    restart_i,
    input  logic                    snapshot_i,
    input  stat_fe_t                fe_i,
    input  stat_tl_t                tl_i,
    input  stat_eb_t                eb_i,
    input  logic                    eb_valid_i,
    input  stat_eq_t                eq_i,
    input  stat_foe_t               foe_i,
    input  stat_cpr_t               cpr_i,
    input  stat_pilot_t             pilot_i,
    input  stat_demap_t             demap_i,
    input  logic                    drop_i,
    output mon_snap_t               snap_o,
    output logic        [IRQ_N-1:0] irq_src_o
);

  `include "svl_assert.svh"

  // EB FILL EXTREMES
  // The extremes restart from the current fill after reset, at every snapshot and
  // at relock.
  logic              fill_first_q;
  logic [FILL_W-1:0] fill_min_q;
  logic [FILL_W-1:0] fill_max_q;
  logic [FILL_W-1:0] fill_min_d;
  logic [FILL_W-1:0] fill_max_d;

  assign fill_min_d = (fill_first_q || eb_i.fill < fill_min_q) ? eb_i.fill : fill_min_q;
  assign fill_max_d = (fill_first_q || eb_i.fill > fill_max_q) ? eb_i.fill : fill_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_first_q <= 1'b1;
      fill_min_q   <= '0;
      fill_max_q   <= '0;
    end else if (snapshot_i || restart_i || fill_first_q) begin
      fill_first_q <= 1'b0;
      fill_min_q   <= eb_i.fill;
      fill_max_q   <= eb_i.fill;
    end else begin
      fill_min_q <= fill_min_d;
      fill_max_q <= fill_max_d;
    end
  end

  // SNR
  logic [1:0][15:0] signal_late;
  logic [1:0][15:0] noise_late;
  logic [1:0][ 7:0] snr;

  svl_mon_snr u_snr (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .signal_i(demap_i.signal),
      .noise_i (demap_i.noise),
      .signal_o(signal_late),
      .noise_o (noise_late),
      .snr_o   (snr)
  );

  // INTERRUPT EVENTS
  logic [1:0] pilot_lock_q;
  logic       tl_lock_q;
  logic [1:0] cpr_lock_q;
  logic       los_q;
  logic       pilot_loss;
  logic       tl_loss;
  logic       cpr_loss;
  logic       los_rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_lock_q <= '0;
      tl_lock_q <= 1'b0;
      cpr_lock_q <= '0;
      los_q <= 1'b0;
    end else begin
      pilot_lock_q <= pilot_i.lock;
      tl_lock_q <= tl_i.lock;
      cpr_lock_q <= cpr_i.lock;
      los_q <= fe_i.los;
    end
  end

  assign pilot_loss = |(pilot_lock_q & ~pilot_i.lock);
  assign tl_loss = tl_lock_q && !tl_i.lock;
  assign cpr_loss = |(cpr_lock_q & ~cpr_i.lock);
  assign los_rise = fe_i.los && !los_q;

  always_comb begin
    irq_src_o = '0;
    irq_src_o[IRQ_DROP] = drop_i;
    irq_src_o[IRQ_PILOT_LOSS] = pilot_loss;
    irq_src_o[IRQ_TL_LOSS] = tl_loss;
    irq_src_o[IRQ_LOS] = los_rise;
    irq_src_o[IRQ_CPR_LOSS] = cpr_loss;
  end

  // EVENT COUNTERS
  logic [7:0] los_count_q;
  logic [7:0] tl_loss_count_q;
  logic [7:0] pilot_loss_count_q;
  logic [7:0] tl_restart_count_q;
  logic [7:0] cpr_loss_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      los_count_q <= '0;
      tl_loss_count_q <= '0;
      pilot_loss_count_q <= '0;
      tl_restart_count_q <= '0;
      cpr_loss_count_q <= '0;
    end else begin
      if (tl_i.acq_restart && tl_restart_count_q != '1) begin
        tl_restart_count_q <= tl_restart_count_q + 8'd1;
      end
      if (cpr_loss && cpr_loss_count_q != '1) cpr_loss_count_q <= cpr_loss_count_q + 8'd1;
      if (los_rise && los_count_q != '1) los_count_q <= los_count_q + 8'd1;
      if (tl_loss && tl_loss_count_q != '1) tl_loss_count_q <= tl_loss_count_q + 8'd1;
      if (pilot_loss && pilot_loss_count_q != '1) begin
        pilot_loss_count_q <= pilot_loss_count_q + 8'd1;
      end
    end
  end

  // SNAPSHOT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_o <= '0;
    end else if (snapshot_i) begin
      snap_o.fe <= fe_i;
      snap_o.tl <= tl_i;
      snap_o.eb <= eb_i;
      snap_o.eb_fill_min <= fill_min_d;
      snap_o.eb_fill_max <= fill_max_d;
      snap_o.eq <= eq_i;
      snap_o.foe <= foe_i;
      snap_o.cpr <= cpr_i;
      snap_o.pilot <= pilot_i;
      snap_o.demap.drop_count <= demap_i.drop_count;
      snap_o.demap.signal <= signal_late;
      snap_o.demap.noise <= noise_late;
      snap_o.snr <= snr;
      snap_o.los_count <= los_count_q;
      snap_o.tl_loss_count <= tl_loss_count_q;
      snap_o.pilot_loss_count <= pilot_loss_count_q;
      snap_o.tl_restart_count <= tl_restart_count_q;
      snap_o.cpr_loss_count <= cpr_loss_count_q;
    end
  end

  // ASSERTIONS
  `SVL_ASSERT(a_fill_order, fill_first_q || fill_min_q <= fill_max_q, clk_i, rst_ni)
  `SVL_ASSERT(a_fill_bound, eb_i.fill < FILL_W'(4 * P), clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_irq_known, irq_src_o, clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_eb_valid_known, eb_valid_i, clk_i, rst_ni)
  `SVL_ASSERT(a_los_count_saturates, los_count_q == '1 |=> los_count_q == '1, clk_i, rst_ni)

endmodule
