module hb_reset_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

endmodule
