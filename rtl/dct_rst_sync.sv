// Reset synchronizer: asynchronous assertion, release after STAGES flops
module dct_rst_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_async_n,
    output logic rst_sync_n
);

  if (STAGES < 2) begin : g_stages_error
    $error("dct_rst_sync: STAGES must be at least 2");
  end

  logic [STAGES-1:0] sync_chain;

  // The chain shifts every cycle, so the enable is tied high on purpose.
  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      sync_chain <= '0;
    end else begin
      sync_chain <= {sync_chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = sync_chain[STAGES-1];

endmodule
