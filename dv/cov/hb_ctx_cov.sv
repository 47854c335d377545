// Context manager cover points at the ports of hb_ctx
module hb_ctx_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        disp_valid,
    input logic        disp_ready,
    input logic [ 3:0] disp_stream,
    input logic [ 1:0] disp_engine,
    input logic        disp_resume,
    input logic [15:0] cfg_soft,
    input logic        code_rsp_valid,
    input logic        code_rsp_tag_err,
    input logic [ 3:0] eng_wr_valid,
    input logic [ 3:0] eng_cx_wr_valid,
    input logic [ 3:0] ctx_rd_valid,
    input logic [ 3:0] eng_cx_rd_valid,
    input logic        ctxc_valid,
    input logic        trunc_valid,
    input logic        trunc_ready,
    input logic        trunc_saved
);

  localparam int Engines = 4;

  typedef enum int {
    LoadOnly,
    RestoreOnly,
    SaveOnly,
    CommitOnly,
    LoadSave,
    RestoreSave,
    LoadCommit,
    RestoreCommit,
    SaveCommit,
    LoadSaveCommit,
    RestoreSaveCommit,
    LoadRestore
  } overlap_e;

  typedef enum int {
    TruncWaiting,
    TruncSaved
  } trunc_kind_e;

  // engines being written for a restore rather than a new window
  logic [Engines-1:0] restoring;

  logic load_busy;
  logic restore_busy;
  logic save_busy;
  logic commit_busy;
  overlap_e overlap;
  trunc_kind_e trunc_kind;
  logic trunc_during_save;
  logic soft_resume;
  logic code_tag_err;

  covergroup cg_ctx_overlap;
    cp_overlap: coverpoint overlap {
      bins load_only = {LoadOnly};
      bins restore_only = {RestoreOnly};
      bins save_only = {SaveOnly};
      bins commit_only = {CommitOnly};
      bins load_and_save = {LoadSave};
      bins restore_and_save = {RestoreSave};
      bins load_and_commit = {LoadCommit};
      bins restore_and_commit = {RestoreCommit};
      bins save_and_commit = {SaveCommit};
      bins load_save_and_commit = {LoadSaveCommit};
      bins restore_save_and_commit = {RestoreSaveCommit};
      bins load_and_restore = {LoadRestore};
    }
  endgroup

  covergroup cg_ctx_trunc;
    cp_kind: coverpoint trunc_kind {
      bins never_dispatched = {TruncWaiting};
      bins preempted = {TruncSaved};
    }
    cp_save: coverpoint trunc_during_save {
      bins alone = {1'b0};
      bins during_save = {1'b1};
    }
    x_kind_save: cross cp_kind, cp_save;
  endgroup

  covergroup cg_ctx_soft;
    cp_window: coverpoint soft_resume {
      bins soft_load = {1'b0};
      bins soft_restore = {1'b1};
    }
  endgroup

  covergroup cg_ctx_code;
    cp_response: coverpoint code_tag_err {
      bins good = {1'b0};
      bins tag_error = {1'b1};
    }
  endgroup

  cg_ctx_overlap cov_overlap = new();
  cg_ctx_trunc cov_trunc = new();
  cg_ctx_soft cov_soft = new();
  cg_ctx_code cov_code = new();

  always @(posedge clk) begin
    if (!rst_n) begin
      restoring <= {Engines{1'b0}};
    end else begin
      load_busy = |(eng_wr_valid & ~restoring);
      restore_busy = |((eng_wr_valid | eng_cx_wr_valid) & restoring);
      save_busy = |(ctx_rd_valid | eng_cx_rd_valid);
      commit_busy = ctxc_valid;
      if (load_busy || restore_busy || save_busy || commit_busy) begin
        case ({
          load_busy, restore_busy, save_busy, commit_busy
        })
          4'b1000: overlap = LoadOnly;
          4'b0100: overlap = RestoreOnly;
          4'b0010: overlap = SaveOnly;
          4'b0001: overlap = CommitOnly;
          4'b1010: overlap = LoadSave;
          4'b0110: overlap = RestoreSave;
          4'b1001: overlap = LoadCommit;
          4'b0101: overlap = RestoreCommit;
          4'b0011: overlap = SaveCommit;
          4'b1011: overlap = LoadSaveCommit;
          4'b0111: overlap = RestoreSaveCommit;
          default: overlap = LoadRestore;
        endcase
        cov_overlap.sample();
      end

      // commits without an engine
      if (trunc_valid && trunc_ready) begin
        trunc_kind = trunc_saved ? TruncSaved : TruncWaiting;
        trunc_during_save = save_busy;
        cov_trunc.sample();
      end

      // soft windows dispatched, and their code ring reads
      if (disp_valid && disp_ready && cfg_soft[disp_stream]) begin
        soft_resume = disp_resume;
        cov_soft.sample();
      end
      if (code_rsp_valid) begin
        code_tag_err = code_rsp_tag_err;
        cov_code.sample();
      end

      if (disp_valid && disp_ready) restoring[disp_engine] <= disp_resume;
    end
  end

endmodule

bind hb_ctx hb_ctx_cov u_ctx_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .disp_valid      (disp_valid),
    .disp_ready      (disp_ready),
    .disp_stream     (disp_stream),
    .disp_engine     (disp_engine),
    .disp_resume     (disp_resume),
    .cfg_soft        (cfg_soft),
    .code_rsp_valid  (code_rsp_valid),
    .code_rsp_tag_err(code_rsp_tag_err),
    .eng_wr_valid    (eng_wr_valid),
    .eng_cx_wr_valid (eng_cx_wr_valid),
    .ctx_rd_valid    (ctx_rd_valid),
    .eng_cx_rd_valid (eng_cx_rd_valid),
    .ctxc_valid      (ctxc_valid),
    .trunc_valid     (trunc_valid),
    .trunc_ready     (trunc_ready),
    .trunc_saved     (trunc_saved)
);
