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

  typedef struct packed {
    logic signed [PROD_W-1:0] re_cos;
    logic signed [PROD_W-1:0] im_sin;
    logic signed [PROD_W-1:0] im_cos;
    logic signed [PROD_W-1:0] re_sin;
  } prod_t;

  function automatic prod_t products(sym_t v, trig_t cs);
    prod_t p;
    p.re_cos = $signed(v.re) * cs.cos;
    p.im_sin = $signed(v.im) * cs.sin;
    p.im_cos = $signed(v.im) * cs.cos;
    p.re_sin = $signed(v.re) * cs.sin;
    return p;
  endfunction

  function automatic sym_t rotate(prod_t p);
    logic signed [PROD_W-1:0] re;
    logic signed [PROD_W-1:0] im;
    logic signed [ROUND_W-1:0] re_r;
    logic signed [ROUND_W-1:0] im_r;
    sym_t r;
    re   = p.re_cos + p.im_sin + (PROD_W'(1) <<< (TRIG_FRAC - 1));
    im   = p.im_cos - p.re_sin + (PROD_W'(1) <<< (TRIG_FRAC - 1));
    re_r = ROUND_W'(re >>> TRIG_FRAC);
    im_r = ROUND_W'(im >>> TRIG_FRAC);
    r.re = sat(re_r);
    r.im = sat(im_r);
    return r;
  endfunction

  // LANE PHASES
  logic [P-1:0][PHASE_W-1:0] step_q;  // k*dw
  logic [PHASE_W-1:0] ph0_q;
  trig_t [P-1:0] trig_q;
  prod_t [P-1:0] x_prod_q;
  prod_t [P-1:0] y_prod_q;
  sym_t [1:0][P-1:0] x_q;
  sym_t [1:0][P-1:0] y_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      step_q[k] <= PHASE_W'(k * dw_i);
    end
    ph0_q <= ph0_i + PHASE_W'(1 << (PHASE_W - LUT_BITS - 1));

    // SIN AND COS
    for (int k = 0; k < P; k++) begin
      trig_q[k] <= trig(LUT_BITS'((ph0_q + step_q[k]) >> (PHASE_W - LUT_BITS)));
    end

    x_q <= {x_q[0], x_i};
    y_q <= {y_q[0], y_i};

    // ROTATION
    // The four products are registered apart from their sums, because at P = 96
    // the symbol registers drive too many multiplier inputs to fit both in a cycle.
    for (int k = 0; k < P; k++) begin
      x_prod_q[k] <= products(x_q[1][k], trig_q[k]);
      y_prod_q[k] <= products(y_q[1][k], trig_q[k]);
      x_o[k] <= rotate(x_prod_q[k]);
      y_o[k] <= rotate(y_prod_q[k]);
    end
  end

endmodule
