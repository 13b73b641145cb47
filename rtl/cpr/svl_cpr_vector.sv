// Pipelined vectoring CORDIC giving the angle of each complex lane.
module svl_cpr_vector
  import svl_pkg::*;
  import svl_cpr_pkg::*;
#(
    parameter int LANES = 32,
    parameter int IN_W  = 12
) (
    input  logic                          clk_i,
    input  logic [LANES-1:0][   IN_W-1:0] re_i,
    input  logic [LANES-1:0][   IN_W-1:0] im_i,
    output logic [LANES-1:0][PHASE_W-1:0] angle_o
);

  `include "svl_assert.svh"

  localparam int WORK_W = IN_W + 2;
  localparam int STAGES = LAT_VEC;
  localparam int ROUND_SHIFT = CORDIC_ANG_W - PHASE_W;

  typedef struct packed {
    logic signed [WORK_W-1:0] x;
    logic signed [WORK_W-1:0] y;
    logic [CORDIC_ANG_W-1:0]  z;
  } vec_t;

  // iterations of each stage
  function automatic int first_iter(int stage);
    return (stage == 0) ? 0 : 3 * stage - 1;
  endfunction

  function automatic int last_iter(int stage);
    return (stage == STAGES - 1) ? CORDIC_ITER - 1 : 3 * stage + 1;
  endfunction

  function automatic vec_t rotate(vec_t value, int iter);
    vec_t result;
    if (!value.y[WORK_W-1]) begin
      result.x = value.x + (value.y >>> iter);
      result.y = value.y - (value.x >>> iter);
      result.z = value.z + CORDIC_ATAN[iter];
    end else begin
      result.x = value.x - (value.y >>> iter);
      result.y = value.y + (value.x >>> iter);
      result.z = value.z - CORDIC_ATAN[iter];
    end
    return result;
  endfunction

  // LANES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    vec_t folded;
    vec_t [STAGES-1:0] stage_q;

    // fold into the right half-plane
    always_comb begin
      folded.x = WORK_W'($signed(re_i[lane]));
      folded.y = WORK_W'($signed(im_i[lane]));
      folded.z = '0;
      if (re_i[lane][IN_W-1]) begin
        folded.x = -folded.x;
        folded.y = -folded.y;
        folded.z = CORDIC_ANG_W'(1) << (CORDIC_ANG_W - 1);
      end
    end

    for (genvar s = 0; s < STAGES; s++) begin : g_stage
      vec_t stage_in;

      if (s == 0) begin : g_first
        assign stage_in = folded;
      end else begin : g_next
        assign stage_in = stage_q[s-1];
      end

      always_ff @(posedge clk_i) begin
        vec_t value;
        value = stage_in;
        for (int iter = first_iter(s); iter <= last_iter(s); iter++) begin
          value = rotate(value, iter);
        end
        stage_q[s] <= value;
      end
    end

    assign angle_o[lane] = PHASE_W'((stage_q[STAGES-1].z + (CORDIC_ANG_W'(1) << (ROUND_SHIFT - 1)))
                                    >> ROUND_SHIFT);
  end

  `SVL_ASSERT_INIT(a_stages, LAT_VEC == 6 && CORDIC_ITER == 16)

endmodule
