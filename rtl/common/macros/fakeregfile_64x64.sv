// Simulation model of the 64-word by 64-bit register file macro of the PDK.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  svl_regfile_model #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_model (
      .*
  );

endmodule
