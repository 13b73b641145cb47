// Output beat FIFO in a registered-read RAM with an AXI4-Stream master port.
module svl_demap_fifo #(
    parameter int WIDTH = 64,
    localparam int DEPTH = 8,
    localparam int AW = $clog2(DEPTH),
    localparam int COUNT_W = AW + 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               wr_valid_i,
    input  logic [  WIDTH-1:0] wr_data_i,
    output logic               drop_o,
    output logic               m_valid_o,
    input  logic               m_ready_i,
    output logic [  WIDTH-1:0] m_data_o,
    output logic [COUNT_W-1:0] count_o
);

  `include "svl_assert.svh"

  logic [COUNT_W-1:0] count_q;
  logic [     AW-1:0] wr_ptr_q;
  logic [     AW-1:0] rd_ptr_q;
  logic [     AW-1:0] wr_ptr_d;
  logic [     AW-1:0] rd_ptr_d;
  logic               out_valid_q;
  logic               write;
  logic               read;

  // The RAM read register is the port register, so a read is issued only when the port
  // is empty or hands over in this cycle.
  assign write = wr_valid_i && count_q != COUNT_W'(DEPTH);
  assign read = count_q != '0 && (!out_valid_q || m_ready_i);
  assign drop_o = wr_valid_i && !write;

  // The RAM takes its addresses a cycle ahead.
  assign wr_ptr_d = wr_ptr_q + AW'(write);
  assign rd_ptr_d = rd_ptr_q + AW'(read);

  svl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .we_i        (write),
      .next_waddr_i(wr_ptr_d),
      .wdata_i     (wr_data_i),
      .re_i        (read),
      .next_raddr_i(rd_ptr_d),
      .rdata_o     (m_data_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      count_q  <= count_q + COUNT_W'(write) - COUNT_W'(read);
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      if (read) begin
        out_valid_q <= 1'b1;
      end else if (m_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign m_valid_o = out_valid_q;
  assign count_o   = count_q;

  `SVL_ASSERT(a_count_bound, count_q <= COUNT_W'(DEPTH), clk_i, rst_ni)
  `SVL_ASSERT(a_pointer_gap, wr_ptr_q - rd_ptr_q == count_q[AW-1:0], clk_i, rst_ni)
  `SVL_ASSERT(a_tvalid_hold, m_valid_o && !m_ready_i |=> m_valid_o, clk_i, rst_ni)
  `SVL_ASSERT(a_tdata_hold, m_valid_o && !m_ready_i |=> $stable(m_data_o), clk_i, rst_ni)
  `SVL_ASSERT(a_drop_only_full, drop_o |-> count_q == COUNT_W'(DEPTH), clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_tvalid_known, m_valid_o, clk_i, rst_ni)
  `SVL_ASSERT(a_tdata_known, !m_valid_o || !$isunknown(m_data_o), clk_i, rst_ni)

endmodule
