// Routed hb_cnu netlist against the RTL on the same random check-node inputs
`timescale 1ns / 1ps
module hb_cnu_gls_tb;
  `include "hb_defs.vh"

  localparam real CLOCK_PERIOD_NS = 12.5;
  localparam integer V2C_W = HB_CHECK_LANES * HB_SLOTS * HB_WORD_W;
  localparam integer SYN_W = HB_CHECK_LANES * HB_ROUNDS;
  localparam integer MESSAGES = V2C_W / HB_MSG_W;
  localparam integer X_CYCLES = 3;
  localparam integer RESET_CYCLES = 4;
  localparam integer OFFSET_HOLD = 64;
  localparam integer MAX_REPORTED = 10;
  localparam integer INVALID_ODDS = 8192;

  // stimulus modes, picked per cycle
  localparam integer MODE_MIXED = 0;
  localparam integer MODE_SPARSE = 1;
  localparam integer MODE_TIES = 2;
  localparam integer MODES = 3;

  reg                                clk;
  reg                                rst_n;
  reg  [          HB_OFFSET_W-1:0] cnu_offset;
  reg                                cnu_in_valid;
  reg  [            HB_ADDR_W-1:0] cnu_in_addr;
  reg  [                V2C_W-1:0] cnu_in_v2c;
  reg  [                SYN_W-1:0] cnu_in_syn;

  wire                               rtl_out_valid;
  wire [            HB_ADDR_W-1:0] rtl_out_addr;
  wire [                V2C_W-1:0] rtl_out_c2v;
  wire                               rtl_integrity_err;
  wire                               gate_out_valid;
  wire [            HB_ADDR_W-1:0] gate_out_addr;
  wire [                V2C_W-1:0] gate_out_c2v;
  wire                               gate_integrity_err;

  integer                            seed;
  integer                            cycles;
  integer                            cycle;
  integer                            errors;
  integer                            compared;
  integer                            valid_outputs;
  integer                            flagged_outputs;
  integer                            reported;

  hb_cnu u_rtl (
      .clk              (clk),
      .rst_n            (rst_n),
      .cnu_offset       (cnu_offset),
      .cnu_in_valid     (cnu_in_valid),
      .cnu_in_addr      (cnu_in_addr),
      .cnu_in_v2c       (cnu_in_v2c),
      .cnu_in_syn       (cnu_in_syn),
      .cnu_out_valid    (rtl_out_valid),
      .cnu_out_addr     (rtl_out_addr),
      .cnu_out_c2v      (rtl_out_c2v),
      .cnu_integrity_err(rtl_integrity_err)
  );

  hb_cnu_routed u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .cnu_offset       (cnu_offset),
      .cnu_in_valid     (cnu_in_valid),
      .cnu_in_addr      (cnu_in_addr),
      .cnu_in_v2c       (cnu_in_v2c),
      .cnu_in_syn       (cnu_in_syn),
      .cnu_out_valid    (gate_out_valid),
      .cnu_out_addr     (gate_out_addr),
      .cnu_out_c2v      (gate_out_c2v),
      .cnu_integrity_err(gate_integrity_err)
  );

  // one draw of the seeded generator, so a run replays from its seed
  function [31:0] draw_word;
    begin
      draw_word = $random(seed);
    end
  endfunction

  initial clk = 1'b0;
  always #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;

  // One message of the chosen mode. An invalid tag is rare, so that most
  // cycles leave the integrity flag clear.
  function [HB_MSG_W-1:0] random_message(input integer mode);
    integer            draw;
    reg     [    31:0] word;
    reg     [HB_EXN_W-1:0] exn;
    reg     [HB_MAG_W-1:0] magnitude;
    begin
      draw = draw_word() % 1024;
      if (draw_word() % INVALID_ODDS == 0) begin
        exn = HB_EXN_INVALID;
      end else if (mode == MODE_SPARSE) begin
        exn = (draw < 640) ? HB_EXN_INF : ((draw < 960) ? HB_EXN_NORMAL : HB_EXN_ZERO);
      end else begin
        exn = (draw < 128) ? HB_EXN_INF : ((draw < 256) ? HB_EXN_ZERO : HB_EXN_NORMAL);
      end
      word = draw_word();
      magnitude = (mode == MODE_TIES) ? {3'b000, word[1:0]} : word[HB_MAG_W-1:0];
      random_message = {exn, draw_word() % 2 == 1, magnitude};
    end
  endfunction

  task automatic drive_random(input integer index);
    integer mode;
    integer message;
    reg [31:0] word;
    reg [63:0] syndromes;
    begin
      mode = draw_word() % MODES;
      cnu_in_valid = (draw_word() % 4) != 0;
      word = draw_word();
      cnu_in_addr = word[HB_ADDR_W-1:0];
      for (message = 0; message < MESSAGES; message = message + 1) begin
        cnu_in_v2c[HB_MSG_W*message+:HB_MSG_W] = random_message(mode);
      end
      syndromes = {draw_word(), draw_word()};
      cnu_in_syn = syndromes[SYN_W-1:0];
      if (index % OFFSET_HOLD == 0) begin
        word = draw_word();
        cnu_offset = word[HB_OFFSET_W-1:0];
      end
    end
  endtask

  task automatic report(input string what);
    begin
      errors = errors + 1;
      if (reported < MAX_REPORTED) begin
        $display("gls: cycle %0d: %s", cycle, what);
        reported = reported + 1;
      end
    end
  endtask

  // control outputs must be known from the first reset cycle on
  task automatic check_control_known;
    begin
      if (^{gate_out_valid, gate_out_addr, gate_integrity_err} === 1'bx) begin
        report($sformatf("netlist control output unknown (valid %b, addr %b, integrity %b)",
                         gate_out_valid, gate_out_addr, gate_integrity_err));
      end
    end
  endtask

  // Outputs are compared each cycle. The C2V data is held, not reset, so it is
  // compared only where the RTL marks it valid.
  task automatic compare_outputs;
    begin
      compared = compared + 1;
      if (gate_out_valid !== rtl_out_valid) begin
        report($sformatf("valid netlist %b, RTL %b", gate_out_valid, rtl_out_valid));
      end
      if (gate_integrity_err !== rtl_integrity_err) begin
        report($sformatf("integrity flag netlist %b, RTL %b", gate_integrity_err,
                         rtl_integrity_err));
      end
      if (rtl_out_valid === 1'b1) begin
        valid_outputs = valid_outputs + 1;
        if (rtl_integrity_err === 1'b1) begin
          flagged_outputs = flagged_outputs + 1;
        end
        if (gate_out_addr !== rtl_out_addr) begin
          report($sformatf("address netlist %0d, RTL %0d", gate_out_addr, rtl_out_addr));
        end
        if (^rtl_out_c2v === 1'bx) begin
          report("RTL C2V output unknown while valid");
        end
        if (gate_out_c2v !== rtl_out_c2v) begin
          report("C2V words differ between the netlist and the RTL");
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      $display("gls: FAIL, no +seed given");
      $finish;
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      $display("gls: FAIL, no +cycles given");
      $finish;
    end
    errors = 0;
    compared = 0;
    valid_outputs = 0;
    flagged_outputs = 0;
    reported = 0;
    cycle = 0;

    // Inputs and reset start unknown, so every flop starts from X
    rst_n = 1'bx;
    cnu_offset = 'x;
    cnu_in_valid = 1'bx;
    cnu_in_addr = 'x;
    cnu_in_v2c = 'x;
    cnu_in_syn = 'x;
    repeat (X_CYCLES) @(negedge clk);

    // reset with random inputs
    rst_n = 1'b0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      drive_random(cycle);
      @(negedge clk);
      check_control_known;
    end

    // random traffic
    rst_n = 1'b1;
    for (cycle = 0; cycle < cycles; cycle = cycle + 1) begin
      drive_random(cycle);
      @(negedge clk);
      check_control_known;
      compare_outputs;
    end

    $display("gls: %0d cycles compared, %0d valid outputs, %0d with the integrity flag",
             compared, valid_outputs, flagged_outputs);
    if (valid_outputs == 0 || flagged_outputs == 0 || flagged_outputs == valid_outputs) begin
      report("the stimulus did not reach both values of the integrity flag");
    end
    if (errors == 0) begin
      $display("gls: PASS");
    end else begin
      $display("gls: FAIL, %0d mismatches", errors);
    end
    $finish;
  end

endmodule
