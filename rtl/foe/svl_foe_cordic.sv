// Pipelined vectoring CORDIC: angle of a 24-bit vector, two iterations per stage.
module svl_foe_cordic
  import svl_foe_pkg::*;
(
    input  logic               clk_i,
    input  logic               en_i,
    input  logic [ NORM_W-1:0] x_i,
    input  logic [ NORM_W-1:0] y_i,
    output logic [ANGLE_W-1:0] z_o
);

  `include "svl_assert.svh"

  localparam int STAGES = CORDIC_ITER / 2;

  typedef struct packed {
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    logic [ANGLE_W-1:0]         z;
  } vec_t;

  function automatic vec_t iterate(vec_t v, int i);
    vec_t r;
    if (!v.y[CORDIC_W-1]) begin
      r.x = v.x + (v.y >>> i);
      r.y = v.y - (v.x >>> i);
      r.z = v.z + ATAN[i];
    end else begin
      r.x = v.x - (v.y >>> i);
      r.y = v.y + (v.x >>> i);
      r.z = v.z - ATAN[i];
    end
    return r;
  endfunction

  // PRE-ROTATION
  // A vector in the left half-plane is turned by pi so that the iterations converge.
  vec_t [STAGES:0] stage_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (x_i[NORM_W-1]) begin
        stage_q[0].x <= -CORDIC_W'($signed(x_i));
        stage_q[0].y <= -CORDIC_W'($signed(y_i));
        stage_q[0].z <= ANGLE_W'(1) << (ANGLE_W - 1);
      end else begin
        stage_q[0].x <= CORDIC_W'($signed(x_i));
        stage_q[0].y <= CORDIC_W'($signed(y_i));
        stage_q[0].z <= '0;
      end

      // ITERATIONS
      for (int s = 0; s < STAGES; s++) begin
        stage_q[s+1] <= iterate(iterate(stage_q[s], 2 * s), 2 * s + 1);
      end
    end
  end

  assign z_o = stage_q[STAGES].z;

  `SVL_ASSERT_INIT(a_even_iterations, CORDIC_ITER % 2 == 0)

endmodule
