// Interpolator, elastic buffer and timing loop connected as in svl_top.
module svl_timing_tb
  import svl_pkg::*;
#(
    parameter  int P  = 32,
    localparam int EP = 2 * P
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      restart_i,
    input  cfg_tl_t                   cfg_i,
    // CD output stream
    input  smp_t     [        EP-1:0] x_i,
    input  smp_t     [        EP-1:0] y_i,
    input  side_t                     side_i,
    // NCO override
    input  logic                      nco_force_i,
    input  logic     [NCO_FRAC_W-1:0] nco_delta_i,
    input  logic                      nco_load_i,
    input  logic     [  NCO_FRAC_W:0] nco_phase_i,
    // equalizer tap centroid
    input  logic     [          15:0] centroid_i,
    input  logic                      centroid_valid_i,
    input  logic     [          15:0] centroid_y_i,
    input  logic                      centroid_joint_i,
    // interpolator
    output smp_t     [        EP-1:0] ip_x_o,
    output smp_t     [        EP-1:0] ip_y_o,
    output logic                      ip_skip_o,
    output side_t                     ip_side_o,
    // elastic buffer
    output smp_t     [        EP-1:0] eb_x_o,
    output smp_t     [        EP-1:0] eb_y_o,
    output side_t                     eb_side_o,
    output logic                      eb_parity_o,
    output stat_eb_t                  eb_stat_o,
    // timing loop
    output logic     [NCO_FRAC_W-1:0] tl_delta_o,
    output logic                      tl_load_o,
    output logic     [  NCO_FRAC_W:0] tl_phase_o,
    output stat_tl_t                  tl_stat_o
);

  // NCO SELECT
  logic [NCO_FRAC_W-1:0] nco_delta;
  logic                  nco_load;
  logic [  NCO_FRAC_W:0] nco_phase;

  assign nco_delta = nco_force_i ? nco_delta_i : tl_delta_o;
  assign nco_load  = nco_force_i ? nco_load_i : tl_load_o;
  assign nco_phase = nco_force_i ? nco_phase_i : tl_phase_o;

  // INTERPOLATOR
  svl_interp #(
      .P(P)
  ) u_interp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .x_i        (x_i),
      .y_i        (y_i),
      .side_i     (side_i),
      .nco_delta_i(nco_delta),
      .nco_load_i (nco_load),
      .nco_phase_i(nco_phase),
      .x_o        (ip_x_o),
      .y_o        (ip_y_o),
      .skip_o     (ip_skip_o),
      .side_o     (ip_side_o)
  );

  // ELASTIC BUFFER
  svl_ebuf #(
      .P(P)
  ) u_ebuf (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .x_i     (ip_x_o),
      .y_i     (ip_y_o),
      .skip_i  (ip_skip_o),
      .side_i  (ip_side_o),
      .x_o     (eb_x_o),
      .y_o     (eb_y_o),
      .side_o  (eb_side_o),
      .parity_o(eb_parity_o),
      .stat_o  (eb_stat_o)
  );

  // TIMING LOOP
  svl_tloop #(
      .P(P)
  ) u_tloop (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .restart_i       (restart_i),
      .cfg_i           (cfg_i),
      .cd_x_i          (x_i),
      .cd_y_i          (y_i),
      .cd_side_i       (side_i),
      .eb_x_i          (eb_x_o),
      .eb_y_i          (eb_y_o),
      .eb_side_i       (eb_side_o),
      .eb_parity_i     (eb_parity_o),
      .centroid_i      (centroid_i),
      .centroid_valid_i(centroid_valid_i),
      .centroid_y_i    (centroid_y_i),
      .centroid_joint_i(centroid_joint_i),
      .nco_delta_o     (tl_delta_o),
      .nco_load_o      (tl_load_o),
      .nco_phase_o     (tl_phase_o),
      .stat_o          (tl_stat_o)
  );

endmodule
