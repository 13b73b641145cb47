// Clock, reset and unknown-output check shared by the reset testbenches.
module svl_reset_check #(
    parameter string UNIT = "",
    parameter string KIND = "control",
    parameter int CYCLES = 64,
    parameter bit RESET_UNKNOWN = 1'b1  // reset pin powers up unknown
) (
    output logic clk_o,
    output logic rst_no,
    input  logic unknown_i  // some checked output is unknown
);

  int   unknown_cycles = 0;

  logic clk = 1'b0;
  logic rst_n = RESET_UNKNOWN ? 1'bx : 1'b0;

  assign clk_o  = clk;
  assign rst_no = rst_n;

  always #1.5625 clk = ~clk;

  // An unknown reset pin falls before the first clock edge.
  initial begin
    if (RESET_UNKNOWN) #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    repeat (CYCLES) begin
      @(negedge clk);
      if (unknown_i !== 1'b0) begin
        unknown_cycles++;
        $error("unknown %s output at %0t", KIND, $time);
      end
    end

    if (unknown_cycles == 0)
      $display("%s: %s outputs known for %0d cycles after reset", UNIT, KIND, CYCLES);
    $finish;
  end

endmodule
