module idl_mshr
  import idl_pkg::*;
#(
    parameter int unsigned ENTRIES = MSHR_ENTRIES,
    parameter int unsigned SETTLE_CYCLES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic powered,

    idl_mshr_cmd_if.mshr cmd_if,
    idl_fill_if.mshr     fill_if,

    // fill side channels: install flag and write targets of the presented fill, and a
    // fill that the pipe sent back (named by done_idx) to be presented again
    output logic                      fill_install,
    output logic [RETIRE_COUNT_W-1:0] fill_writes,
    input  logic                      fill_retry,

    // An entry whose fill left the line out reopens for the requests that waited in the
    // replay table, and takes them as further targets. A refused one closes the round.
    // slots past the file's own entries are never named
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [(1<<MSHR_IDX_W)-1:0] batch_open,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [(1<<MSHR_IDX_W)-1:0] batch_ready,
    output logic [(1<<MSHR_IDX_W)-1:0] batch_drop,
    input  logic                       batch_close,
    input  mshr_idx_t                  batch_close_idx,

    input line_status_t [WBB_ENTRIES-1:0] wbb_status,

    idl_mem_req_if.src mem_req_if[NUM_MEM_PORTS],
    idl_mem_rsp_if.dst mem_rsp_if,

           idl_slice_rsp_if.src rsp_if,
    output logic                retire_valid,
    output bucket_t             retire_bucket,

    // entries live at a mark, and whether any of them is still live
    input  logic mark,
    output logic marked_clear,
    output logic empty
);

  localparam int unsigned CountW = $clog2(MSHR_TARGETS + 1);
  localparam int unsigned TargetW = $clog2(MSHR_TARGETS);
  localparam int unsigned SettleW = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned RamAddrW = $clog2(ENTRIES);
  localparam int unsigned OverlayW = LINE_W + LINE_BYTES;
  localparam int unsigned ArbIdxW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned DoneDepth = 1 << RamAddrW;
  localparam int unsigned BatchSlots = 1 << MSHR_IDX_W;

  typedef enum logic [2:0] {
    ENT_FREE    = 3'd0,
    ENT_GATHER  = 3'd1,
    ENT_SETTLE  = 3'd2,
    ENT_READY   = 3'd3,
    ENT_PRESENT = 3'd4,
    ENT_PIPE    = 3'd5,
    ENT_ANSWER  = 3'd6,
    ENT_COMPUTE = 3'd7
  } entry_state_e;

  typedef enum logic [1:0] {
    ANS_IDLE = 2'd0,
    ANS_DATA = 2'd1,
    ANS_WALK = 2'd2
  } answer_state_e;

  typedef struct packed {
    logic      is_write;
    logic      is_atomic;
    port_idx_t port;
    rdb_slot_t slot;
    wr_txn_t   txn;
  } target_t;

  typedef struct packed {
    line_mask_t mask;
    line_data_t data;
  } overlay_t;

  localparam int unsigned HalfW = LINE_W / 2;
  localparam int unsigned HalfBytes = LINE_BYTES / 2;

  // an atomic's container always lies in one half of the line
  typedef struct packed {
    atomic_desc_t desc;
    logic [HalfW-1:0] data;
  } operand_t;

  typedef struct packed {
    logic [HalfBytes-1:0] mask;
    logic [HalfW-1:0] data;
  } result_t;

  // entry state
  entry_state_e [ENTRIES-1:0] state;
  line_addr_t [ENTRIES-1:0] entry_line;
  mem_port_idx_t entry_port[ENTRIES];
  part_t entry_part[ENTRIES];
  bucket_t entry_bucket[ENTRIES];
  logic entry_install[ENTRIES];
  target_t [MSHR_TARGETS-1:0] targets[ENTRIES];
  logic [ENTRIES-1:0][CountW-1:0] target_count;
  logic [ENTRIES-1:0] has_read;
  logic [ENTRIES-1:0] fetch_pending;
  logic [ENTRIES-1:0] fetch_issued;
  logic [ENTRIES-1:0] arrived;
  logic [ENTRIES-1:0] fill_error;
  logic [ENTRIES-1:0] mask_full;
  logic [SettleW-1:0] settle[ENTRIES];
  logic [ENTRIES-1:0] entry_dirty;
  logic [ENTRIES-1:0] marked;
  logic [ENTRIES-1:0] has_atomic;
  logic [ENTRIES-1:0] atomic_high;
  logic [ENTRIES-1:0] compute_busy;
  logic [ENTRIES-1:0] applied;
  logic [ENTRIES-1:0] reopened;
  logic [ENTRIES-1:0] round_written;
  logic [ENTRIES-1:0] last_installed;
  logic [ENTRIES-1:0] reopen_ok;

  logic [ENTRIES-1:0] free_vec;
  logic [ENTRIES-1:0] alloc_sel;
  logic [ENTRIES-1:0] merge_sel;
  logic [ENTRIES-1:0] full_sel;
  logic [ENTRIES-1:0] fetch_pick;
  logic [ENTRIES-1:0] fetch_bounce;
  logic [ENTRIES-1:0] memory_sel;
  logic [ENTRIES-1:0] present_pick;
  logic [ENTRIES-1:0] accept_sel;
  logic [ENTRIES-1:0] done_sel;
  logic [ENTRIES-1:0] retry_sel;
  logic [ENTRIES-1:0] release_sel;
  logic [ENTRIES-1:0] answer_release;
  logic [ENTRIES-1:0] empty_release;
  logic [ENTRIES-1:0] reopen_sel;
  logic [ENTRIES-1:0] close_sel;
  logic [ENTRIES-1:0] compute_pick;
  logic [ENTRIES-1:0] result_sel;

  // command decode
  logic cmd_is_write;
  logic cmd_is_atomic;
  mshr_idx_t cmd_idx;
  mshr_idx_t alloc_idx;
  logic [MSHR_IDX_W:0] free_count;

  assign cmd_is_write = (cmd_if.cmd.req.op == LREQ_WRITE);
  assign cmd_is_atomic = (cmd_if.cmd.req.op == LREQ_ATOMIC);
  assign cmd_idx = cmd_if.cmd.alloc ? alloc_idx : cmd_if.cmd.idx;

  always_comb begin
    alloc_idx = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (free_vec[i]) begin
        alloc_idx = MSHR_IDX_W'(i);
      end
    end
  end

  // an answer and empty rounds can free entries in one cycle
  // The count of freed entries is registered before it reaches the free count, so an entry
  // counts as free from the cycle after its state returns to free. The answer frees one
  // entry at most and never one that an empty round frees.
  logic [MSHR_IDX_W:0] release_count;
  logic [MSHR_IDX_W:0] released;

  always_comb begin
    release_count = (MSHR_IDX_W + 1)'(answer_release != '0);
    for (int i = 0; i < ENTRIES; i++) begin
      release_count += (MSHR_IDX_W + 1)'(empty_release[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released <= '0;
      free_count <= (MSHR_IDX_W + 1)'(ENTRIES);
    end else begin
      released <= release_count;
      free_count <= free_count - (MSHR_IDX_W + 1)'(cmd_if.valid && cmd_if.cmd.alloc) + released;
    end
  end

  assign cmd_if.alloc_idx  = alloc_idx;
  assign cmd_if.free_count = free_count;
  assign empty = (free_count == (MSHR_IDX_W + 1)'(ENTRIES));
  assign marked_clear = (marked == '0);

  // overlay merge, read-modify-write of the written bytes
  // Written bytes and memory data sit in two rams, so a memory response is
  // written in its own cycle and never waits behind a merge.
  logic rmw_read;
  logic m2_valid;
  logic m2_alloc;
  mshr_idx_t m2_idx;
  line_mask_t m2_mask;
  line_data_t m2_data;
  logic last_write_valid;
  mshr_idx_t last_write_idx;
  overlay_t last_write;
  overlay_t overlay_rdata;
  overlay_t overlay_base;
  overlay_t overlay_next;
  logic fold_write;
  overlay_t fold_row;
  mshr_idx_t answer_idx;

  assign rmw_read = cmd_if.valid && !cmd_if.cmd.alloc && cmd_is_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m2_valid <= 1'b0;
      last_write_valid <= 1'b0;
    end else begin
      m2_valid <= cmd_if.valid && (cmd_if.cmd.alloc || cmd_is_write);
      last_write_valid <= m2_valid;
    end
  end

  always_ff @(posedge clk) begin
    m2_alloc <= cmd_if.cmd.alloc;
    m2_idx <= cmd_idx;
    m2_mask <= cmd_is_write ? cmd_if.cmd.req.mask : '0;
    m2_data <= cmd_if.cmd.req.data;
    last_write_idx <= m2_idx;
    last_write <= overlay_next;
  end

  // the overlay ram returns the old word when read in the cycle of a write, so
  // a merge right behind a merge to the same entry takes the forwarded row
  always_comb begin
    if (m2_alloc) begin
      overlay_base = '0;
    end else if (last_write_valid && last_write_idx == m2_idx) begin
      overlay_base = last_write;
    end else begin
      overlay_base = overlay_rdata;
    end
    overlay_next.mask = overlay_base.mask | m2_mask;
    for (int b = 0; b < LINE_BYTES; b++) begin
      overlay_next.data[b*8+:8] = m2_mask[b] ? m2_data[b*8+:8] : overlay_base.data[b*8+:8];
    end
  end

  // storage read port: merges first, then answers, then fills
  logic final_slot;
  logic answer_read;
  logic present_read;
  logic compute_read;
  logic final_read;
  mshr_idx_t final_idx;
  mshr_idx_t answer_head;
  mshr_idx_t present_idx;
  mshr_idx_t compute_idx;
  line_data_t memory_rdata;
  line_data_t line_rdata;
  line_data_t new_rdata;
  logic applied_q;
  logic high_q;
  result_t result_rdata;

  assign final_slot = !rmw_read;
  assign final_read = answer_read || present_read || compute_read;
  always_comb begin
    if (answer_read) begin
      final_idx = answer_head;
    end else if (present_read) begin
      final_idx = present_idx;
    end else begin
      final_idx = compute_idx;
    end
  end

  idl_ram_1r1w #(
      .WIDTH(OverlayW),
      .DEPTH(ENTRIES)
  ) u_overlay_ram (
      .clk    (clk),
      .powered(powered),
      .ren    (rmw_read || final_read),
      .raddr  (RamAddrW'(rmw_read ? cmd_if.cmd.idx : final_idx)),
      .rdata  (overlay_rdata),
      .wen    (m2_valid || fold_write),
      .waddr  (RamAddrW'(fold_write ? answer_idx : m2_idx)),
      .wdata  (fold_write ? fold_row : overlay_next)
  );

  idl_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(ENTRIES)
  ) u_memory_ram (
      .clk    (clk),
      .powered(powered),
      .ren    (final_read),
      .raddr  (RamAddrW'(final_idx)),
      .rdata  (memory_rdata),
      .wen    (mem_rsp_if.valid),
      .waddr  (RamAddrW'(mem_rsp_if.rsp.mshr)),
      .wdata  (mem_rsp_if.rsp.data)
  );

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      line_rdata[b*8+:8] = overlay_rdata.mask[b] ? overlay_rdata.data[b*8+:8] : memory_rdata[b*8+:8];
    end
  end

  // atomics in the fill buffer
  // The atomic runs once its line is complete, before the fill is presented, so an install
  // writes the changed line and every later target reads it. The buffer keeps the line as it was
  // for the atomic's own answer, and the result ram holds the changed half.
  operand_t operand_wdata;
  operand_t operand_rdata;
  logic compute_any;
  logic [ATOMIC_LATENCY:0] compute_valid;
  mshr_idx_t compute_stage_idx[ATOMIC_LATENCY+1];
  line_data_t atomic_line;
  line_mask_t atomic_mask;
  result_t result_wdata;
  mshr_idx_t result_idx;
  // the unit's copy of the old line is not needed, the buffer still holds it
  /* verilator lint_off UNUSEDSIGNAL */
  line_data_t atomic_old_line;
  logic atomic_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign operand_wdata.desc = cmd_if.cmd.req.atomic;
  assign operand_wdata.data = cmd_if.cmd.req.atomic.offset[OFFSET_W-1] ?
      cmd_if.cmd.req.data[LINE_W-1:HalfW] : cmd_if.cmd.req.data[HalfW-1:0];

  idl_ram_1r1w #(
      .WIDTH($bits(operand_t)),
      .DEPTH(ENTRIES)
  ) u_operand_ram (
      .clk    (clk),
      .powered(powered),
      .ren    (compute_read),
      .raddr  (RamAddrW'(compute_idx)),
      .rdata  (operand_rdata),
      .wen    (cmd_if.valid && cmd_is_atomic),
      .waddr  (RamAddrW'(cmd_idx)),
      .wdata  (operand_wdata)
  );

  always_comb begin
    compute_idx = '0;
    compute_any = 1'b0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if ((state[i] == ENT_COMPUTE) && !compute_busy[i]) begin
        compute_idx = MSHR_IDX_W'(i);
        compute_any = 1'b1;
      end
    end
  end

  assign compute_read = compute_any && final_slot && !answer_read && !present_read;

  always_comb begin
    compute_pick = '0;
    compute_pick[compute_idx] = compute_read;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compute_valid <= '0;
    end else begin
      compute_valid <= {compute_valid[ATOMIC_LATENCY-1:0], compute_read};
    end
  end

  always_ff @(posedge clk) begin
    compute_stage_idx[0] <= compute_idx;
    for (int stage = 1; stage <= ATOMIC_LATENCY; stage++) begin
      compute_stage_idx[stage] <= compute_stage_idx[stage-1];
    end
  end

  idl_atomic u_atomic (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (compute_valid[0]),
      .in_line     (line_rdata),
      .in_desc     (operand_rdata.desc),
      .in_data     ({operand_rdata.data, operand_rdata.data}),
      .out_valid   (atomic_out_valid),
      .out_line    (atomic_line),
      .out_mask    (atomic_mask),
      .out_old_line(atomic_old_line)
  );

  logic result_high;

  assign result_idx = compute_stage_idx[ATOMIC_LATENCY];
  assign result_high = (32'(result_idx) < ENTRIES) ? atomic_high[result_idx] : 1'b0;
  assign result_wdata.mask = result_high ? atomic_mask[LINE_BYTES-1:HalfBytes]
                                         : atomic_mask[HalfBytes-1:0];
  assign result_wdata.data = result_high ? atomic_line[LINE_W-1:HalfW] : atomic_line[HalfW-1:0];

  always_comb begin
    result_sel = '0;
    result_sel[result_idx] = compute_valid[ATOMIC_LATENCY];
  end

  idl_ram_1r1w #(
      .WIDTH($bits(result_t)),
      .DEPTH(ENTRIES)
  ) u_result_ram (
      .clk    (clk),
      .powered(powered),
      .ren    (final_read),
      .raddr  (RamAddrW'(final_idx)),
      .rdata  (result_rdata),
      .wen    (compute_valid[ATOMIC_LATENCY]),
      .waddr  (RamAddrW'(result_idx)),
      .wdata  (result_wdata)
  );

  always_ff @(posedge clk) begin
    if (final_read) begin
      applied_q <= (32'(final_idx) < ENTRIES) ? applied[final_idx] : 1'b0;
      high_q <= (32'(final_idx) < ENTRIES) ? atomic_high[final_idx] : 1'b0;
    end
  end

  always_comb begin
    new_rdata = line_rdata;
    for (int b = 0; b < HalfBytes; b++) begin
      if (applied_q && result_rdata.mask[b]) begin
        new_rdata[(b+(high_q ? HalfBytes : 0))*8+:8] = result_rdata.data[b*8+:8];
      end
    end
  end

  // fetch issue: pick, then check the write-back buffer
  logic [ENTRIES-1:0] fetch_request;
  logic [ENTRIES-1:0] fetch_grant;
  logic [ArbIdxW-1:0] fetch_grant_idx;
  logic fetch_grant_valid;
  logic [NUM_MEM_PORTS-1:0] port_busy;
  logic check_valid;
  mshr_idx_t check_idx;
  line_addr_t check_line;
  mem_port_idx_t check_port;
  logic check_match;
  logic [NUM_MEM_PORTS-1:0] out_valid;
  logic [NUM_MEM_PORTS-1:0] out_ready;
  mshr_idx_t out_idx[NUM_MEM_PORTS];
  line_addr_t out_line[NUM_MEM_PORTS];
  mem_req_t [NUM_MEM_PORTS-1:0] out_req;

  always_comb begin
    for (int p = 0; p < NUM_MEM_PORTS; p++) begin
      port_busy[p] = out_valid[p] || (check_valid && check_port == mem_port_idx_t'(p));
    end
    for (int i = 0; i < ENTRIES; i++) begin
      fetch_request[i] = (state[i] == ENT_GATHER) && fetch_pending[i] && !mask_full[i] &&
          !port_busy[entry_port[i]];
    end
  end

  idl_rr_arb #(
      .N(ENTRIES)
  ) u_fetch_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fetch_request),
      .advance    (1'b1),
      .grant      (fetch_grant),
      .grant_idx  (fetch_grant_idx),
      .grant_valid(fetch_grant_valid)
  );

  assign fetch_pick = fetch_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= fetch_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    check_idx  <= mshr_idx_t'(fetch_grant_idx);
    check_line <= (32'(fetch_grant_idx) < ENTRIES) ? entry_line[fetch_grant_idx] : '0;
    check_port <= (32'(fetch_grant_idx) < ENTRIES) ? entry_port[fetch_grant_idx] : '0;
  end

  always_comb begin
    check_match = 1'b0;
    for (int k = 0; k < WBB_ENTRIES; k++) begin
      check_match |= wbb_status[k].valid && (wbb_status[k].line == check_line);
    end
    fetch_bounce = '0;
    fetch_bounce[check_idx] = check_valid && check_match;
  end

  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_port
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid[p] <= 1'b0;
      end else if (check_valid && !check_match && check_port == mem_port_idx_t'(p)) begin
        out_valid[p] <= 1'b1;
      end else if (out_ready[p]) begin
        out_valid[p] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (check_valid && check_port == mem_port_idx_t'(p) && !out_valid[p]) begin
        out_idx[p]  <= check_idx;
        out_line[p] <= check_line;
      end
    end

    assign out_ready[p] = mem_req_if[p].ready;
    assign mem_req_if[p].valid = out_valid[p];
    assign mem_req_if[p].req = out_req[p];
    always_comb begin
      out_req[p] = '0;
      out_req[p].op = MREQ_READ;
      out_req[p].line = out_line[p];
      out_req[p].mshr = out_idx[p];
    end
  end

  // fill presentation
  logic [ENTRIES-1:0] present_request;
  logic [ArbIdxW-1:0] present_grant_idx;
  logic present_grant_valid;
  logic [ENTRIES-1:0] present_grant;
  logic present_capture;
  mshr_idx_t capture_idx;
  logic fill_valid;
  fill_t fill_reg;
  logic fill_install_reg;
  logic [RETIRE_COUNT_W-1:0] capture_writes;
  logic [RETIRE_COUNT_W-1:0] fill_writes_reg;
  logic capture_dirty;

  // a reopened round writes the line through again only if it took a write
  logic capture_written;

  assign capture_written = (32'(capture_idx) < ENTRIES) ? round_written[capture_idx] : 1'b0;
  assign capture_dirty = capture_written &&
      ((|overlay_rdata.mask) || (applied_q && (|result_rdata.mask)));

  always_comb begin
    capture_writes = '0;
    if (32'(capture_idx) < ENTRIES) begin
      for (int k = 0; k < MSHR_TARGETS; k++) begin
        if ((CountW'(k) < target_count[capture_idx]) &&
            (targets[capture_idx][k].is_write || targets[capture_idx][k].is_atomic)) begin
          capture_writes += RETIRE_COUNT_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      present_request[i] = (state[i] == ENT_READY);
    end
  end

  assign present_idx = mshr_idx_t'(present_grant_idx);
  assign present_read = present_grant_valid && final_slot && !answer_read && !present_capture &&
      (!fill_valid || fill_if.ready);

  idl_rr_arb #(
      .N(ENTRIES)
  ) u_present_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (present_request),
      .advance    (present_read),
      .grant      (present_grant),
      .grant_idx  (present_grant_idx),
      .grant_valid(present_grant_valid)
  );

  assign present_pick = present_read ? present_grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      present_capture <= 1'b0;
      fill_valid <= 1'b0;
    end else begin
      present_capture <= present_read;
      if (present_capture) begin
        fill_valid <= 1'b1;
      end else if (fill_if.ready) begin
        fill_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (present_read) begin
      capture_idx <= present_idx;
    end
    if (present_capture) begin
      fill_reg.idx <= capture_idx;
      fill_reg.dirty <= capture_dirty;
      fill_reg.mask <= overlay_rdata.mask;
      fill_reg.data <= new_rdata;
      fill_writes_reg <= capture_writes;
      if (32'(capture_idx) < ENTRIES) begin
        fill_reg.line <= entry_line[capture_idx];
        fill_reg.part <= entry_part[capture_idx];
        fill_reg.bucket <= entry_bucket[capture_idx];
        fill_reg.error <= fill_error[capture_idx];
        fill_install_reg <= entry_install[capture_idx];
      end
    end
  end

  // A fill that leaves the line out writes its written bytes through the write-back
  // buffer, whose entry then retires the write targets.
  always_ff @(posedge clk) begin
    if (present_capture) begin
      entry_dirty[capture_idx] <= capture_dirty;
    end
  end

  assign fill_if.valid = fill_valid;
  assign fill_if.fill  = fill_reg;
  assign fill_install  = fill_install_reg;
  assign fill_writes   = fill_writes_reg;

  always_comb begin
    accept_sel = '0;
    accept_sel[fill_reg.idx] = fill_valid && fill_if.ready;
    done_sel = '0;
    done_sel[fill_if.done_idx] = fill_if.done_valid;
    retry_sel = '0;
    retry_sel[fill_if.done_idx] = fill_retry;
    close_sel = '0;
    close_sel[batch_close_idx] = batch_close;
  end

  // answers, one target per cycle in arrival order
  logic done_empty;
  logic answer_take;
  logic answer_advance;
  logic answer_finish;
  answer_state_e answer_state;
  logic [TargetW-1:0] answer_target;
  logic [CountW-1:0] answer_count;
  target_t [MSHR_TARGETS-1:0] answer_targets;
  target_t answer_current;
  bucket_t answer_bucket;
  logic answer_error;
  logic answer_retire_writes;
  line_data_t answer_data;
  logic [HalfW-1:0] answer_old;
  logic done_retire_writes;
  logic head_retire_writes;
  logic head_has_read;
  logic head_fold;
  logic fold_pending;

  // At least one slot per entry, so the queue can never be full. The depth is a power
  // of two so that no pointer value lies past the end of the queue.
  /* verilator lint_off PINCONNECTEMPTY */
  assign done_retire_writes = fill_if.done_installed ||
      ((32'(fill_if.done_idx) < ENTRIES) ? !entry_dirty[fill_if.done_idx] : 1'b1);

  idl_fifo #(
      .WIDTH(MSHR_IDX_W + 1),
      .DEPTH(DoneDepth)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fill_if.done_valid),
      .push_data({done_retire_writes, fill_if.done_idx}),
      .full     (),
      .pop      (answer_take),
      .pop_data ({head_retire_writes, answer_head}),
      .empty    (done_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign answer_current = answer_targets[answer_target];
  assign answer_advance = (answer_state == ANS_WALK) && (answer_current.is_write || rsp_if.ready);
  assign answer_finish = answer_advance && (CountW'(answer_target) == answer_count - 1'b1);
  assign head_has_read = (32'(answer_head) < ENTRIES) ? has_read[answer_head] : 1'b0;
  assign head_fold = (32'(answer_head) < ENTRIES) ? applied[answer_head] : 1'b0;
  assign answer_take = !done_empty && (answer_state == ANS_IDLE || answer_finish) &&
      (final_slot || !head_has_read) &&
      !(head_fold && cmd_if.valid && cmd_if.cmd.alloc);
  assign answer_read = answer_take && head_has_read;

  // The changed line of an atomic is folded into the buffer while its answers are read, so a
  // reopened round starts from the line as the atomic left it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fold_pending <= 1'b0;
    end else begin
      fold_pending <= answer_take && head_fold;
    end
  end

  assign fold_write = fold_pending && (answer_state == ANS_DATA);
  assign fold_row.mask = '1;
  assign fold_row.data = new_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_state <= ANS_IDLE;
    end else if (answer_take) begin
      answer_state <= head_has_read ? ANS_DATA : ANS_WALK;
    end else if (answer_state == ANS_DATA) begin
      answer_state <= ANS_WALK;
    end else if (answer_finish) begin
      answer_state <= ANS_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_take) begin
      answer_idx <= answer_head;
      answer_target <= '0;
      answer_retire_writes <= head_retire_writes;
      if (32'(answer_head) < ENTRIES) begin
        answer_count <= target_count[answer_head];
        answer_targets <= targets[answer_head];
        answer_bucket <= entry_bucket[answer_head];
        answer_error <= fill_error[answer_head];
      end
    end else if (answer_advance) begin
      answer_target <= answer_target + 1'b1;
    end
    if (answer_state == ANS_DATA) begin
      answer_data <= new_rdata;
      answer_old  <= high_q ? line_rdata[LINE_W-1:HalfW] : line_rdata[HalfW-1:0];
    end
  end

  logic answer_reopen;

  assign answer_reopen = (32'(answer_idx) < ENTRIES) ? reopen_ok[answer_idx] : 1'b0;

  always_comb begin
    answer_release = '0;
    answer_release[answer_idx] = answer_finish && !answer_reopen;
    reopen_sel = '0;
    reopen_sel[answer_idx] = answer_finish && answer_reopen;
  end

  assign release_sel = answer_release | empty_release;
  assign batch_drop = BatchSlots'(release_sel);

  // an atomic answers with the line as it was, and retires here unless its write-through does
  assign rsp_if.valid = (answer_state == ANS_WALK) && !answer_current.is_write;
  always_comb begin
    rsp_if.rsp = '0;
    rsp_if.rsp.rsp.kind = answer_current.is_atomic ? LRSP_ATOMIC : LRSP_READ;
    rsp_if.rsp.rsp.port = answer_current.port;
    rsp_if.rsp.rsp.slot = answer_current.slot;
    rsp_if.rsp.rsp.txn = answer_current.txn;
    rsp_if.rsp.rsp.error = answer_error;
    rsp_if.rsp.rsp.data = answer_current.is_atomic ? {answer_old, answer_old} : answer_data;
    rsp_if.rsp.bucket = answer_bucket;
    rsp_if.rsp.retire = !answer_current.is_atomic || answer_retire_writes;
  end

  assign retire_valid  = (answer_state == ANS_WALK) && answer_current.is_write && answer_retire_writes;
  assign retire_bucket = answer_bucket;

  // entry events
  always_comb begin
    alloc_sel = '0;
    merge_sel = '0;
    full_sel = '0;
    memory_sel = '0;
    alloc_sel[alloc_idx] = cmd_if.valid && cmd_if.cmd.alloc;
    merge_sel[cmd_if.cmd.idx] = cmd_if.valid && !cmd_if.cmd.alloc;
    full_sel[m2_idx] = m2_valid && (&overlay_next.mask);
    memory_sel[mem_rsp_if.rsp.mshr] = mem_rsp_if.valid;
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    logic complete;

    assign free_vec[i] = (state[i] == ENT_FREE);

    // An entry allocated in the cycle of the mark counts as live at it. One that reopens counts
    // as retired, because a hot line can keep it reopening for as long as its requests come.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        marked[i] <= 1'b0;
      end else if (release_sel[i] || reopen_sel[i]) begin
        marked[i] <= 1'b0;
      end else if (mark && (!free_vec[i] || alloc_sel[i])) begin
        marked[i] <= 1'b1;
      end
    end
    assign complete = reopened[i] ?
        (!batch_open[i] || close_sel[i] || (target_count[i] == CountW'(MSHR_TARGETS))) :
        (arrived[i] || (mask_full[i] && !fetch_issued[i]));
    assign reopen_ok[i] = batch_open[i] && !last_installed[i];
    assign empty_release[i] = (state[i] == ENT_SETTLE) && (settle[i] == '0) && reopened[i] &&
        (target_count[i] == '0);
    assign batch_ready[i] = (state[i] == ENT_GATHER) && reopened[i];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[i] <= ENT_FREE;
        target_count[i] <= '0;
        has_read[i] <= 1'b0;
        fetch_pending[i] <= 1'b0;
        fetch_issued[i] <= 1'b0;
        arrived[i] <= 1'b0;
        fill_error[i] <= 1'b0;
        mask_full[i] <= 1'b0;
        settle[i] <= '0;
        has_atomic[i] <= 1'b0;
        compute_busy[i] <= 1'b0;
        applied[i] <= 1'b0;
        reopened[i] <= 1'b0;
        round_written[i] <= 1'b0;
        last_installed[i] <= 1'b0;
      end else if (reopen_sel[i]) begin
        state[i] <= ENT_GATHER;
        target_count[i] <= '0;
        has_read[i] <= 1'b0;
        has_atomic[i] <= 1'b0;
        applied[i] <= 1'b0;
        reopened[i] <= 1'b1;
        round_written[i] <= 1'b0;
      end else if (alloc_sel[i]) begin
        state[i] <= ENT_GATHER;
        target_count[i] <= CountW'(1);
        has_read[i] <= !cmd_is_write;
        fetch_pending[i] <= !(cmd_is_write && (&cmd_if.cmd.req.mask));
        fetch_issued[i] <= 1'b0;
        arrived[i] <= 1'b0;
        fill_error[i] <= 1'b0;
        mask_full[i] <= cmd_is_write && (&cmd_if.cmd.req.mask);
        has_atomic[i] <= cmd_is_atomic;
        compute_busy[i] <= 1'b0;
        applied[i] <= 1'b0;
        reopened[i] <= 1'b0;
        round_written[i] <= 1'b1;
        last_installed[i] <= 1'b0;
      end else begin
        if (compute_pick[i]) begin
          compute_busy[i] <= 1'b1;
        end
        if (result_sel[i]) begin
          compute_busy[i] <= 1'b0;
          applied[i] <= 1'b1;
        end
        if (merge_sel[i]) begin
          target_count[i] <= target_count[i] + 1'b1;
          if (!cmd_is_write) begin
            has_read[i] <= 1'b1;
          end
          if (cmd_is_write || cmd_is_atomic) begin
            round_written[i] <= 1'b1;
          end
          if (cmd_is_atomic) begin
            has_atomic[i] <= 1'b1;
          end
        end
        if (done_sel[i]) begin
          last_installed[i] <= fill_if.done_installed;
        end
        if (full_sel[i]) begin
          mask_full[i] <= 1'b1;
        end
        if (fetch_pick[i]) begin
          fetch_pending[i] <= 1'b0;
          fetch_issued[i]  <= 1'b1;
        end else if (fetch_bounce[i]) begin
          fetch_pending[i] <= 1'b1;
          fetch_issued[i]  <= 1'b0;
        end
        if (memory_sel[i]) begin
          arrived[i] <= 1'b1;
          fill_error[i] <= mem_rsp_if.rsp.error;
        end

        unique case (state[i])
          ENT_GATHER: begin
            if (complete) begin
              state[i]  <= ENT_SETTLE;
              settle[i] <= SettleW'(SETTLE_CYCLES);
            end
          end
          // merges that the pipe decided before the merge flags dropped still
          // land in this window, so the buffer is read only after it
          ENT_SETTLE: begin
            if (empty_release[i]) begin
              state[i] <= ENT_FREE;
            end else if (settle[i] == '0) begin
              state[i] <= (has_atomic[i] && !applied[i] && !fill_error[i]) ? ENT_COMPUTE : ENT_READY;
            end else begin
              settle[i] <= settle[i] - 1'b1;
            end
          end
          ENT_READY: begin
            if (present_pick[i]) begin
              state[i] <= ENT_PRESENT;
            end
          end
          ENT_PRESENT: begin
            if (accept_sel[i]) begin
              state[i] <= ENT_PIPE;
            end
          end
          // a fill sent back waits out the settle time before it is presented again
          ENT_PIPE: begin
            if (done_sel[i]) begin
              state[i] <= ENT_ANSWER;
            end else if (retry_sel[i]) begin
              state[i]  <= ENT_SETTLE;
              settle[i] <= SettleW'(SETTLE_CYCLES);
            end
          end
          ENT_ANSWER: begin
            if (release_sel[i]) begin
              state[i] <= ENT_FREE;
            end
          end
          ENT_COMPUTE: begin
            if (result_sel[i]) begin
              state[i] <= ENT_READY;
            end
          end
          default: begin
          end
        endcase
      end
    end

    // payload, written at allocation and merge
    always_ff @(posedge clk) begin
      if (alloc_sel[i]) begin
        entry_line[i] <= cmd_if.cmd.req.line;
        entry_port[i] <= mem_port_of(cmd_if.cmd.req.line);
        entry_part[i] <= cmd_if.cmd.req.part;
        entry_bucket[i] <= cmd_if.cmd.req.bucket;
        entry_install[i] <= cmd_if.cmd.install;
        atomic_high[i] <= cmd_if.cmd.req.atomic.offset[OFFSET_W-1];
      end
      if (merge_sel[i] && cmd_is_atomic) begin
        atomic_high[i] <= cmd_if.cmd.req.atomic.offset[OFFSET_W-1];
      end
      if (alloc_sel[i] || merge_sel[i]) begin
        targets[i][alloc_sel[i]?'0 : TargetW'(target_count[i])] <= '{
            is_write: cmd_is_write,
            is_atomic: cmd_is_atomic,
            port: cmd_if.cmd.req.port,
            slot: cmd_if.cmd.req.slot,
            txn: cmd_if.cmd.req.txn
        };
      end
    end

    assign cmd_if.status[i].valid = (state[i] != ENT_FREE);
    assign cmd_if.status[i].line = entry_line[i];
    assign cmd_if.status[i].read_merge_ok = (state[i] == ENT_GATHER) &&
        (target_count[i] < CountW'(MSHR_TARGETS));
    assign cmd_if.status[i].write_merge_ok = (state[i] == ENT_GATHER) &&
        (target_count[i] < CountW'(MSHR_TARGETS)) && !has_read[i];
  end

  for (genvar i = ENTRIES; i < MSHR_ENTRIES; i++) begin : g_unused
    assign cmd_if.status[i] = '0;
  end

  for (genvar i = ENTRIES; i < BatchSlots; i++) begin : g_unused_batch
    assign batch_ready[i] = 1'b0;
  end

endmodule
