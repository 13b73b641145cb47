// Simulation model of the 32-word by 46-bit register file macro of the PDK.
module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  svl_regfile_model #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_model (
      .*
  );

endmodule
