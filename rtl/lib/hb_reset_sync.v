// Reset synchronizer, asynchronous assertion
module hb_reset_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  reg sync_stage1;
  reg sync_stage2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_stage1 <= 1'b0;
      sync_stage2 <= 1'b0;
    end else begin
      sync_stage1 <= 1'b1;
      sync_stage2 <= sync_stage1;
    end
  end

  assign rst_sync_n = sync_stage2;

endmodule
