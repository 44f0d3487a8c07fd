module idl_mshr_index_formal
  import idl_pkg::*;
(
    input logic clk,

    // pipe side
    input logic                         cmd_valid,
    input mshr_cmd_t                    cmd,
    input logic                         fill_ready,
    input logic                         fill_done_valid,
    input mshr_idx_t                    fill_done_idx,
    input logic                         fill_done_installed,
    input logic                         fill_retry,
    input logic [(1<<MSHR_IDX_W)-1:0]   batch_open,
    input logic                         batch_close,
    input mshr_idx_t                    batch_close_idx,
    input line_status_t [WBB_ENTRIES-1:0] wbb_status,

    // memory port side
    input logic [NUM_MEM_PORTS-1:0] mem_ready,
    input logic                     mem_rsp_valid,
    input mem_rsp_t                 mem_rsp,

    // response side
    input logic rsp_ready,
    input logic mark
);

  // reset in the first cycle only
  logic rst_n;
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  assign rst_n = !first;

  idl_mshr_cmd_if cmd_if ();
  idl_fill_if fill_if ();
  idl_mem_req_if mem_req_if[NUM_MEM_PORTS] ();
  idl_mem_rsp_if mem_rsp_if ();
  idl_slice_rsp_if rsp_if ();

  assign cmd_if.valid = cmd_valid;
  assign cmd_if.cmd = cmd;
  assign fill_if.ready = fill_ready;
  assign fill_if.done_valid = fill_done_valid;
  assign fill_if.done_idx = fill_done_idx;
  assign fill_if.done_installed = fill_done_installed;
  assign mem_rsp_if.valid = mem_rsp_valid;
  assign mem_rsp_if.rsp = mem_rsp;
  assign rsp_if.ready = rsp_ready;

  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_mem
    assign mem_req_if[p].ready = mem_ready[p];
  end

  logic fill_install;
  logic [RETIRE_COUNT_W-1:0] fill_writes;
  logic [(1<<MSHR_IDX_W)-1:0] batch_ready;
  logic [(1<<MSHR_IDX_W)-1:0] batch_drop;
  logic retire_valid;
  bucket_t retire_bucket;
  logic marked_clear;
  logic empty;

  idl_mshr u_mshr (
      .clk            (clk),
      .rst_n          (rst_n),
      .powered        (1'b1),
      .cmd_if         (cmd_if),
      .fill_if        (fill_if),
      .fill_install   (fill_install),
      .fill_writes    (fill_writes),
      .fill_retry     (fill_retry),
      .batch_open     (batch_open),
      .batch_ready    (batch_ready),
      .batch_drop     (batch_drop),
      .batch_close    (batch_close),
      .batch_close_idx(batch_close_idx),
      .wbb_status     (wbb_status),
      .mem_req_if     (mem_req_if),
      .mem_rsp_if     (mem_rsp_if),
      .rsp_if         (rsp_if),
      .retire_valid   (retire_valid),
      .retire_bucket  (retire_bucket),
      .mark           (mark),
      .marked_clear   (marked_clear),
      .empty          (empty)
  );

  // The storage read port loads the fill buffer's flags only under final_read. Every input of the
  // unit is free here, the pipe's reports included, so the index is in range whatever the pipe does.
  final_index_in_range :
  assert property (@(posedge clk) !rst_n || !u_mshr.final_read ||
      32'(u_mshr.final_idx) < MSHR_ENTRIES);

  answer_index_in_range :
  assert property (@(posedge clk) !rst_n || !u_mshr.answer_read ||
      32'(u_mshr.answer_head) < MSHR_ENTRIES);

  present_index_in_range :
  assert property (@(posedge clk) !rst_n || !u_mshr.present_read ||
      32'(u_mshr.present_idx) < MSHR_ENTRIES);

endmodule
