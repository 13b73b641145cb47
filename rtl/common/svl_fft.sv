// Fully parallel radix-2^2 DIF transform of N points with block floating point.
module svl_fft
  import svl_fft_pkg::*;
#(
    parameter int N = 128,
    parameter bit INVERSE = 1'b0,
    parameter bit OPEN_LAST = 1'b0,  // last inverse section unregistered
    localparam int OUT_W = INVERSE ? ROT_W : DATA_W
) (
    input  logic                              clk_i,
    input  logic                              en_i,    // holds every register when low
    input  logic [    N-1:0][1:0][DATA_W-1:0] data_i,
    input  logic [EXP_W-1:0]                  exp_i,
    output logic [    N-1:0][1:0][ OUT_W-1:0] data_o,  // bit-reversed order
    output logic [EXP_W-1:0]                  exp_o
);

  `include "svl_assert.svh"

  localparam int SECTIONS = fft_sections(N);

  logic [SECTIONS-1:0][    N-1:0][1:0][DATA_W-1:0] stage_data;
  logic [SECTIONS-1:0][EXP_W-1:0]                  stage_exp;

  assign stage_data[0] = data_i;
  assign stage_exp[0]  = exp_i;

  for (genvar s = 0; s < SECTIONS; s++) begin : g_section
    logic [    N-1:0][1:0][ROT_W-1:0] rot_data;
    logic [EXP_W-1:0]                 rot_exp;

    svl_fft_section #(
        .N      (N),
        .GROUP  (N >> (2 * s)),
        .INVERSE(INVERSE),
        .OPEN   (OPEN_LAST && s == SECTIONS - 1)
    ) u_section (
        .clk_i (clk_i),
        .en_i  (en_i),
        .data_i(stage_data[s]),
        .exp_i (stage_exp[s]),
        .data_o(rot_data),
        .exp_o (rot_exp)
    );

    // The inverse keeps its last section unnormalized and leaves the
    // scaling to the output stage.
    if (s < SECTIONS - 1) begin : g_inner
      svl_fft_bfp #(
          .N(N)
      ) u_bfp (
          .clk_i (clk_i),
          .en_i  (en_i),
          .data_i(rot_data),
          .exp_i (rot_exp),
          .data_o(stage_data[s+1]),
          .exp_o (stage_exp[s+1])
      );
    end else if (INVERSE) begin : g_last_inverse
      assign data_o = rot_data;
      assign exp_o  = rot_exp;
    end else begin : g_last_forward
      svl_fft_bfp #(
          .N(N)
      ) u_bfp (
          .clk_i (clk_i),
          .en_i  (en_i),
          .data_i(rot_data),
          .exp_i (rot_exp),
          .data_o(data_o),
          .exp_o (exp_o)
      );
    end
  end

  `SVL_ASSERT_INIT(a_size, N == 64 || N == 128 || N == 256)
  `SVL_ASSERT_INIT(a_open_last, !OPEN_LAST || INVERSE)

endmodule
