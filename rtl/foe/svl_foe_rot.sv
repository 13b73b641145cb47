// Feedforward derotation of every lane by ph0 + k*dw.
module svl_foe_rot
  import svl_pkg::*;
  import svl_foe_pkg::*;
#(
    parameter int P = 32
) (
    input  logic               clk_i,
    input  sym_t [      P-1:0] x_i,
    input  sym_t [      P-1:0] y_i,
    input  logic [PHASE_W-1:0] ph0_i,
    input  logic [PHASE_W-1:0] dw_i,
    output sym_t [      P-1:0] x_o,    // four cycles after the inputs
    output sym_t [      P-1:0] y_o
);

  `include "svl_assert.svh"

  localparam int PROD_W = SYM_W + TRIG_W + 1;
  localparam int ROUND_W = PROD_W - TRIG_FRAC;

  function automatic logic [SYM_W-1:0] sat(logic signed [ROUND_W-1:0] v);
    if (v > ROUND_W'((1 << (SYM_W - 1)) - 1)) return {1'b0, {(SYM_W - 1) {1'b1}}};
    if (v < -ROUND_W'(1 << (SYM_W - 1))) return {1'b1, {(SYM_W - 1) {1'b0}}};
    return v[SYM_W-1:0];
  endfunction

  function automatic sym_t rotate(sym_t v, trig_t cs);
    logic signed [PROD_W-1:0] re;
    logic signed [PROD_W-1:0] im;
    logic signed [ROUND_W-1:0] re_r;
    logic signed [ROUND_W-1:0] im_r;
    sym_t r;
    re   = $signed(v.re) * cs.cos + $signed(v.im) * cs.sin + (PROD_W'(1) <<< (TRIG_FRAC - 1));
    im   = $signed(v.im) * cs.cos - $signed(v.re) * cs.sin + (PROD_W'(1) <<< (TRIG_FRAC - 1));
    re_r = ROUND_W'(re >>> TRIG_FRAC);
    im_r = ROUND_W'(im >>> TRIG_FRAC);
    r.re = sat(re_r);
    r.im = sat(im_r);
    return r;
  endfunction

  // LANE PHASES
  logic [P-1:0][PHASE_W-1:0] step_q;  // k*dw
  logic [PHASE_W-1:0] ph0_q;
  logic [P-1:0][LUT_BITS-1:0] index_q;
  trig_t [P-1:0] trig_q;
  sym_t [2:0][P-1:0] x_q;
  sym_t [2:0][P-1:0] y_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      step_q[k] <= PHASE_W'(k * dw_i);
    end
    ph0_q <= ph0_i + PHASE_W'(1 << (PHASE_W - LUT_BITS - 1));

    // TABLE INDEX
    for (int k = 0; k < P; k++) begin
      index_q[k] <= LUT_BITS'((ph0_q + step_q[k]) >> (PHASE_W - LUT_BITS));
    end

    // SIN AND COS
    for (int k = 0; k < P; k++) begin
      trig_q[k] <= trig(index_q[k]);
    end

    x_q <= {x_q[1:0], x_i};
    y_q <= {y_q[1:0], y_i};

    // ROTATION
    for (int k = 0; k < P; k++) begin
      x_o[k] <= rotate(x_q[2][k], trig_q[k]);
      y_o[k] <= rotate(y_q[2][k], trig_q[k]);
    end
  end

endmodule
