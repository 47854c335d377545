// Random schedules for the hb_ctab_check harness
module hb_ctab_check_fv_tb;
  localparam int ROWS = 36;
  localparam int SLOTS = 6;
  localparam int LANES = 6;
  localparam int ADDRS = 24;
  localparam int MEMBERS = 4;
  localparam int COPY_WORDS = 256;

  typedef enum int {
    GOOD,
    CONFLICT,
    RANGE,
    REPEAT,
    KINDS
  } kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic check_start;
  logic [2:0] shadow_copy;
  logic [3:0] active_index;
  logic grant;
  logic [63:0] rd_data_s2;
  logic [63:0] table_mem[8*COPY_WORDS];
  logic [10:0] rd_addr_s1;
  int cycles;
  int seed;
  int passes[KINDS];

  always #5 clk = ~clk;

  hb_ctab_check_fv u_fv (
      .clk               (clk),
      .rst_n             (rst_n),
      .check_start       (check_start),
      .check_shadow_copy (shadow_copy),
      .check_active_index(active_index),
      .check_rd_grant    (grant),
      .check_rd_data_s2  (rd_data_s2)
  );

  // table SRAM and its output register
  always @(posedge clk) begin
    if (u_fv.check_rd_valid && grant) rd_addr_s1 <= u_fv.check_rd_addr;
    rd_data_s2 <= table_mem[rd_addr_s1];
  end

  logic [255:0] rows[ROWS];

  function automatic int field_of(input int slot, input int member);
    return (slot < 3) ? 3 * member + slot : 3 * (member + 4) + slot - 3;
  endfunction

  task automatic set_field(input int row, input int field, input int lane, input int addr);
    rows[row][9*field+:9] = {1'($urandom), 3'(lane), 5'(addr)};
  endtask

  // Cycle b of slot s takes four of the six lanes, a rotation that gives
  // every lane 24 cycles, and each lane's words follow a random order.
  task automatic build_good_schedule();
    int lane_of[LANES];
    int order[LANES][ADDRS];
    int next[LANES];
    for (int row = 0; row < ROWS; row++) rows[row] = {16'd0, 24'($urandom), 216'd0};
    for (int slot = 0; slot < SLOTS; slot++) begin
      int shift = $urandom_range(LANES - 1);
      for (int lane = 0; lane < LANES; lane++) lane_of[lane] = lane;
      lane_of.shuffle();
      for (int lane = 0; lane < LANES; lane++) begin
        for (int addr = 0; addr < ADDRS; addr++) order[lane][addr] = addr;
        order[lane].shuffle();
        next[lane] = 0;
      end
      for (int row = 0; row < ROWS; row++) begin
        int turn = $urandom_range(MEMBERS - 1);
        for (int member = 0; member < MEMBERS; member++) begin
          int lane = lane_of[(row + (member + turn) % MEMBERS + shift) % LANES];
          set_field(row, field_of(slot, member), lane, order[lane][next[lane]]);
          next[lane]++;
        end
      end
    end
  endtask

  task automatic plant(input kind_e kind);
    int slot = $urandom_range(SLOTS - 1);
    int row = $urandom_range(ROWS - 1);
    int member = $urandom_range(MEMBERS - 1);
    int other = (member + 1 + $urandom_range(MEMBERS - 2)) % MEMBERS;
    int field = field_of(slot, member);
    case (kind)
      CONFLICT: rows[row][9*field_of(slot, other)+5+:3] = rows[row][9*field+5+:3];
      RANGE: begin
        if ($urandom_range(1) == 1) rows[row][9*field+5+:3] = 3'(6 + $urandom_range(1));
        else rows[row][9*field+:5] = 5'(24 + $urandom_range(7));
      end
      REPEAT: begin
        int later = (row + 1 + $urandom_range(ROWS - 2)) % ROWS;
        rows[later][9*field_of(slot, other)+:8] = rows[row][9*field+:8];
      end
      default: ;
    endcase
  endtask

  initial begin
    kind_e kind;
    int shadow_class;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    void'($urandom(seed));
    passes = '{0, 0, 0, 0};
    check_start = 1'b0;
    grant = 1'b0;
    shadow_copy = '0;
    active_index = '0;
    for (int word = 0; word < 8 * COPY_WORDS; word++) table_mem[word] = {$urandom, $urandom};
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while ($time / 10 < 64'(cycles)) begin
      // a new shadow copy in a random copy slot
      kind = kind_e'($urandom_range(KINDS - 1));
      build_good_schedule();
      plant(kind);
      shadow_class = $urandom_range(3);
      shadow_copy = {2'(shadow_class), 1'($urandom)};
      active_index = 4'($urandom);
      active_index[shadow_class] = !shadow_copy[0];
      for (int word = 0; word < 4 * ROWS; word++)
        table_mem[COPY_WORDS*shadow_copy+word] = rows[word/4][64*(word%4)+:64];
      check_start = 1'b1;
      @(negedge clk);
      check_start = 1'b0;
      while (!u_fv.check_done) begin
        grant = ($urandom_range(3) != 0);
        @(negedge clk);
      end

      // the verdict by construction
      case (kind)
        GOOD:
        if (u_fv.refused) $fatal(1, "a good schedule was refused");
        CONFLICT:
        if (!u_fv.check_bank_conflict) $fatal(1, "a bank conflict was not flagged");
        RANGE:
        if (!u_fv.check_out_of_range) $fatal(1, "a field out of range was not flagged");
        default:
        if (!u_fv.refused) $fatal(1, "a word covered twice was not refused");
      endcase
      passes[kind]++;
      repeat (1 + $urandom_range(3)) @(negedge clk);
    end
    $display("hb_ctab_check_fv_tb: %0d passes, %0d good, %0d conflict, %0d range, %0d repeat",
             passes.sum(), passes[GOOD], passes[CONFLICT], passes[RANGE], passes[REPEAT]);
    if (passes[GOOD] == 0 || passes[CONFLICT] == 0 || passes[RANGE] == 0 || passes[REPEAT] == 0)
      $fatal(1, "a kind of schedule was never checked");
    $finish;
  end

endmodule
