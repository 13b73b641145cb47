// Reset synchronizer: asynchronous assertion, deassertion on the second clock edge.
module svl_reset_sync #(
    parameter int COPIES = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic [COPIES-1:0] rst_no
);

  `include "svl_assert.svh"

  logic first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
    end else begin
      first_q <= 1'b1;
    end
  end

  // SECOND STAGE
  // The second stage is built once per reset tree, so each copy drives the tree
  // of one unit from a flop of its own and leaves in the same cycle. The copies
  // are kept apart in synthesis, which would else merge them into one net.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *) logic second_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        second_q <= 1'b0;
      end else begin
        second_q <= first_q;
      end
    end

    assign rst_no[copy] = second_q;
  end

  `SVL_ASSERT_INIT(a_copies, COPIES >= 1)

endmodule
