// One-read one-write RAM wrapper with registered addresses and a registered read port
// that holds its word until the next read.
module svl_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [   AW-1:0] next_waddr_i,  // write address of the next cycle
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [   AW-1:0] next_raddr_i,  // read address of the next cycle
    output logic [WIDTH-1:0] rdata_o
);

  `include "svl_assert.svh"

  // Arrays above this size go to the PDK's register file macros, because
  // synthesis refuses to build them from registers.
  localparam int FLOP_BITS_MAX = 4096;
  localparam int MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PAD = COLUMNS * MACRO_WIDTH - WIDTH;
  localparam int GROUP = 4;  // macro columns behind one address copy
  localparam int COPIES = (COLUMNS + GROUP - 1) / GROUP;

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    // BEHAVIOURAL ARRAY
    // A read of the address written in the same cycle returns the old word, as the
    // regfile macros do.
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [   AW-1:0] waddr_q;
    logic [   AW-1:0] raddr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waddr_q <= '0;
        raddr_q <= '0;
      end else begin
        waddr_q <= next_waddr_i;
        raddr_q <= next_raddr_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_q] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_q];
      end
    end

  end else begin : g_macros

    // ADDRESS COPIES
    // One copy per group of columns keeps the load on each address register small. The
    // attribute stops synthesis from merging the copies back into one register.
    logic [COPIES-1:0][MACRO_AW-1:0] waddr_copy;
    logic [COPIES-1:0][MACRO_AW-1:0] raddr_copy;

    for (genvar g = 0; g < COPIES; g++) begin : g_copy
      (* keep *)logic [MACRO_AW-1:0] waddr_q;
      (* keep *)logic [MACRO_AW-1:0] raddr_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          waddr_q <= '0;
          raddr_q <= '0;
        end else begin
          waddr_q <= MACRO_AW'(next_waddr_i);
          raddr_q <= MACRO_AW'(next_raddr_i);
        end
      end

      assign waddr_copy[g] = waddr_q;
      assign raddr_copy[g] = raddr_q;
    end

    // MACRO COLUMNS
    logic [COLUMNS*MACRO_WIDTH-1:0] wdata_wide;
    logic [COLUMNS*MACRO_WIDTH-1:0] wmask_wide;
    logic [COLUMNS*MACRO_WIDTH-1:0] rdata_wide;

    assign wdata_wide = (COLUMNS * MACRO_WIDTH)'(wdata_i);
    assign wmask_wide = (COLUMNS * MACRO_WIDTH)'({WIDTH{1'b1}});

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      // Named after the macro pins, so that the one instance line of each size
      // connects them with .*
      logic                   ren_in;
      logic [   MACRO_AW-1:0] raddr_in;
      logic [MACRO_WIDTH-1:0] rdata_out;
      logic                   wen_in;
      logic [   MACRO_AW-1:0] waddr_in;
      logic [MACRO_WIDTH-1:0] wdata_in;
      logic [MACRO_WIDTH-1:0] wmask_in;

      assign ren_in = re_i;
      assign raddr_in = raddr_copy[c/GROUP];
      assign wen_in = we_i;
      assign waddr_in = waddr_copy[c/GROUP];
      assign wdata_in = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
      assign wmask_in = wmask_wide[c*MACRO_WIDTH+:MACRO_WIDTH];

      assign rdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH] = rdata_out;

      if (MACRO_DEPTH == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk(clk_i),
            .wclk(clk_i),
            .*
        );
      end else if (MACRO_DEPTH == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk(clk_i),
            .wclk(clk_i),
            .*
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk(clk_i),
            .wclk(clk_i),
            .*
        );
      end
    end

    // READ HOLD
    // The macros leave their output undefined at an edge without a read, so the word is
    // copied in the cycle after its read and shown from the copy until the next read.
    // The enable register resets to 1, so that where re_i is tied high it is constant
    // and synthesis removes the whole hold.
    logic             read_q;
    logic [WIDTH-1:0] hold_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b1;
      end else begin
        read_q <= re_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= rdata_wide[WIDTH-1:0];
      end
    end

    assign rdata_o = read_q ? rdata_wide[WIDTH-1:0] : hold_q;

    // The pad bits of the last column are never written.
    if (PAD > 0) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata_wide[COLUMNS*MACRO_WIDTH-1:WIDTH];
    end

    `SVL_ASSERT(a_waddr_copies, waddr_copy[COPIES-1] == waddr_copy[0], clk_i, rst_ni)
    `SVL_ASSERT(a_raddr_copies, raddr_copy[COPIES-1] == raddr_copy[0], clk_i, rst_ni)

  end

  `SVL_ASSERT(a_read_hold, !re_i && !$isunknown(rdata_o) |=> $stable(rdata_o), clk_i, rst_ni)
  `SVL_ASSERT_INIT(a_depth_pow2, DEPTH == (1 << AW))
  `SVL_ASSERT_INIT(a_macro_depth, DEPTH * WIDTH <= FLOP_BITS_MAX || DEPTH <= 128)

endmodule
