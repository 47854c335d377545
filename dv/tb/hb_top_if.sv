// Port bundles driven by the top-level testbench classes

interface hb_axis_if (
    input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic        tlast;
  logic [ 3:0] tdest;
endinterface

interface hb_axil_if (
    input logic clk
);
  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
endinterface

// Engine status seen by the host thread, and the V2C corruption request it
// hands back to the testbench
interface hb_probe_if (
    input logic clk
);
  localparam integer ENGINES = 4;

  logic [ 1:0] eng_state      [ENGINES];
  logic [63:0] eng_win        [ENGINES];

  logic        corrupt_valid;
  logic [ 1:0] corrupt_engine;
  logic [ 2:0] corrupt_lane;
  logic [ 2:0] corrupt_slot;
  logic [ 4:0] corrupt_addr;
  logic [ 2:0] corrupt_round;
endinterface
