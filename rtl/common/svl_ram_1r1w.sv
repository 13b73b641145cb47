// One-read one-write RAM wrapper with a registered read port.
module svl_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [   AW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [   AW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  `include "svl_assert.svh"

  // BEHAVIOURAL ARRAY
  // A read of the address written in the same cycle returns the old word, as the
  // regfile macros do.
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

  `SVL_ASSERT_INIT(a_depth_pow2, DEPTH == (1 << AW))

endmodule
