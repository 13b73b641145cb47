// Simulation model of the PDK's one-read one-write register file macros.
module svl_regfile_model #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             rclk,
    input  logic             wclk,
    input  logic             ren_in,
    input  logic [   AW-1:0] raddr_in,
    output logic [WIDTH-1:0] rdata_out,
    input  logic             wen_in,
    input  logic [   AW-1:0] waddr_in,
    input  logic [WIDTH-1:0] wdata_in,
    input  logic [WIDTH-1:0] wmask_in
);

  `include "svl_assert.svh"

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Write with bit mask
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the word written at the same edge returns the old word. An edge without a
  // read leaves the output unknown, as in the PDK's behavioural view, because the macro
  // does not promise to hold it.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
`ifdef VERILATOR
      // In the two-state runs of Verilator an X would become random bits, so the word is
      // inverted instead, which is repeatable and never equals the word held.
      rdata_out <= ~rdata_out;
`else
      rdata_out <= 'x;
`endif
    end
  end

  `SVL_ASSERT(a_waddr_known, wen_in |-> !$isunknown(waddr_in), wclk, 1'b1)
  `SVL_ASSERT(a_raddr_known, ren_in |-> !$isunknown(raddr_in), rclk, 1'b1)

endmodule
