// Pipelined vectoring CORDIC: angle of (x, y) as a 20-bit binary angle.
module svl_timing_cordic #(
    parameter  int IN_W   = 24,
    parameter  int ANG_W  = 20,
    localparam int ITER   = 16,
    localparam int STAGES = 1 + ITER / 2
) (
    input  logic                    clk_i,
    input  logic signed [ IN_W-1:0] x_i,
    input  logic signed [ IN_W-1:0] y_i,
    output logic        [ANG_W-1:0] angle_o
);

  `include "svl_assert.svh"

  localparam int XY_W = IN_W + 3;  // CORDIC gain and the pre-rotation

  localparam logic [ANG_W-1:0] ATAN[ITER] = svl_pkg::CORDIC_ATAN_TABLE;

  logic signed [STAGES-1:0][ XY_W-1:0] x_d;
  logic signed [STAGES-1:0][ XY_W-1:0] y_d;
  logic        [STAGES-1:0][ANG_W-1:0] z_d;
  logic signed [STAGES-1:0][ XY_W-1:0] x_q;
  logic signed [STAGES-1:0][ XY_W-1:0] y_q;
  logic        [STAGES-1:0][ANG_W-1:0] z_q;

  always_comb begin
    logic signed [XY_W-1:0] x;
    logic signed [XY_W-1:0] y;
    logic signed [XY_W-1:0] x_next;
    logic [ANG_W-1:0] z;

    // PRE-ROTATION INTO THE RIGHT HALF PLANE
    if (x_i < 0) begin
      x_d[0] = -XY_W'(x_i);
      y_d[0] = -XY_W'(y_i);
      z_d[0] = ANG_W'(1) << (ANG_W - 1);
    end else begin
      x_d[0] = XY_W'(x_i);
      y_d[0] = XY_W'(y_i);
      z_d[0] = '0;
    end

    // TWO ITERATIONS PER STAGE
    for (int s = 1; s < STAGES; s++) begin
      x = x_q[s-1];
      y = y_q[s-1];
      z = z_q[s-1];
      for (int i = 2 * s - 2; i < 2 * s; i++) begin
        if (!y[XY_W-1]) begin
          x_next = x + (y >>> i);
          y = y - (x >>> i);
          z = z + ATAN[i];
        end else begin
          x_next = x - (y >>> i);
          y = y + (x >>> i);
          z = z - ATAN[i];
        end
        x = x_next;
      end
      x_d[s] = x;
      y_d[s] = y;
      z_d[s] = z;
    end
  end

  always_ff @(posedge clk_i) begin
    x_q <= x_d;
    y_q <= y_d;
    z_q <= z_d;
  end

  assign angle_o = z_q[STAGES-1];

  `SVL_ASSERT_INIT(a_width, ANG_W == 20 && ITER % 2 == 0)

endmodule
