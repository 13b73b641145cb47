// Determinant of the 2x2 tone matrix C = Q + jG from its 16-bit entries, in three stages.
module svl_tloop_det #(
    localparam int ENTRY_W = 16,
    localparam int DET_W   = 34
) (
    input  logic                      clk_i,
    input  logic signed [ENTRY_W-1:0] qxx_i,
    input  logic signed [ENTRY_W-1:0] qyy_i,
    input  logic signed [ENTRY_W-1:0] qr_i,   // Q off-diagonal, real part
    input  logic signed [ENTRY_W-1:0] qi_i,
    input  logic signed [ENTRY_W-1:0] gxx_i,
    input  logic signed [ENTRY_W-1:0] gyy_i,
    input  logic signed [ENTRY_W-1:0] gr_i,   // G off-diagonal, real part
    input  logic signed [ENTRY_W-1:0] gi_i,
    output logic signed [  DET_W-1:0] re_o,
    output logic signed [  DET_W-1:0] im_o
);

  `include "svl_assert.svh"

  localparam int PROD_W = 2 * ENTRY_W;
  localparam int PAIR_W = PROD_W + 1;

  // PRODUCTS
  logic signed [PROD_W-1:0] qxx_gyy_q, gxx_qyy_q, qr_gr_q, qi_gi_q;
  logic signed [PROD_W-1:0] qxx_qyy_q, gxx_gyy_q, qr_qr_q, qi_qi_q, gr_gr_q, gi_gi_q;

  always_ff @(posedge clk_i) begin
    qxx_gyy_q <= qxx_i * gyy_i;
    gxx_qyy_q <= gxx_i * qyy_i;
    qr_gr_q   <= qr_i * gr_i;
    qi_gi_q   <= qi_i * gi_i;
    qxx_qyy_q <= qxx_i * qyy_i;
    gxx_gyy_q <= gxx_i * gyy_i;
    qr_qr_q   <= qr_i * qr_i;
    qi_qi_q   <= qi_i * qi_i;
    gr_gr_q   <= gr_i * gr_i;
    gi_gi_q   <= gi_i * gi_i;
  end

  // PAIRS
  logic signed [PAIR_W-1:0] im_diag_q, im_cross_q, re_diag_q, re_g_q, re_q_q;

  always_ff @(posedge clk_i) begin
    im_diag_q  <= PAIR_W'(qxx_gyy_q) + PAIR_W'(gxx_qyy_q);
    im_cross_q <= PAIR_W'(qr_gr_q) + PAIR_W'(qi_gi_q);
    re_diag_q  <= PAIR_W'(qxx_qyy_q) - PAIR_W'(gxx_gyy_q);
    re_g_q     <= PAIR_W'(gr_gr_q) + PAIR_W'(gi_gi_q);
    re_q_q     <= PAIR_W'(qr_qr_q) + PAIR_W'(qi_qi_q);
  end

  // DETERMINANT
  always_ff @(posedge clk_i) begin
    im_o <= DET_W'(im_diag_q) - (DET_W'(im_cross_q) <<< 1);
    re_o <= DET_W'(re_diag_q) + DET_W'(re_g_q) - DET_W'(re_q_q);
  end

  `SVL_ASSERT_INIT(a_width, DET_W >= PAIR_W + 1)

endmodule
