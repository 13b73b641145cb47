// Elastic buffer regrouping interpolator blocks into full 2P-sample blocks.
module svl_ebuf
  import svl_pkg::*;
#(
    parameter  int P  = 32,
    localparam int EP = 2 * P
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  smp_t     [EP-1:0] x_i,
    input  smp_t     [EP-1:0] y_i,
    input  logic              skip_i,
    input  side_t             side_i,
    output smp_t     [EP-1:0] x_o,
    output smp_t     [EP-1:0] y_o,
    output side_t             side_o,
    output logic              parity_o,
    output stat_eb_t          stat_o
);

  `include "svl_assert.svh"

  localparam int SLOTS = 2 * EP;
  localparam int SHIFT_W = $clog2(EP);
  localparam logic [FILL_W-1:0] BLOCK = FILL_W'(EP);

  // STATE
  smp_t [SLOTS-1:0] x_buf_q, y_buf_q;
  logic [ SLOTS-1:0] epoch_buf_q;
  logic [FILL_W-1:0] fill_q;
  logic [CNT_W-1:0] wr_q, rd_q;

  // EMIT DECISION
  logic emit;
  logic [FILL_W-1:0] keep;  // samples that stay, always below 2P
  logic [FILL_W-1:0] count;  // samples written this cycle

  assign emit  = fill_q >= BLOCK;
  assign keep  = emit ? fill_q - BLOCK : fill_q;
  assign count = !side_i.valid ? '0 : skip_i ? BLOCK - 1'b1 : BLOCK;

  // WRITE SHIFTER
  // The input lands at slot keep, so the shifter needs log2(2P) levels and the
  // read side none.
  // Each level is built in place from the top slot down, so a slot reads its
  // source before that source is overwritten.
  smp_t x_placed[SLOTS];
  smp_t y_placed[SLOTS];
  logic epoch_placed[SLOTS];

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      x_placed[i] = (i < EP) ? x_i[i%EP] : '0;
      y_placed[i] = (i < EP) ? y_i[i%EP] : '0;
      epoch_placed[i] = (i < EP) ? side_i.epoch : 1'b0;
    end
    for (int b = 0; b < SHIFT_W; b++) begin
      if (keep[b]) begin
        for (int i = SLOTS - 1; i >= 0; i--) begin
          x_placed[i] = (i >= (1 << b)) ? x_placed[(i+SLOTS-(1<<b))%SLOTS] : '0;
          y_placed[i] = (i >= (1 << b)) ? y_placed[(i+SLOTS-(1<<b))%SLOTS] : '0;
          epoch_placed[i] = (i >= (1 << b)) ? epoch_placed[(i+SLOTS-(1<<b))%SLOTS] : 1'b0;
        end
      end
    end
  end

  // BUFFER UPDATE
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (FILL_W'(i) >= keep) begin
        x_buf_q[i] <= x_placed[i];
        y_buf_q[i] <= y_placed[i];
        epoch_buf_q[i] <= epoch_placed[i];
      end else if (emit) begin
        // Only slots below 2P get here, because keep is below 2P.
        x_buf_q[i] <= x_buf_q[(i+EP)%SLOTS];
        y_buf_q[i] <= y_buf_q[(i+EP)%SLOTS];
        epoch_buf_q[i] <= epoch_buf_q[(i+EP)%SLOTS];
      end
    end
  end

  // Both write-counter sums are formed from the register alone, so the late
  // valid and skip inputs only drive the final select.
  logic [CNT_W-1:0] wr_full, wr_short;

  assign wr_full  = wr_q + CNT_W'(EP);
  assign wr_short = wr_q + CNT_W'(EP - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      wr_q   <= '0;
      rd_q   <= '0;
    end else begin
      fill_q <= keep + count;
      if (side_i.valid) begin
        wr_q <= skip_i ? wr_short : wr_full;
      end
      if (emit) begin
        rd_q <= rd_q + CNT_W'(EP);
      end
    end
  end

  // OUTPUT BLOCK
  always_ff @(posedge clk_i) begin
    if (emit) begin
      x_o <= x_buf_q[EP-1:0];
      y_o <= y_buf_q[EP-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_o <= '0;
    end else begin
      side_o.valid <= emit;
      if (emit) begin
        side_o.epoch <= epoch_buf_q[0];
      end
    end
  end

  assign parity_o = wr_q[0];
  assign stat_o   = '{fill: fill_q, wr_count: wr_q, rd_count: rd_q};

  // IDLE PATTERN CHECKS
  // The buffer is armed by an emission and disarmed by an invalid input block.
  logic armed_q;
  logic armed_d;
  logic idle_seen_q;
  logic [FILL_W-1:0] idle_gap_q;
  logic idle_armed;

  assign armed_d = (armed_q || emit) && side_i.valid;
  assign idle_armed = armed_q && !emit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      idle_seen_q <= 1'b0;
      idle_gap_q <= '0;
    end else begin
      armed_q <= armed_d;
      idle_seen_q <= armed_d && (idle_seen_q || idle_armed);
      if (idle_armed) begin
        idle_gap_q <= FILL_W'(1);
      end else if (idle_gap_q < BLOCK) begin
        idle_gap_q <= idle_gap_q + 1'b1;
      end
    end
  end

  // ASSERTIONS
  `SVL_ASSERT(a_conserve, wr_q - rd_q == CNT_W'(fill_q), clk_i, rst_ni)
  `SVL_ASSERT(a_fill_bound, fill_q < FILL_W'(SLOTS), clk_i, rst_ni)
  `SVL_ASSERT(a_armed_fill, !armed_q || fill_q >= BLOCK - 1'b1, clk_i, rst_ni)
  `SVL_ASSERT(a_no_double_idle, (idle_armed && side_i.valid) |=> emit, clk_i, rst_ni)
  `SVL_ASSERT(a_idle_spacing, !(idle_armed && idle_seen_q) || idle_gap_q >= BLOCK, clk_i, rst_ni)
  `SVL_ASSERT(a_skip_valid, !skip_i || side_i.valid, clk_i, rst_ni)
  `SVL_ASSERT(a_out_known, !side_o.valid || !$isunknown({x_o, y_o}), clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_side_known, side_o, clk_i, rst_ni)
  `SVL_ASSERT_INIT(a_fill_width, 4 * P <= (1 << FILL_W))

`ifdef FORMAL
  // One-expression forms for the formal tools, which take no concurrent SVA.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_conserve : assert (wr_q - rd_q == CNT_W'(fill_q));
      f_fill_bound : assert (fill_q < FILL_W'(SLOTS));
      f_armed_fill : assert (!armed_q || fill_q >= BLOCK - 1'b1);
      f_idle_spacing : assert (!(idle_armed && idle_seen_q) || idle_gap_q >= BLOCK);
      // The fill drops by at most one a cycle after an idle, which makes the
      // spacing inductive.
      f_idle_fill :
      assert (!(armed_q && idle_seen_q && idle_gap_q < BLOCK)
          || fill_q + idle_gap_q >= FILL_W'(2 * EP - 1));
    end
  end
`endif

endmodule
