// AXI4-Lite slave of the register file.
// The write address and data are taken in either order and held until the
// write response has been accepted, and the read address until the read data
// has been accepted, so one write and one read are outstanding at most. The
// register file sees each as a request held until its done pulse.
module hb_csr_axil (
    input wire clk,
    input wire rst_n,
    input wire axil_ready_en,

    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [15:0] s_axil_araddr,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    output wire        wr_req_valid,
    output wire [15:0] wr_req_addr,
    output wire [31:0] wr_req_data,
    output wire [ 3:0] wr_req_strb,
    input  wire        wr_done,
    input  wire        wr_done_err,

    output wire        rd_req_valid,
    output wire [15:0] rd_req_addr,
    input  wire        rd_done,
    input  wire [31:0] rd_done_data,
    input  wire        rd_done_err
);
  `include "hb_defs.vh"
  `include "hb_regs.vh"

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // write channels
  reg                       aw_full_q;
  reg  [HB_AXIL_ADDR_W-1:0] aw_addr_q;
  reg                       w_full_q;
  reg  [HB_AXIL_DATA_W-1:0] w_data_q;
  reg  [               3:0] w_strb_q;
  reg                       b_valid_q;
  reg  [               1:0] b_resp_q;

  wire                      aw_ready = axil_ready_en && !aw_full_q;
  wire                      w_ready = axil_ready_en && !w_full_q;
  wire                      aw_fire = s_axil_awvalid && aw_ready;
  wire                      w_fire = s_axil_wvalid && w_ready;
  wire                      b_fire = b_valid_q && s_axil_bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      aw_addr_q <= {HB_AXIL_ADDR_W{1'b0}};
      w_full_q  <= 1'b0;
      w_data_q  <= {HB_AXIL_DATA_W{1'b0}};
      w_strb_q  <= 4'd0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else begin
      if (aw_fire) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr;
      end
      if (w_fire) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end
      if (wr_done) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= wr_done_err ? RESP_SLVERR : RESP_OKAY;
      end
      if (b_fire) begin
        b_valid_q <= 1'b0;
        aw_full_q <= 1'b0;
        w_full_q  <= 1'b0;
      end
    end
  end

  assign s_axil_awready = aw_ready;
  assign s_axil_wready  = w_ready;
  assign s_axil_bvalid  = b_valid_q;
  assign s_axil_bresp   = b_resp_q;

  assign wr_req_valid   = aw_full_q && w_full_q && !b_valid_q;
  assign wr_req_addr    = aw_addr_q;
  assign wr_req_data    = w_data_q;
  assign wr_req_strb    = w_strb_q;

  // read channels
  reg                       ar_full_q;
  reg  [HB_AXIL_ADDR_W-1:0] ar_addr_q;
  reg                       r_valid_q;
  reg  [HB_AXIL_DATA_W-1:0] r_data_q;
  reg  [               1:0] r_resp_q;

  wire                      ar_ready = axil_ready_en && !ar_full_q;
  wire                      ar_fire = s_axil_arvalid && ar_ready;
  wire                      r_fire = r_valid_q && s_axil_rready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_full_q <= 1'b0;
      ar_addr_q <= {HB_AXIL_ADDR_W{1'b0}};
      r_valid_q <= 1'b0;
      r_data_q  <= {HB_AXIL_DATA_W{1'b0}};
      r_resp_q  <= RESP_OKAY;
    end else begin
      if (ar_fire) begin
        ar_full_q <= 1'b1;
        ar_addr_q <= s_axil_araddr;
      end
      if (rd_done) begin
        r_valid_q <= 1'b1;
        r_data_q  <= rd_done_err ? {HB_AXIL_DATA_W{1'b0}} : rd_done_data;
        r_resp_q  <= rd_done_err ? RESP_SLVERR : RESP_OKAY;
      end
      if (r_fire) begin
        r_valid_q <= 1'b0;
        ar_full_q <= 1'b0;
      end
    end
  end

  assign s_axil_arready = ar_ready;
  assign s_axil_rvalid  = r_valid_q;
  assign s_axil_rdata   = r_data_q;
  assign s_axil_rresp   = r_resp_q;

  assign rd_req_valid   = ar_full_q && !r_valid_q;
  assign rd_req_addr    = ar_addr_q;

endmodule
