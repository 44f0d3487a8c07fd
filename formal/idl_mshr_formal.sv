module idl_mshr_formal
  import idl_pkg::*;
#(
    parameter int unsigned ENTRIES = MSHR_ENTRIES,
    parameter bit LEGAL_PIPE = 1'b0
) (
    input logic clk,

    // pipe side
    input logic                               cmd_valid,
    input mshr_cmd_t                          cmd,
    input logic                               fill_ready,
    input logic                               fill_done_valid,
    input mshr_idx_t                          fill_done_idx,
    input logic                               fill_done_installed,
    input logic                               fill_retry,
    input logic         [(1<<MSHR_IDX_W)-1:0] batch_open,
    input logic                               batch_close,
    input mshr_idx_t                          batch_close_idx,
    input line_status_t [    WBB_ENTRIES-1:0] wbb_status,

    // memory port side
    input logic     [NUM_MEM_PORTS-1:0] mem_ready,
    input logic                         mem_rsp_valid,
    input mem_rsp_t                     mem_rsp,

    // response side
    input logic rsp_ready,
    input logic mark
);

  localparam int unsigned Entries = ENTRIES;
  localparam int unsigned PtrW = $clog2(Entries);
  localparam int unsigned DoneDepth = 1 << PtrW;
  localparam int unsigned CountW = $clog2(DoneDepth + 1);

  localparam logic [2:0] EntFree = 3'd0;
  localparam logic [2:0] EntGather = 3'd1;
  localparam logic [2:0] EntSettle = 3'd2;
  localparam logic [2:0] EntPipe = 3'd5;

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

  idl_mshr #(
      .ENTRIES(Entries)
  ) u_mshr (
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
  if (!LEGAL_PIPE) begin : g_index
    final_index_in_range :
    assert property (@(posedge clk) !rst_n || !u_mshr.final_read ||
        32'(u_mshr.final_idx) < Entries);

    answer_index_in_range :
    assert property (@(posedge clk) !rst_n || !u_mshr.answer_read ||
        32'(u_mshr.answer_head) < Entries);

    present_index_in_range :
    assert property (@(posedge clk) !rst_n || !u_mshr.present_read ||
        32'(u_mshr.present_idx) < Entries);
  end

  // The reset values of the flags are never read, once the pipe reports only fills it took.
  if (LEGAL_PIPE) begin : g_reset
    // legal pipe traffic
    // The pipe reports a fill done only for a fill that it took and has not reported yet. The bound
    // checker asserts the same in simulation (done_expected).
    report_names_taken_fill :
    assume property (@(posedge clk) !rst_n || !fill_done_valid ||
        ((32'(fill_done_idx) < Entries) && (u_mshr.state[fill_done_idx] == EntPipe)));

    // entries whose flags an allocation has written since reset
    logic [Entries-1:0] allocated;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        allocated <= '0;
      end else begin
        allocated <= allocated | (u_mshr.alloc_sel & ~u_mshr.reopen_sel);
      end
    end

    // done queue, seen from outside
    // Past a full queue every slot counts as queued, so the lemmas hold without a bound on the count.
    logic [CountW-1:0] done_count;
    logic [PtrW-1:0] done_head;
    logic [PtrW-1:0] done_tail;
    logic [PtrW-1:0] distance[DoneDepth];
    logic [DoneDepth-1:0] occupied;
    mshr_idx_t [DoneDepth-1:0] slot_idx;
    logic answering;

    assign done_count = u_mshr.u_done_fifo.count;
    assign done_head  = u_mshr.u_done_fifo.head;
    assign done_tail  = u_mshr.u_done_fifo.tail;
    assign answering  = (u_mshr.answer_state != 2'd0);

    always_comb begin
      for (int s = 0; s < DoneDepth; s++) begin
        distance[s] = PtrW'(s) - done_head;
        occupied[s] = (done_count >= CountW'(DoneDepth)) || (CountW'(distance[s]) < done_count);
        slot_idx[s] = u_mshr.u_done_fifo.slots[s][MSHR_IDX_W-1:0];
      end
    end

    // The flags are read only for an entry out of ENT_FREE: fetch_pending while gathering, fill_error
    // when the entry settles, at the capture of its fill and at the take of its answer. Each read
    // below names an entry that an allocation has written, so neither reset value is ever read.
    for (genvar i = 0; i < Entries; i++) begin : g_entry
      free_until_allocated :
      assert property (@(posedge clk) !rst_n || allocated[i] || (u_mshr.state[i] == EntFree));

      fetch_pending_read_allocated :
      assert property (@(posedge clk) !rst_n || (u_mshr.state[i] != EntGather) || allocated[i]);

      fill_error_settle_allocated :
      assert property (@(posedge clk) !rst_n || (u_mshr.state[i] != EntSettle) || allocated[i]);
    end

    fill_error_capture_allocated :
    assert property (@(posedge clk) !rst_n || !u_mshr.present_capture ||
        ((32'(u_mshr.capture_idx) < Entries) && allocated[u_mshr.capture_idx]));

    fill_error_answer_allocated :
    assert property (@(posedge clk) !rst_n || !u_mshr.answer_take ||
        ((32'(u_mshr.answer_head) < Entries) && allocated[u_mshr.answer_head]));

    // lemmas: the queue's pointers agree with its count, and every queued entry and the entry being
    // answered were allocated, which a reopen needs
    done_pointers :
    assert property (@(posedge clk) !rst_n || (done_tail == PtrW'(done_head + done_count)));

    answering_allocated :
    assert property (@(posedge clk) !rst_n || !answering ||
        ((32'(u_mshr.answer_idx) < Entries) && allocated[u_mshr.answer_idx]));

    for (genvar s = 0; s < DoneDepth; s++) begin : g_slot
      queued_allocated :
      assert property (@(posedge clk) !rst_n || !occupied[s] ||
          ((32'(slot_idx[s]) < Entries) && allocated[slot_idx[s]]));
    end
  end

endmodule
