// Formal harness of hb_ctab_check at full size
module hb_ctab_check_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        check_start,
    input logic [ 2:0] check_shadow_copy,
    input logic [ 3:0] check_active_index,
    input logic        check_rd_grant,
    input logic [63:0] check_rd_data_s2
);

  // schedule geometry
  localparam int ROWS = 36;
  localparam int ROW_WORDS = 4;
  localparam int SCHED_WORDS = ROWS * ROW_WORDS;
  localparam int ROW_W = 64 * ROW_WORDS;
  localparam int FIELDS = 24;
  localparam int FIELD_W = 9;
  localparam int LANES = 6;
  localparam int ADDRS = 24;
  localparam int SLOTS = 6;
  localparam int SLOT_WORDS = LANES * ADDRS;
  localparam int COVER_WORDS = SLOTS * SLOT_WORDS;
  // shadow read and four active reads
  localparam int READS = 5;

  logic        check_done;
  logic        check_bank_conflict;
  logic        check_out_of_range;
  logic        check_coverage_bad;
  logic [ 3:0] check_differs;
  logic        check_rd_valid;
  logic [10:0] check_rd_addr;

  hb_ctab_check u_check (
      .clk                (clk),
      .rst_n              (rst_n),
      .check_start        (check_start),
      .check_shadow_copy  (check_shadow_copy),
      .check_active_index (check_active_index),
      .check_done         (check_done),
      .check_bank_conflict(check_bank_conflict),
      .check_out_of_range (check_out_of_range),
      .check_coverage_bad (check_coverage_bad),
      .check_differs      (check_differs),
      .check_rd_valid     (check_rd_valid),
      .check_rd_grant     (check_rd_grant),
      .check_rd_addr      (check_rd_addr),
      .check_rd_data_s2   (check_rd_data_s2)
  );

  // schedule fields
  function automatic int field_slot(input int field);
    return (field % 3) + ((field / 3 >= 4) ? 3 : 0);
  endfunction

  function automatic logic [2:0] field_lane(input logic [ROW_W-1:0] row, input int field);
    return row[FIELD_W*field+5+:3];
  endfunction

  function automatic logic [4:0] field_addr(input logic [ROW_W-1:0] row, input int field);
    return row[FIELD_W*field+:5];
  endfunction

  // two ports of one slot on one lane
  function automatic logic row_conflict(input logic [ROW_W-1:0] row);
    logic found = 1'b0;
    for (int first = 0; first < FIELDS; first++) begin
      for (int second = first + 1; second < FIELDS; second++) begin
        if (field_slot(first) == field_slot(second) &&
            field_lane(row, first) == field_lane(row, second))
          found = 1'b1;
      end
    end
    return found;
  endfunction

  // two ports of one slot naming the same word
  function automatic logic row_repeat(input logic [ROW_W-1:0] row);
    logic found = 1'b0;
    for (int first = 0; first < FIELDS; first++) begin
      for (int second = first + 1; second < FIELDS; second++) begin
        if (field_slot(first) == field_slot(second) &&
            field_lane(row, first) == field_lane(row, second) &&
            field_addr(row, first) == field_addr(row, second))
          found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic row_range(input logic [ROW_W-1:0] row);
    logic found = 1'b0;
    for (int field = 0; field < FIELDS; field++) begin
      if (field_lane(row, field) > 3'd5 || field_addr(row, field) > 5'd23) found = 1'b1;
    end
    return found;
  endfunction

  // words named by a row
  function automatic logic [COVER_WORDS-1:0] row_words(input logic [ROW_W-1:0] row);
    logic [COVER_WORDS-1:0] words = '0;
    for (int field = 0; field < FIELDS; field++) begin
      logic [2:0] lane = field_lane(row, field);
      logic [4:0] addr = field_addr(row, field);
      if (lane < 3'(LANES) && addr < 5'(ADDRS))
        words[SLOT_WORDS*field_slot(field)+:SLOT_WORDS] |=
            SLOT_WORDS'(1) << (ADDRS * int'(lane) + int'(addr));
    end
    return words;
  endfunction

  // read order
  logic busy;
  logic [7:0] next_word;
  logic [2:0] next_read;
  logic reads_done;
  logic grant;
  logic [10:0] expected_addr;

  assign grant = check_rd_valid && check_rd_grant;

  always_comb begin
    logic [1:0] class_index;
    class_index = 2'(next_read - 3'd1);
    if (next_read == 3'd0) expected_addr = {check_shadow_copy, next_word};
    else expected_addr = {class_index, check_active_index[class_index], next_word};
  end

  // reads in flight, the response two cycles after the grant
  logic flight_valid_s1;
  logic [7:0] flight_word_s1;
  logic [2:0] flight_read_s1;
  logic flight_valid_s2;
  logic [7:0] flight_word_s2;
  logic [2:0] flight_read_s2;
  logic shadow_response;
  logic [1:0] response_part;

  assign shadow_response = flight_valid_s2 && (flight_read_s2 == 3'd0);
  assign response_part   = flight_word_s2[1:0];

  // rows and their verdicts
  logic [ROW_W-1:0] row;
  logic row_ready;
  logic [5:0] rows_checked;
  logic pass_done;
  logic ref_conflict;
  logic ref_range;
  logic ref_repeat_in_row;
  logic [COVER_WORDS-1:0] ref_seen;
  logic [COVER_WORDS-1:0] ref_seen_again;
  logic [COVER_WORDS-1:0] ready_words;

  assign ready_words = row_words(row);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy              <= 1'b0;
      next_word         <= '0;
      next_read         <= '0;
      reads_done        <= 1'b0;
      flight_valid_s1   <= 1'b0;
      flight_word_s1    <= '0;
      flight_read_s1    <= '0;
      flight_valid_s2   <= 1'b0;
      flight_word_s2    <= '0;
      flight_read_s2    <= '0;
      row               <= '0;
      row_ready         <= 1'b0;
      rows_checked      <= '0;
      pass_done         <= 1'b0;
      ref_conflict      <= 1'b0;
      ref_range         <= 1'b0;
      ref_repeat_in_row <= 1'b0;
      ref_seen          <= '0;
      ref_seen_again    <= '0;
    end else begin
      flight_valid_s1 <= grant;
      if (grant) begin
        flight_word_s1 <= next_word;
        flight_read_s1 <= next_read;
      end
      flight_valid_s2 <= flight_valid_s1;
      if (flight_valid_s1) begin
        flight_word_s2 <= flight_word_s1;
        flight_read_s2 <= flight_read_s1;
      end
      if (shadow_response) row[64*response_part+:64] <= check_rd_data_s2;
      row_ready <= shadow_response && (response_part == 2'd3);
      pass_done <= flight_valid_s2 && (flight_word_s2 == 8'(SCHED_WORDS - 1)) &&
          (flight_read_s2 == 3'(READS - 1));

      if (check_start) begin
        busy              <= 1'b1;
        next_word         <= '0;
        next_read         <= '0;
        reads_done        <= 1'b0;
        rows_checked      <= '0;
        pass_done         <= 1'b0;
        ref_conflict      <= 1'b0;
        ref_range         <= 1'b0;
        ref_repeat_in_row <= 1'b0;
        ref_seen          <= '0;
        ref_seen_again    <= '0;
      end else begin
        if (grant) begin
          if (next_read == 3'(READS - 1)) begin
            next_read <= '0;
            next_word <= next_word + 8'd1;
            if (next_word == 8'(SCHED_WORDS - 1)) reads_done <= 1'b1;
          end else begin
            next_read <= next_read + 3'd1;
          end
        end
        if (row_ready) begin
          rows_checked <= rows_checked + 6'd1;
          if (row_conflict(row)) ref_conflict <= 1'b1;
          if (row_range(row)) ref_range <= 1'b1;
          if (row_repeat(row)) ref_repeat_in_row <= 1'b1;
          ref_seen       <= ref_seen | ready_words;
          ref_seen_again <= ref_seen_again | (ref_seen & ready_words);
        end
        if (pass_done) busy <= 1'b0;
      end
    end
  end

  // verdicts of the whole schedule
  logic ref_cover_bad;
  logic refused;

  assign ref_cover_bad = !(&ref_seen) || (|ref_seen_again) || ref_repeat_in_row;
  assign refused = check_bank_conflict || check_out_of_range || check_coverage_bad;

  // The host side starts a check only while none runs, and holds the copy
  // numbers until it ends. The shadow copy is never the active copy of its
  // own class.
`ifdef FORMAL
  logic formal_first = 1'b1;
  always_ff @(posedge clk) formal_first <= 1'b0;
  always_comb if (formal_first) assume (!rst_n);

  logic [2:0] held_shadow_copy;
  logic [3:0] held_active_index;
  always_ff @(posedge clk) begin
    held_shadow_copy  <= check_shadow_copy;
    held_active_index <= check_active_index;
  end

  always_comb begin
    if (busy) assume (!check_start);
    assume (check_active_index[check_shadow_copy[2:1]] != check_shadow_copy[0]);
  end
  always_ff @(posedge clk) begin
    if (!formal_first && busy) begin
      assume (check_shadow_copy == held_shadow_copy);
      assume (check_active_index == held_active_index);
    end
  end
`endif

  // read position, 5 word + read, of the reads in flight and the next read
  function automatic int read_position(input logic [7:0] word, input logic [2:0] read);
    return READS * int'(word) + int'(read);
  endfunction

  int issued;
  int received;
  assign issued = read_position(next_word, next_read);
  assign received = issued - int'(flight_valid_s1) - int'(flight_valid_s2);

  // properties, immediate form
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // reads and the end of the pass
      assert (check_rd_valid == (busy && !reads_done));
      if (check_rd_valid) assert (check_rd_addr == expected_addr);
      assert (check_done == pass_done);

      // the result covers every row
      if (check_done) begin
        assert (rows_checked == 6'(ROWS));
        assert (check_out_of_range == ref_range);
        if (!ref_range) assert (check_bank_conflict == ref_conflict);
        if (!ref_range && !ref_conflict) assert (check_coverage_bad == ref_cover_bad);
        if (ref_conflict || ref_cover_bad) assert (refused);
        if (!ref_range && !ref_conflict && !ref_cover_bad) assert (!refused);
      end
    end
  end

  // Supporting invariants for the induction. They tie the reference's state to
  // the registers of the check, so they name its internal signals.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (busy == u_check.busy_q);
      assert (next_word == u_check.issue_word_q);
      assert (next_read == u_check.issue_read_q);
      assert (reads_done == u_check.issue_done_q);
      assert (reads_done ? (next_word == 8'(SCHED_WORDS) && next_read == 3'd0) :
          (next_word < 8'(SCHED_WORDS) && next_read < 3'(READS)));
      assert (flight_valid_s1 == u_check.tag_valid_s1);
      assert (flight_valid_s2 == u_check.tag_valid_s2);
      if (flight_valid_s1) begin
        assert (flight_word_s1 == u_check.tag_word_s1 && flight_read_s1 == u_check.tag_read_s1);
        assert (flight_read_s1 < 3'(READS));
        assert (read_position(flight_word_s1, flight_read_s1) + 1 == issued);
      end
      if (flight_valid_s2) begin
        assert (flight_word_s2 == u_check.tag_word_s2 && flight_read_s2 == u_check.tag_read_s2);
        assert (flight_read_s2 < 3'(READS));
        assert (read_position(flight_word_s2, flight_read_s2) + 1 ==
            (flight_valid_s1 ? read_position(flight_word_s1, flight_read_s1) : issued));
      end
      if (!busy) assert (!flight_valid_s1 && !flight_valid_s2);
      if (pass_done) assert (reads_done && !flight_valid_s1 && !flight_valid_s2);
      assert (row == u_check.row_q);
      assert (row_ready == u_check.row_ready_q);
      if (row_ready) assert (received % (READS * ROW_WORDS) == READS * (ROW_WORDS - 1) + 1);
      assert (int'(rows_checked) + int'(row_ready) == ((received + READS - 1) / READS) / ROW_WORDS);
      assert (pass_done == u_check.done_q);
      assert (ref_conflict == u_check.conflict_q);
      assert (ref_range == u_check.range_q);
      assert (ref_seen == u_check.seen_q);
      assert ((|ref_seen_again) == u_check.repeat_q);
      if (ref_repeat_in_row) assert (ref_conflict);
    end
  end

`ifndef FORMAL
  // properties, concurrent form
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_reads_while_busy :
  assert property (check_rd_valid == (busy && !reads_done));
  a_read_order :
  assert property (check_rd_valid |-> check_rd_addr == expected_addr);
  a_done_after_last_response :
  assert property (flight_valid_s2 && flight_word_s2 == 8'(SCHED_WORDS - 1) &&
      flight_read_s2 == 3'(READS - 1) |=> check_done);
  a_done_only_at_end :
  assert property (check_done |-> pass_done);
  a_every_row_checked :
  assert property (check_done |-> rows_checked == 6'(ROWS));
  a_range :
  assert property (check_done |-> check_out_of_range == ref_range);
  a_conflict :
  assert property (check_done && !ref_range |-> check_bank_conflict == ref_conflict);
  a_coverage :
  assert property (check_done && !ref_range && !ref_conflict |->
      check_coverage_bad == ref_cover_bad);
  a_bad_schedule_refused :
  assert property (check_done && (ref_conflict || ref_cover_bad) |-> refused);
  a_good_schedule_taken :
  assert property (check_done && !ref_range && !ref_conflict && !ref_cover_bad |-> !refused);
  m_start_when_idle :
  assume property (busy |-> !check_start);
  m_copies_held :
  assume property (busy |-> $stable(check_shadow_copy) && $stable(check_active_index));
`endif

endmodule
