// Block floating point step: one shift for all points from an OR tree.
module svl_fft_bfp
  import svl_fft_pkg::*;
#(
    parameter int N = 128,
    parameter int IN_W = ROT_W
) (
    input  logic                              clk_i,
    input  logic                              en_i,    // holds every register when low
    input  logic [    N-1:0][1:0][  IN_W-1:0] data_i,
    input  logic [EXP_W-1:0]                  exp_i,
    output logic [    N-1:0][1:0][DATA_W-1:0] data_o,
    output logic [EXP_W-1:0]                  exp_o
);

  `include "svl_assert.svh"

  localparam int SHIFTS = IN_W - DATA_W;
  localparam int SHIFT_W = $clog2(SHIFTS + 1);

  typedef logic [SHIFT_W-1:0] shift_t;

  // component does not fit in DATA_W + j bits
  function automatic logic [SHIFTS-1:0] overflow(logic [IN_W-1:0] value);
    logic [SHIFTS-1:0] result;
    for (int j = 0; j < SHIFTS; j++) begin
      logic [IN_W-1:0] upper;
      upper = value >> (DATA_W - 1 + j);
      result[j] = !((upper == '0) || (upper == ({IN_W{1'b1}} >> (DATA_W - 1 + j))));
    end
    return result;
  endfunction

  // OR TREE
  logic   [SHIFTS-1:0]                over;
  shift_t                             shift_d;
  shift_t                             shift_q;
  logic   [     N-1:0][1:0][IN_W-1:0] data_q;
  logic   [ EXP_W-1:0]                exp_q;

  always_comb begin
    over = '0;
    for (int p = 0; p < N; p++) begin
      over |= overflow(data_i[p][1]) | overflow(data_i[p][0]);
    end
    shift_d = '0;
    for (int j = 0; j < SHIFTS; j++) begin
      shift_d += shift_t'(over[j]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      shift_q <= shift_d;
      data_q  <= data_i;
      exp_q   <= exp_i;
    end
  end

  // SHIFT, ROUND AND SATURATE
  localparam logic signed [IN_W:0] DATA_MAX = (1 <<< (DATA_W - 1)) - 1;
  localparam logic signed [IN_W:0] DATA_MIN = -(1 <<< (DATA_W - 1));

  logic [N-1:0][1:0][DATA_W-1:0] data_d;

  always_comb begin
    logic signed [IN_W:0] value;
    logic signed [IN_W:0] rounded;
    for (int p = 0; p < N; p++) begin
      for (int c = 0; c < 2; c++) begin
        value   = (IN_W + 1)'($signed(data_q[p][c]));
        rounded = value;
        for (int s = 1; s <= SHIFTS; s++) begin
          if (shift_q == shift_t'(s)) rounded = (value + (IN_W + 1)'(1 <<< (s - 1))) >>> s;
        end
        if (rounded > DATA_MAX) data_d[p][c] = DATA_MAX[DATA_W-1:0];
        else if (rounded < DATA_MIN) data_d[p][c] = DATA_MIN[DATA_W-1:0];
        else data_d[p][c] = rounded[DATA_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      data_o <= data_d;
      exp_o  <= exp_q + EXP_W'(shift_q);
    end
  end

  `SVL_ASSERT_INIT(a_widths, SHIFTS >= 1 && SHIFTS <= 7)

endmodule
