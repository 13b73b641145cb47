// FD equalizer filter path with its coefficient banks, connected as in svl_fdeq.
module svl_fdeq_filt_tb
  import svl_pkg::*;
  import svl_fft_pkg::*;
#(
    parameter  int P      = 32,
    localparam int N      = frame_len(P),
    localparam int COPIES = 2
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // filter path
    input  smp_t  [  2*P-1:0] x_i,
    input  smp_t  [  2*P-1:0] y_i,
    input  side_t             side_i,
    output sym_t  [    P-1:0] x_o,
    output sym_t  [    P-1:0] y_o,
    output side_t             side_o,
    output coef_t [    N-1:0] spec_x_o,
    output coef_t [    N-1:0] spec_y_o,
    output logic  [EXP_W-1:0] spec_exp_x_o,
    output logic  [EXP_W-1:0] spec_exp_y_o,
    output side_t             spec_side_o,
    // bank writer
    input  logic              start_i,
    input  logic              we_i,
    input  logic  [      1:0] filter_i,
    input  coef_t [    N-1:0] wdata_i,
    input  logic              flip_i,
    output logic              sel_o
);

  coef_t [COPIES-1:0][3:0][N-1:0] coef;

  svl_fdeq_bank #(
      .N     (N),
      .COPIES(COPIES)
  ) u_bank (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (start_i),
      .we_i    (we_i),
      .filter_i(filter_i),
      .wdata_i (wdata_i),
      .flip_i  (flip_i),
      .sel_o   (sel_o),
      .coef_o  (coef)
  );

  svl_fdeq_filt #(
      .P(P)
  ) u_filt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .x_i         (x_i),
      .y_i         (y_i),
      .side_i      (side_i),
      .coef_i      (coef),
      .spec_x_o    (spec_x_o),
      .spec_y_o    (spec_y_o),
      .spec_exp_x_o(spec_exp_x_o),
      .spec_exp_y_o(spec_exp_y_o),
      .spec_side_o (spec_side_o),
      .x_o         (x_o),
      .y_o         (y_o),
      .side_o      (side_o)
  );

endmodule
