// Host access cover points, sampled at the AXI4-Lite ports of hb_csr
module hb_csr_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [15:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic [ 3:0] err_valid
);

  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [3:0] FullStrobe = 4'hF;

  localparam logic [15:0] RegErrlog = 16'h0010;
  localparam logic [15:0] RegErrlogLevel = 16'h0014;
  localparam int LogEntries = 16;
  localparam int LevelOverflowBit = 8;
  localparam int ErrlogValidBit = 31;

  // register kinds of the map
  typedef enum int {
    RegReadOnly,
    RegIrqStatus,
    RegIrqEnable,
    RegWriteOnly,
    RegInputMode,
    RegStream,
    RegCounter,
    RegClassParam,
    RegSchedule,
    RegUnmapped
  } reg_kind_e;

  typedef enum int {
    WriteReadOnlyRefused,
    WriteUnmappedRefused,
    WritePartialRefused,
    WriteIrqClearOkay,
    WriteIrqEnableOkay,
    WriteOnlyOkay,
    WriteOnlyRefused,
    WriteModeOkay,
    WriteModeRefused,
    WriteStreamOkay,
    WriteStreamRefused,
    WriteClassOkay,
    WriteClassRefused,
    WriteScheduleOkay,
    WriteScheduleRefused,
    WriteUnexpected
  } write_case_e;

  typedef enum int {
    ReadStatusOkay,
    ReadErrlogEntry,
    ReadErrlogEmpty,
    ReadLevelFull,
    ReadLevelOverflow,
    ReadIrqOkay,
    ReadWriteOnlyOkay,
    ReadModeOkay,
    ReadStreamOkay,
    ReadCounterOkay,
    ReadClassOkay,
    ReadScheduleOkay,
    ReadUnmappedRefused,
    ReadUnexpected
  } read_case_e;

  typedef enum int {
    AddressFirst,
    DataFirst,
    SameCycle
  } write_order_e;

  function automatic reg_kind_e reg_kind(input logic [15:0] address);
    logic [15:0] word;
    word = {address[15:2], 2'b00};
    if (word inside {16'h0000, 16'h0004, 16'h0010, 16'h0014, 16'h001C}) return RegReadOnly;
    if (word inside {[16'h0040 : 16'h004C]}) return RegReadOnly;
    if (word == 16'h0008) return RegIrqStatus;
    if (word == 16'h000C) return RegIrqEnable;
    if (word inside {16'h0018, 16'h0020}) return RegWriteOnly;
    if (word == 16'h0024) return RegInputMode;
    if (word inside {[16'h0100 : 16'h02FF]}) begin
      return (word[4:0] == 5'h1C) ? RegReadOnly : RegStream;
    end
    if (word inside {[16'h0400 : 16'h05FF]}) begin
      return (word[4:0] <= 5'h10) ? RegCounter : RegUnmapped;
    end
    if (word inside {[16'h0800 : 16'h08FF]}) begin
      return (word[5:0] <= 6'h2C) ? RegClassParam : RegUnmapped;
    end
    if (word inside {[16'h0A00 : 16'h0AFF]}) return RegClassParam;
    if (word inside {[16'h4000 : 16'h7FFF]}) begin
      return (word[11:0] <= 12'h47C) ? RegSchedule : RegUnmapped;
    end
    return RegUnmapped;
  endfunction

  write_case_e write_case;
  read_case_e read_case;
  write_order_e write_order;
  logic write_refused;
  logic read_during_write;
  logic response_held;
  int unsigned error_sources;

  covergroup cg_csr_write;
    cp_case: coverpoint write_case {
      bins read_only_refused = {WriteReadOnlyRefused};
      bins unmapped_refused = {WriteUnmappedRefused};
      bins partial_strobe_refused = {WritePartialRefused};
      bins irq_clear_okay = {WriteIrqClearOkay};
      bins irq_enable_okay = {WriteIrqEnableOkay};
      bins write_only_okay = {WriteOnlyOkay};
      bins write_only_refused = {WriteOnlyRefused};
      bins mode_okay = {WriteModeOkay};
      bins mode_refused = {WriteModeRefused};
      bins stream_okay = {WriteStreamOkay};
      bins stream_refused = {WriteStreamRefused};
      bins class_param_okay = {WriteClassOkay};
      bins class_param_refused = {WriteClassRefused};
      bins schedule_okay = {WriteScheduleOkay};
      bins schedule_refused = {WriteScheduleRefused};
    }
    cp_order: coverpoint write_order {
      bins address_first = {AddressFirst};
      bins data_first = {DataFirst};
      bins same_cycle = {SameCycle};
    }
    cp_refused: coverpoint write_refused {
      bins okay = {1'b0};
      bins slverr = {1'b1};
    }
    cp_held: coverpoint response_held {
      bins taken = {1'b0};
      bins held = {1'b1};
    }
    x_order_response: cross cp_order, cp_refused;
  endgroup

  covergroup cg_csr_read;
    cp_case: coverpoint read_case {
      bins status_okay = {ReadStatusOkay};
      bins errlog_entry = {ReadErrlogEntry};
      bins errlog_empty = {ReadErrlogEmpty};
      bins level_full = {ReadLevelFull};
      bins level_overflow = {ReadLevelOverflow};
      bins irq_okay = {ReadIrqOkay};
      bins write_only_okay = {ReadWriteOnlyOkay};
      bins mode_okay = {ReadModeOkay};
      bins stream_okay = {ReadStreamOkay};
      bins counter_okay = {ReadCounterOkay};
      bins class_param_okay = {ReadClassOkay};
      bins schedule_okay = {ReadScheduleOkay};
      bins unmapped_refused = {ReadUnmappedRefused};
    }
    cp_during_write: coverpoint read_during_write {
      bins alone = {1'b0};
      bins write_open = {1'b1};
    }
    cp_held: coverpoint response_held {
      bins taken = {1'b0};
      bins held = {1'b1};
    }
  endgroup

  covergroup cg_csr_errors;
    cp_sources: coverpoint error_sources {
      bins one = {1};
      bins two_or_more = {[2 : 4]};
    }
  endgroup

  cg_csr_write cov_write = new();
  cg_csr_read cov_read = new();
  cg_csr_errors cov_errors = new();

  // open write and read
  logic aw_taken;
  logic w_taken;
  logic [15:0] aw_address;
  logic [3:0] w_strobe;
  longint aw_cycle;
  longint w_cycle;
  longint cycle;
  logic b_waited;
  logic [15:0] ar_address;
  logic ar_during_write;
  logic r_waited;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_taken <= 1'b0;
      w_taken  <= 1'b0;
      b_waited <= 1'b0;
      r_waited <= 1'b0;
      cycle    <= 0;
    end else begin
      cycle <= cycle + 1;

      // write response
      if (s_axil_bvalid && !s_axil_bready) b_waited <= 1'b1;
      if (s_axil_bvalid && s_axil_bready) begin
        reg_kind_e kind;
        kind = reg_kind(aw_address);
        write_refused = s_axil_bresp == RespSlverr;
        write_order = (aw_cycle < w_cycle) ? AddressFirst :
            (aw_cycle > w_cycle) ? DataFirst : SameCycle;
        response_held = b_waited;
        if (w_strobe != FullStrobe) begin
          write_case = write_refused ? WritePartialRefused : WriteUnexpected;
        end else begin
          case (kind)
            RegReadOnly, RegCounter:
            write_case = write_refused ? WriteReadOnlyRefused : WriteUnexpected;
            RegUnmapped: write_case = write_refused ? WriteUnmappedRefused : WriteUnexpected;
            RegIrqStatus: write_case = write_refused ? WriteUnexpected : WriteIrqClearOkay;
            RegIrqEnable: write_case = write_refused ? WriteUnexpected : WriteIrqEnableOkay;
            RegWriteOnly: write_case = write_refused ? WriteOnlyRefused : WriteOnlyOkay;
            RegInputMode: write_case = write_refused ? WriteModeRefused : WriteModeOkay;
            RegStream: write_case = write_refused ? WriteStreamRefused : WriteStreamOkay;
            RegClassParam: write_case = write_refused ? WriteClassRefused : WriteClassOkay;
            default: write_case = write_refused ? WriteScheduleRefused : WriteScheduleOkay;
          endcase
        end
        cov_write.sample();
        aw_taken <= 1'b0;
        w_taken  <= 1'b0;
        b_waited <= 1'b0;
      end

      // next write address and data, after the response that closes a write
      if (s_axil_awvalid && s_axil_awready) begin
        aw_taken   <= 1'b1;
        aw_address <= s_axil_awaddr;
        aw_cycle   <= cycle;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_taken  <= 1'b1;
        w_strobe <= s_axil_wstrb;
        w_cycle  <= cycle;
      end

      // read address
      if (s_axil_arvalid && s_axil_arready) begin
        ar_address      <= s_axil_araddr;
        ar_during_write <= aw_taken || w_taken || s_axil_bvalid;
      end

      // read response
      if (s_axil_rvalid && !s_axil_rready) r_waited <= 1'b1;
      if (s_axil_rvalid && s_axil_rready) begin
        logic [15:0] word;
        logic refused;
        word = {ar_address[15:2], 2'b00};
        refused = s_axil_rresp == RespSlverr;
        read_during_write = ar_during_write;
        response_held = r_waited;
        case (reg_kind(ar_address))
          RegUnmapped: read_case = refused ? ReadUnmappedRefused : ReadUnexpected;
          RegReadOnly: begin
            if (refused) read_case = ReadUnexpected;
            else if (word == RegErrlog)
              read_case = s_axil_rdata[ErrlogValidBit] ? ReadErrlogEntry : ReadErrlogEmpty;
            else if (word == RegErrlogLevel && s_axil_rdata[LevelOverflowBit])
              read_case = ReadLevelOverflow;
            else if (word == RegErrlogLevel && int'(s_axil_rdata[4:0]) == LogEntries)
              read_case = ReadLevelFull;
            else read_case = ReadStatusOkay;
          end
          RegIrqStatus, RegIrqEnable: read_case = refused ? ReadUnexpected : ReadIrqOkay;
          RegWriteOnly:
          read_case = (refused || s_axil_rdata != 0) ? ReadUnexpected : ReadWriteOnlyOkay;
          RegInputMode: read_case = refused ? ReadUnexpected : ReadModeOkay;
          RegStream: read_case = refused ? ReadUnexpected : ReadStreamOkay;
          RegCounter: read_case = refused ? ReadUnexpected : ReadCounterOkay;
          RegClassParam: read_case = refused ? ReadUnexpected : ReadClassOkay;
          default: read_case = refused ? ReadUnexpected : ReadScheduleOkay;
        endcase
        cov_read.sample();
        r_waited <= 1'b0;
      end

      // errors raised in one cycle
      if (|err_valid) begin
        error_sources = $countones(err_valid);
        cov_errors.sample();
      end
    end
  end

endmodule

bind hb_csr hb_csr_cov u_csr_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .err_valid     (err_valid)
);
