module tb_mshr;
  import idl_pkg::*;
  import atomic_model_pkg::*;

  localparam int unsigned Entries = MSHR_ENTRIES;
  localparam int unsigned PoolMax = 64;
  localparam int unsigned PipeDelay = 2;
  localparam int unsigned SlotIds = NUM_PORTS * RDB_SLOTS;
  localparam int unsigned Watchdog = 20000;

  logic clk;
  logic rst_n;

  idl_mshr_cmd_if cmd_if ();
  idl_fill_if fill_if ();
  idl_mem_req_if mem_req_if[NUM_MEM_PORTS] ();
  idl_mem_rsp_if mem_rsp_if ();
  idl_slice_rsp_if rsp_if ();
  line_status_t [WBB_ENTRIES-1:0] wbb_status;
  logic fill_install;
  logic [RETIRE_COUNT_W-1:0] fill_writes;
  logic fill_retry;
  int cov_retry;
  logic retire_valid;
  bucket_t retire_bucket;
  logic [(1<<MSHR_IDX_W)-1:0] batch_open;
  logic [(1<<MSHR_IDX_W)-1:0] batch_ready;
  logic [(1<<MSHR_IDX_W)-1:0] batch_drop;
  logic batch_close;
  mshr_idx_t batch_close_idx;

  logic [NUM_MEM_PORTS-1:0] req_valid;
  mem_req_t req_payload[NUM_MEM_PORTS];
  logic [NUM_MEM_PORTS-1:0] req_ready;

  idl_mshr #(
      .ENTRIES(Entries)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .powered      (1'b1),
      .cmd_if       (cmd_if),
      .fill_if      (fill_if),
      .fill_install (fill_install),
      .fill_writes  (fill_writes),
      .fill_retry   (fill_retry),
      .batch_open   (batch_open),
      .batch_ready  (batch_ready),
      .batch_drop   (batch_drop),
      .batch_close  (batch_close),
      .batch_close_idx(batch_close_idx),
      .wbb_status   (wbb_status),
      .mem_req_if   (mem_req_if),
      .mem_rsp_if   (mem_rsp_if),
      .rsp_if       (rsp_if),
      .retire_valid (retire_valid),
      .retire_bucket(retire_bucket),
      .mark         (1'b0),
      .marked_clear (),
      .empty        ()
  );

  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_port
    assign req_valid[p] = mem_req_if[p].valid;
    assign req_payload[p] = mem_req_if[p].req;
    assign mem_req_if[p].ready = req_ready[p];
  end

  mshr_cmd_t cmd_drive;

  always_comb begin
    cmd_if.cmd = cmd_drive;
    if (cmd_drive.alloc) begin
      cmd_if.cmd.idx = cmd_if.alloc_idx;
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // knobs of the current phase
  int gen_percent;
  int read_percent;
  int atomic_percent;
  int full_write_percent;
  int pool_size;
  int mem_ready_percent;
  int mem_latency_min;
  int mem_latency_max;
  int mem_error_percent;
  int fill_ready_percent;
  int rsp_ready_percent;
  int wbb_add_percent;
  int wbb_hold_max;
  int bypass_percent;
  bit generate_on;
  bit memory_stall;

  // line pool, bucket = pool index
  line_addr_t pool_line[PoolMax];
  line_data_t mem_image[PoolMax];

  // checks and coverage
  int checks;
  int errors;
  longint cycle;
  longint last_progress;
  int cov_read_merge;
  int cov_write_merge;
  int cov_full_alloc;
  int cov_no_fetch_partial;
  int cov_wbb_wait;
  int cov_mem_error;
  int cov_all_busy;
  int cov_four_targets;
  int cov_rsp_stall;
  int cov_fill_stall;
  int cov_req_stall;
  int cov_back_to_back;
  int cov_atomic;
  int cov_atomic_read_after;
  int cov_atomic_through;
  int cov_atomic_error;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // model of the entries
  typedef struct {
    bit         is_write;
    bit         is_atomic;
    int         port;
    int         slot;
    int         txn;
    line_data_t snap_data;
    line_mask_t snap_mask;
  } target_m;

  bit m_live[Entries];
  bit status_was_valid[Entries];
  int m_pool[Entries];
  part_t m_part[Entries];
  bit m_install[Entries];
  target_m m_targets[Entries][$];
  line_data_t m_ov_data[Entries];
  line_mask_t m_ov_mask[Entries];
  bit m_has_read[Entries];
  bit m_atomic[Entries];
  atomic_desc_t m_atomic_desc[Entries];
  line_data_t m_atomic_data[Entries];
  int m_count[Entries];
  bit m_full_alloc[Entries];
  bit m_fetched[Entries];
  bit m_arrived[Entries];
  line_data_t m_mem_data[Entries];
  bit m_mem_error[Entries];
  bit m_presented[Entries];
  bit m_accepted[Entries];
  bit m_done[Entries];
  bit m_draining[Entries];
  longint m_drain_cycle[Entries];
  bit m_reopened[Entries];
  bit m_round_written[Entries];
  bit m_last_installed[Entries];
  int m_rounds[Entries];

  // batches: the entry of batch_pool is held open while batch_hold is set
  int batch_pool;
  bit batch_hold;
  bit close_request;
  int cov_reopen;
  int cov_empty_round;
  int cov_batch_close;
  int cov_atomic_batch;
  int cov_written_through;
  longint m_alloc_cycle[Entries];
  int m_wbb_wait[Entries];

  bit slot_busy[SlotIds];

  // pipe model: decided operations travel PipeDelay cycles before they reach the unit
  typedef struct {
    bit         valid;
    bit         alloc;
    int         idx;
    int         pool;
    lreq_op_e   op;
    line_mask_t mask;
    line_data_t data;
    int         port;
    int         slot;
    int         txn;
    part_t      part;
    bit         install;
    atomic_desc_t desc;
  } pipe_op_m;

  pipe_op_m pipe_stage[PipeDelay];
  pipe_op_m bus_op;
  pipe_op_m directed_q[$];

  // memory model
  typedef struct {
    int idx;
    int pool;
    longint due;
  } mem_pending_m;

  mem_pending_m mem_pending[$];

  // write-back buffer model
  bit wbb_valid[WBB_ENTRIES];
  int wbb_pool[WBB_ENTRIES];
  longint wbb_until[WBB_ENTRIES];

  // done model
  typedef struct {
    int idx;
    longint due;
  } done_m;

  done_m done_q[$];

  function automatic int port_of_line(line_addr_t line);
    return int'(line[1:0] ^ line[13:12]);
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic line_data_t random_line();
    line_data_t d;
    for (int w = 0; w < LINE_W / 32; w++) begin
      d[w*32+:32] = $urandom;
    end
    return d;
  endfunction

  function automatic line_mask_t random_mask();
    line_mask_t m;
    m = {$urandom, $urandom};
    case ($urandom % 4)
      0: m = m & {$urandom, $urandom};
      1: m = line_mask_t'(64'hff) << (8 * ($urandom % 8));
      default: ;
    endcase
    return m;
  endfunction

  function automatic int live_entry_of(int pool);
    for (int i = 0; i < Entries; i++) begin
      if (m_live[i] && m_pool[i] == pool) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic bit wbb_holds(int pool);
    for (int k = 0; k < WBB_ENTRIES; k++) begin
      if (wbb_valid[k] && wbb_pool[k] == pool) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit wbb_holds_line(line_addr_t line);
    for (int k = 0; k < WBB_ENTRIES; k++) begin
      if (wbb_valid[k] && pool_line[wbb_pool[k]] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int find_free_slot();
    int start;
    start = int'($urandom % SlotIds);
    for (int k = 0; k < SlotIds; k++) begin
      if (!slot_busy[(start+k)%SlotIds]) begin
        return (start + k) % SlotIds;
      end
    end
    return -1;
  endfunction

  function automatic pipe_op_m empty_op();
    pipe_op_m op;
    op.valid = 1'b0;
    op.alloc = 1'b0;
    op.idx = 0;
    op.pool = 0;
    op.op = LREQ_READ;
    op.mask = '0;
    op.data = '0;
    op.port = 0;
    op.slot = 0;
    op.txn = 0;
    op.part = '0;
    op.install = 1'b0;
    op.desc = '0;
    return op;
  endfunction

  // a legal atomic of random kind, size and place, with its container's bytes
  function automatic void random_atomic(inout pipe_op_m op);
    int total;
    int value_size;
    int base;
    case ($urandom_range(0, 3))
      0: op.desc.atop = 6'h10 | 6'($urandom_range(0, 15));
      1: op.desc.atop = 6'h20 | 6'($urandom_range(0, 15));
      2: op.desc.atop = 6'h30;
      default: op.desc.atop = 6'h31;
    endcase
    op.desc.size = (op.desc.atop == 6'h31) ? 3'($urandom_range(1, 5)) : 3'($urandom_range(0, 3));
    value_size = (op.desc.atop == 6'h31) ? int'(op.desc.size) - 1 : int'(op.desc.size);
    op.desc.offset = 6'(($urandom_range(0, 63) >> value_size) << value_size);
    total = 1 << op.desc.size;
    base = int'(op.desc.offset) & ~(total - 1);
    op.op = LREQ_ATOMIC;
    op.mask = '0;
    for (int b = base; b < base + total; b++) begin
      op.mask[b] = 1'b1;
    end
  endfunction

  // the line an entry holds once its atomic has run, from the model
  function automatic line_data_t after_atomic(int idx, line_data_t base_line);
    result_t result;
    if (!m_atomic[idx]) begin
      return base_line;
    end
    result = apply(base_line, m_atomic_desc[idx].atop, int'(m_atomic_desc[idx].size),
                   int'(m_atomic_desc[idx].offset), m_atomic_data[idx]);
    return result.new_line;
  endfunction

  function automatic bit atomic_writes(int idx, line_data_t base_line);
    result_t result;
    if (!m_atomic[idx]) begin
      return 1'b0;
    end
    result = apply(base_line, m_atomic_desc[idx].atop, int'(m_atomic_desc[idx].size),
                   int'(m_atomic_desc[idx].offset), m_atomic_data[idx]);
    return result.written != '0;
  endfunction

  function automatic pipe_op_m random_op();
    pipe_op_m op;
    int kind;
    op = empty_op();
    op.valid = 1'b1;
    op.pool = int'($urandom % pool_size);
    kind = int'($urandom % 100);
    if (kind < read_percent) begin
      op.op   = LREQ_READ;
      op.mask = '0;
    end else if (kind < read_percent + atomic_percent) begin
      random_atomic(op);
    end else begin
      op.op   = LREQ_WRITE;
      op.mask = (kind < read_percent + full_write_percent) ? '1 : random_mask();
    end
    op.data = random_line();
    op.txn = int'($urandom % WR_TXNS);
    op.part = part_t'($urandom);
    op.install = chance(80);
    if (op.op == LREQ_ATOMIC) begin
      cov_atomic++;
    end
    return op;
  endfunction

  // operations in flight to the same line, as the pipe's stage 4 and 5 check
  function automatic bit line_in_pipe(int pool);
    if (bus_op.valid && bus_op.pool == pool) begin
      return 1'b1;
    end
    for (int s = 0; s < PipeDelay; s++) begin
      if (pipe_stage[s].valid && pipe_stage[s].pool == pool) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int allocs_in_pipe();
    int n;
    n = int'(bus_op.valid && bus_op.alloc);
    for (int s = 0; s < PipeDelay; s++) begin
      if (pipe_stage[s].valid && pipe_stage[s].alloc) begin
        n++;
      end
    end
    return n;
  endfunction

  // same-line operations in flight: a forwarding pipe may merge behind merges,
  // counting their targets itself, but never behind an allocation
  function automatic bit bypass_ok(inout pipe_op_m op, output int entry);
    pipe_op_m flight[$];
    int count;
    bit has_read;
    entry = -1;
    flight.push_back(bus_op);
    for (int s = 0; s < PipeDelay; s++) begin
      flight.push_back(pipe_stage[s]);
    end
    foreach (flight[f]) begin
      if (flight[f].valid && flight[f].pool == op.pool) begin
        if (flight[f].alloc) begin
          return 1'b0;
        end
        entry = flight[f].idx;
      end
    end
    if (!m_live[entry] || m_pool[entry] != op.pool) begin
      return 1'b0;
    end
    count = m_count[entry];
    has_read = m_has_read[entry];
    foreach (flight[f]) begin
      if (flight[f].valid && flight[f].pool == op.pool) begin
        count++;
        has_read |= (flight[f].op == LREQ_READ);
      end
    end
    if (count >= MSHR_TARGETS || (op.op == LREQ_WRITE && has_read)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // decide an operation against the status the unit shows now
  function automatic bit decide(inout pipe_op_m op);
    int hit;
    int slot_id;
    int bypass_entry;
    bit bypass;
    bypass = 1'b0;
    if (op.op == LREQ_ATOMIC && line_in_pipe(op.pool)) begin
      return 1'b0;
    end
    if (line_in_pipe(op.pool)) begin
      if (!chance(bypass_percent) || !bypass_ok(op, bypass_entry)) begin
        return 1'b0;
      end
      bypass = 1'b1;
    end
    hit = -1;
    for (int i = 0; i < Entries; i++) begin
      if (cmd_if.status[i].valid && cmd_if.status[i].line == pool_line[op.pool]) begin
        hit = i;
      end
    end
    if (bypass && hit != bypass_entry) begin
      return 1'b0;
    end
    if (hit >= 0 && op.op == LREQ_ATOMIC && !(m_reopened[hit] && !m_presented[hit] &&
        cmd_if.status[hit].write_merge_ok)) begin
      return 1'b0;
    end
    if (hit >= 0) begin
      if (op.op == LREQ_READ ? !cmd_if.status[hit].read_merge_ok :
          !cmd_if.status[hit].write_merge_ok) begin
        return 1'b0;
      end
      op.alloc = 1'b0;
      op.idx   = hit;
    end else begin
      if (int'(cmd_if.free_count) - allocs_in_pipe() <= 0) begin
        return 1'b0;
      end
      op.alloc = 1'b1;
    end
    if (op.op != LREQ_WRITE) begin
      slot_id = find_free_slot();
      if (slot_id < 0) begin
        return 1'b0;
      end
      slot_busy[slot_id] = 1'b1;
      op.port = slot_id / RDB_SLOTS;
      op.slot = slot_id % RDB_SLOTS;
    end else begin
      op.port = int'($urandom % NUM_PORTS);
      op.slot = int'($urandom % RDB_SLOTS);
    end
    return 1'b1;
  endfunction

  // model update for a command taking effect at this edge
  task automatic model_command(input pipe_op_m op, input int idx);
    target_m t;
    t.is_write = (op.op == LREQ_WRITE);
    t.is_atomic = (op.op == LREQ_ATOMIC);
    t.port = op.port;
    t.slot = op.slot;
    t.txn = op.txn;
    if (op.alloc) begin
      check(!m_live[idx], "allocation of a live entry");
      check(int'(cmd_if.free_count) > 0, "allocation with no free entry");
      m_live[idx] = 1'b1;
      m_pool[idx] = op.pool;
      m_part[idx] = op.part;
      m_install[idx] = op.install;
      m_targets[idx].delete();
      m_ov_mask[idx] = '0;
      m_ov_data[idx] = '0;
      m_has_read[idx] = 1'b0;
      m_atomic[idx] = t.is_atomic;
      m_atomic_desc[idx] = op.desc;
      m_atomic_data[idx] = op.data;
      m_count[idx] = 0;
      m_full_alloc[idx] = t.is_write && (&op.mask);
      m_fetched[idx] = 1'b0;
      m_arrived[idx] = 1'b0;
      m_mem_error[idx] = 1'b0;
      m_presented[idx] = 1'b0;
      m_accepted[idx] = 1'b0;
      m_done[idx] = 1'b0;
      m_draining[idx] = 1'b0;
      m_reopened[idx] = 1'b0;
      m_round_written[idx] = 1'b1;
      m_last_installed[idx] = 1'b0;
      m_rounds[idx] = 0;
      m_alloc_cycle[idx] = cycle;
      m_wbb_wait[idx] = 0;
      if (m_full_alloc[idx]) begin
        cov_full_alloc++;
      end
    end else begin
      check(m_live[idx] && m_pool[idx] == op.pool, "merge into an entry of another line");
      check(!m_presented[idx], "merge after the fill was presented");
      check(m_count[idx] < MSHR_TARGETS, "merge beyond the target slots");
      check(!t.is_atomic || (m_reopened[idx] && !m_has_read[idx]),
            "atomic merged into an entry that is not a reopened one without reads");
      if (t.is_atomic) begin
        m_atomic[idx] = 1'b1;
        m_atomic_desc[idx] = op.desc;
        m_atomic_data[idx] = op.data;
        m_round_written[idx] = 1'b1;
        cov_atomic_batch++;
      end
      if (t.is_write) begin
        check(!m_has_read[idx], "write merged behind a read");
        m_round_written[idx] = 1'b1;
        cov_write_merge++;
      end else begin
        cov_read_merge++;
        if (m_atomic[idx]) begin
          cov_atomic_read_after++;
        end
      end
    end
    if (t.is_write) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (op.mask[b]) begin
          m_ov_data[idx][b*8+:8] = op.data[b*8+:8];
        end
      end
      m_ov_mask[idx] |= op.mask;
    end else begin
      m_has_read[idx] = 1'b1;
    end
    t.snap_data = m_ov_data[idx];
    t.snap_mask = m_ov_mask[idx];
    m_targets[idx].push_back(t);
    m_count[idx]++;
    if (m_count[idx] == MSHR_TARGETS) begin
      cov_four_targets++;
    end
  endtask

  function automatic line_data_t overlay(line_data_t mem, line_data_t data, line_mask_t mask);
    line_data_t r;
    for (int b = 0; b < LINE_BYTES; b++) begin
      r[b*8+:8] = mask[b] ? data[b*8+:8] : mem[b*8+:8];
    end
    return r;
  endfunction

  task automatic release_entry(input int idx);
    m_live[idx]   = 1'b0;
    last_progress = cycle;
  endtask

  // Write targets of a fill that was written through retire in the write-back buffer,
  // so the entry still walks them, unseen, before it frees.
  // An entry whose fill left the line out reopens if its batch is open when it finishes,
  // and keeps its buffer for the next round.
  task automatic reopen_entry(input int idx);
    // the buffer keeps the line as the atomic left it
    if (m_atomic[idx] && !m_mem_error[idx]) begin
      m_ov_data[idx] = after_atomic(idx, overlay(m_mem_data[idx], m_ov_data[idx], m_ov_mask[idx]));
      m_ov_mask[idx] = '1;
    end
    m_atomic[idx] = 1'b0;
    m_count[idx] = 0;
    m_has_read[idx] = 1'b0;
    m_presented[idx] = 1'b0;
    m_accepted[idx] = 1'b0;
    m_done[idx] = 1'b0;
    m_draining[idx] = 1'b0;
    m_reopened[idx] = 1'b1;
    m_round_written[idx] = 1'b0;
    m_rounds[idx]++;
    last_progress = cycle;
    cov_reopen++;
  endtask

  task automatic finish_targets(input int idx);
    if (m_done[idx] && m_draining[idx]) begin
      m_drain_cycle[idx] = cycle;
    end else if (batch_open[idx] && !m_last_installed[idx]) begin
      reopen_entry(idx);
    end else begin
      release_entry(idx);
    end
  endtask

  // one answer: a read response or a write retirement
  task automatic model_answer(input bit is_write, input slice_rsp_t rsp, input bucket_t bucket);
    int e;
    target_m t;
    e = -1;
    for (int i = 0; i < Entries; i++) begin
      if (m_live[i] && m_targets[i].size() > 0) begin
        if (is_write && m_targets[i][0].is_write && bucket_t'(m_pool[i]) == bucket) begin
          e = i;
        end
        if (!is_write && !m_targets[i][0].is_write && m_targets[i][0].port == int'(rsp.rsp.port) &&
            m_targets[i][0].slot == int'(rsp.rsp.slot)) begin
          e = i;
        end
      end
    end
    check(
        e >= 0, $sformatf(
        "%s matches no entry at the head of its targets", is_write ? "retirement" : "read response"
        ));
    if (e < 0) begin
      return;
    end
    check(m_done[e], "answer before the fill was done");
    t = m_targets[e].pop_front();
    if (t.is_atomic) begin
      // the old line's half that holds the atomic, after every write that came before it
      line_data_t old_line;
      int half;
      old_line = overlay(m_mem_data[e], t.snap_data, t.snap_mask);
      half = int'(m_atomic_desc[e].offset[OFFSET_W-1]);
      check(rsp.rsp.kind == LRSP_ATOMIC, "atomic answer kind");
      check(rsp.retire == !m_draining[e], "atomic answer retires unless written through");
      check(rsp.bucket == bucket_t'(m_pool[e]), "atomic answer bucket");
      check(int'(rsp.rsp.txn) == t.txn, "atomic answer txn");
      check(rsp.rsp.error == m_mem_error[e], "atomic answer error flag");
      if (m_mem_error[e]) begin
        cov_atomic_error++;
      end else begin
        check(rsp.rsp.data[half*(LINE_W/2)+:LINE_W/2] == old_line[half*(LINE_W/2)+:LINE_W/2],
              $sformatf("atomic old data of entry %0d", e));
      end
      slot_busy[t.port*RDB_SLOTS+t.slot] = 1'b0;
    end else if (!is_write) begin
      check(rsp.rsp.kind == LRSP_READ, "response kind");
      check(rsp.retire, "read response does not retire");
      check(rsp.bucket == bucket_t'(m_pool[e]), "response bucket");
      check(int'(rsp.rsp.txn) == t.txn, "response txn");
      check(rsp.rsp.error == m_mem_error[e], "response error flag");
      if (!m_mem_error[e]) begin
        check(rsp.rsp.data == after_atomic(e, overlay(m_mem_data[e], t.snap_data, t.snap_mask)),
              $sformatf("read data of entry %0d", e));
      end
      slot_busy[t.port*RDB_SLOTS+t.slot] = 1'b0;
    end
    if (m_targets[e].size() == 0) begin
      finish_targets(e);
    end
  endtask

  task automatic model_reset();
    for (int i = 0; i < Entries; i++) begin
      if (m_live[i]) begin
        for (int k = 0; k < m_targets[i].size(); k++) begin
          if (!m_targets[i][k].is_write) begin
            slot_busy[m_targets[i][k].port*RDB_SLOTS+m_targets[i][k].slot] = 1'b0;
          end
        end
      end
      m_live[i] = 1'b0;
      m_targets[i].delete();
    end
    for (int s = 0; s < PipeDelay; s++) begin
      if (pipe_stage[s].valid && pipe_stage[s].op != LREQ_WRITE) begin
        slot_busy[pipe_stage[s].port*RDB_SLOTS+pipe_stage[s].slot] = 1'b0;
      end
      pipe_stage[s].valid = 1'b0;
    end
    if (bus_op.valid && bus_op.op != LREQ_WRITE) begin
      slot_busy[bus_op.port*RDB_SLOTS+bus_op.slot] = 1'b0;
    end
    bus_op.valid = 1'b0;
    mem_pending.delete();
    done_q.delete();
  endtask

  // synchronous driver and scoreboard
  bit reset_applied;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (reset_applied) begin
        check(!fill_if.valid && !rsp_if.valid && !retire_valid, "output valid during reset");
        for (int p = 0; p < NUM_MEM_PORTS; p++) begin
          check(!req_valid[p], "memory request during reset");
        end
      end
      reset_applied = 1'b1;
      bus_op.valid  = 1'b0;
      cmd_if.valid <= 1'b0;
      mem_rsp_if.valid <= 1'b0;
      fill_if.done_valid <= 1'b0;
      fill_retry <= 1'b0;
      fill_if.ready <= 1'b0;
      rsp_if.ready <= 1'b0;
      req_ready <= '0;
      batch_open <= '0;
      batch_close <= 1'b0;
    end else begin
      reset_applied = 1'b0;

      // command taking effect at this edge
      if (cmd_if.valid && pipe_stage[PipeDelay-1].valid && !pipe_stage[PipeDelay-1].alloc &&
          pipe_stage[PipeDelay-1].pool == bus_op.pool && pipe_stage[PipeDelay-1].op == LREQ_WRITE &&
          bus_op.op == LREQ_WRITE) begin
        cov_back_to_back++;
      end
      if (cmd_if.valid) begin
        model_command(bus_op, int'(cmd_if.cmd.idx));
      end

      // memory requests
      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        if (req_valid[p]) begin
          check(!wbb_holds_line(req_payload[p].line),
                "fetch while the line is in the write-back buffer");
          if (!req_ready[p]) begin
            cov_req_stall++;
          end
        end
        if (req_valid[p] && req_ready[p]) begin
          int idx;
          idx = int'(req_payload[p].mshr);
          check(idx < Entries && m_live[idx], "fetch for a free entry");
          if (idx < Entries && m_live[idx]) begin
            check(req_payload[p].line == pool_line[m_pool[idx]], "fetch line");
            check(req_payload[p].op == MREQ_READ, "fetch opcode");
            check(port_of_line(req_payload[p].line) == p, "fetch on the wrong port");
            check(!m_fetched[idx], "second fetch of one entry");
            check(!m_full_alloc[idx], "fetch for a full-line write");
            m_fetched[idx] = 1'b1;
            mem_pending.push_back('{idx: idx, pool: m_pool[idx],
                                  due: cycle + urange(mem_latency_min, mem_latency_max)});
          end
        end
      end

      // memory response sent in the last cycle
      if (mem_rsp_if.valid) begin
        int idx;
        idx = int'(mem_rsp_if.rsp.mshr);
        m_arrived[idx] = 1'b1;
        m_mem_data[idx] = mem_rsp_if.rsp.data;
        m_mem_error[idx] = mem_rsp_if.rsp.error;
      end

      // fill accepted by the pipe
      if (fill_if.valid) begin
        int idx;
        idx = int'(fill_if.fill.idx);
        check(idx < Entries && m_live[idx], "fill of a free entry");
        if (idx < Entries && m_live[idx]) begin
          m_presented[idx] = 1'b1;
          if (!fill_if.ready) begin
            cov_fill_stall++;
          end else begin
            line_data_t expect_data;
            check(!m_accepted[idx], "second fill of one entry");
            check(m_arrived[idx] || &m_ov_mask[idx], "fill before its data is complete");
            check(m_fetched[idx] || &m_ov_mask[idx],
                  "fill of a partial line that was never fetched");
            check(fill_if.fill.line == pool_line[m_pool[idx]], "fill line");
            check(fill_if.fill.bucket == bucket_t'(m_pool[idx]), "fill bucket");
            check(fill_if.fill.part == m_part[idx], "fill partition");
            check(fill_if.fill.mask == m_ov_mask[idx], "fill mask");
            check(fill_if.fill.dirty == (m_round_written[idx] && ((|m_ov_mask[idx]) ||
                  (!m_mem_error[idx] && atomic_writes(idx, overlay(m_mem_data[idx], m_ov_data[idx],
                  m_ov_mask[idx]))))), "fill dirty");
            check(fill_if.fill.error == (m_arrived[idx] && m_mem_error[idx]), "fill error");
            check(fill_install == m_install[idx], "fill install flag");
            begin
              automatic int writes = 0;
              for (int k = 0; k < m_targets[idx].size(); k++) begin
                writes += int'(m_targets[idx][k].is_write || m_targets[idx][k].is_atomic);
              end
              check(int'(fill_writes) == writes, $sformatf(
                    "write targets of the fill: %0d want %0d", fill_writes, writes));
            end
            expect_data = after_atomic(idx, overlay(m_mem_data[idx], m_ov_data[idx],
                                                    m_ov_mask[idx]));
            if (!(m_arrived[idx] && m_mem_error[idx])) begin
              check(fill_if.fill.data == expect_data, $sformatf("fill data of entry %0d", idx));
            end
            if (!m_fetched[idx] && !m_full_alloc[idx]) begin
              cov_no_fetch_partial++;
            end
            m_accepted[idx] = 1'b1;
            done_q.push_back('{idx: idx, due: cycle + urange(1, 8)});
            last_progress = cycle;
          end
        end
      end

      // fill sent back in the last cycle: it is presented again
      if (fill_retry) begin
        int idx;
        idx = int'(fill_if.done_idx);
        check(m_accepted[idx] && !m_done[idx], "retry model");
        m_accepted[idx] = 1'b0;
        cov_retry++;
      end

      // done reported in the last cycle
      if (fill_if.done_valid) begin
        int idx;
        idx = int'(fill_if.done_idx);
        check(m_accepted[idx] && !m_done[idx], "done model");
        m_done[idx] = 1'b1;
        m_last_installed[idx] = fill_if.done_installed;
        if (!fill_if.done_installed && m_round_written[idx] && ((|m_ov_mask[idx]) ||
            (!m_mem_error[idx] && atomic_writes(idx, overlay(m_mem_data[idx], m_ov_data[idx],
            m_ov_mask[idx]))))) begin
          cov_written_through++;
          if (m_atomic[idx]) begin
            cov_atomic_through++;
          end
          m_draining[idx] = 1'b1;
          for (int k = m_targets[idx].size() - 1; k >= 0; k--) begin
            if (m_targets[idx][k].is_write) begin
              m_targets[idx].delete(k);
            end
          end
          if (m_targets[idx].size() == 0) begin
            finish_targets(idx);
          end
        end
      end

      // answers
      if (rsp_if.valid && !rsp_if.ready) begin
        cov_rsp_stall++;
      end
      if (rsp_if.valid && rsp_if.ready) begin
        model_answer(1'b0, rsp_if.rsp, '0);
      end
      if (retire_valid) begin
        model_answer(1'b1, rsp_if.rsp, retire_bucket);
      end

      // write-back buffer: entries leave, their write lands in memory
      for (int k = 0; k < WBB_ENTRIES; k++) begin
        if (wbb_valid[k] && cycle >= wbb_until[k]) begin
          wbb_valid[k] = 1'b0;
          mem_image[wbb_pool[k]] = random_line();
        end
      end
      if (chance(wbb_add_percent)) begin
        int k;
        int pool;
        k = int'($urandom % WBB_ENTRIES);
        pool = int'($urandom % pool_size);
        if (!wbb_valid[k] && live_entry_of(pool) < 0 && !wbb_holds(pool)) begin
          wbb_valid[k] = 1'b1;
          wbb_pool[k]  = pool;
          wbb_until[k] = cycle + urange(1, wbb_hold_max);
        end
      end
      for (int i = 0; i < Entries; i++) begin
        if (m_live[i] && !m_fetched[i] && wbb_holds(m_pool[i])) begin
          m_wbb_wait[i]++;
          if (m_wbb_wait[i] == 20) begin
            cov_wbb_wait++;
          end
        end
      end

      // drive the next cycle
      // pipe stage 3: decide against the status seen now and the operations in flight
      begin
        pipe_op_m decided;
        decided = empty_op();
        if (directed_q.size() > 0) begin
          pipe_op_m op;
          op = directed_q[0];
          if (decide(op)) begin
            decided = op;
            void'(directed_q.pop_front());
          end
        end else if (generate_on && chance(gen_percent)) begin
          pipe_op_m op;
          op = random_op();
          if (decide(op)) begin
            decided = op;
          end
        end
        bus_op = pipe_stage[PipeDelay-1];
        for (int s = PipeDelay - 1; s > 0; s--) begin
          pipe_stage[s] = pipe_stage[s-1];
        end
        pipe_stage[0] = decided;
      end

      // pipe stage 5: issue
      if (bus_op.valid) begin
        mshr_cmd_t c;
        c = '0;
        c.alloc = bus_op.alloc;
        c.idx = mshr_idx_t'(bus_op.idx);
        c.install = bus_op.install;
        c.req.op = bus_op.op;
        c.req.line = pool_line[bus_op.pool];
        c.req.port = port_idx_t'(bus_op.port);
        c.req.slot = rdb_slot_t'(bus_op.slot);
        c.req.txn = wr_txn_t'(bus_op.txn);
        c.req.part = bus_op.part;
        c.req.bucket = bucket_t'(bus_op.pool);
        c.req.mask = bus_op.mask;
        c.req.data = bus_op.data;
        c.req.atomic = bus_op.desc;
        cmd_if.valid <= 1'b1;
        cmd_drive <= c;
      end else begin
        cmd_if.valid <= 1'b0;
        cmd_drive <= mshr_cmd_t'({$urandom, $urandom});
      end

      // memory side
      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        req_ready[p] <= !memory_stall && chance(mem_ready_percent);
      end
      mem_rsp_if.valid <= 1'b0;
      mem_rsp_if.rsp   <= '{mshr: mshr_idx_t'($urandom), error: 1'b0, data: random_line()};
      if (!memory_stall && mem_pending.size() > 0) begin
        int pick;
        pick = -1;
        for (int k = 0; k < mem_pending.size(); k++) begin
          if (mem_pending[k].due <= cycle && (pick < 0 || chance(30))) begin
            pick = k;
          end
        end
        if (pick >= 0) begin
          bit err;
          err = chance(mem_error_percent);
          if (err) begin
            cov_mem_error++;
          end
          mem_rsp_if.valid <= 1'b1;
          mem_rsp_if.rsp <= '{
              mshr: mshr_idx_t'(mem_pending[pick].idx),
              error: err,
              data: err ? random_line() : mem_image[mem_pending[pick].pool]
          };
          mem_pending.delete(pick);
        end
      end

      // pipe side of the fill
      fill_if.ready <= chance(fill_ready_percent);
      fill_if.done_valid <= 1'b0;
      fill_if.done_idx <= mshr_idx_t'($urandom);
      fill_if.done_installed <= 1'b0;
      fill_retry <= 1'b0;
      batch_open <= '0;
      if (batch_hold && batch_pool >= 0 && live_entry_of(batch_pool) >= 0) begin
        batch_open[live_entry_of(batch_pool)] <= 1'b1;
      end
      batch_close <= 1'b0;
      batch_close_idx <= mshr_idx_t'($urandom);
      if (close_request && batch_pool >= 0 && live_entry_of(batch_pool) >= 0) begin
        batch_close <= 1'b1;
        batch_close_idx <= mshr_idx_t'(live_entry_of(batch_pool));
        cov_batch_close++;
      end
      close_request = 1'b0;
      if (done_q.size() > 0 && done_q[0].due <= cycle && chance(10)) begin
        fill_retry <= 1'b1;
        fill_if.done_idx <= mshr_idx_t'(done_q[0].idx);
        void'(done_q.pop_front());
      end else if (done_q.size() > 0 && done_q[0].due <= cycle) begin
        fill_if.done_valid <= 1'b1;
        fill_if.done_idx <= mshr_idx_t'(done_q[0].idx);
        // the pipe leaves out the lines of a batch
        fill_if.done_installed <= (m_pool[done_q[0].idx] == batch_pool) ? 1'b0 : chance(50);
        void'(done_q.pop_front());
      end

      rsp_if.ready <= chance(rsp_ready_percent);

      for (int k = 0; k < WBB_ENTRIES; k++) begin
        wbb_status[k].valid <= wbb_valid[k];
        wbb_status[k].line <= wbb_valid[k] ? pool_line[wbb_pool[k]] : line_addr_t'({$urandom, $urandom});
      end
    end
  end

  // status seen after each edge
  always @(negedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < Entries; i++) begin
        status_was_valid[i] = 1'b0;
      end
    end
    if (rst_n) begin
      int live;
      live = 0;
      for (int i = 0; i < Entries; i++) begin
        // a reopened round that took no target frees the entry
        if (m_live[i] && m_reopened[i] && m_count[i] == 0 && !cmd_if.status[i].valid) begin
          release_entry(i);
          cov_empty_round++;
        end
        check(!batch_drop[i] || cmd_if.status[i].valid, "batch dropped for a free entry");
        // a written-through round walks its writes unseen, then may reopen
        if (m_live[i] && m_draining[i] && m_targets[i].size() == 0 &&
            cmd_if.status[i].read_merge_ok) begin
          reopen_entry(i);
        end
        check(!batch_ready[i] || (m_live[i] && m_reopened[i] && !m_presented[i]),
              "batch ready on an entry that does not gather a reopened round");
        if (m_live[i] && m_draining[i] && m_targets[i].size() == 0) begin
          if (!cmd_if.status[i].valid) begin
            release_entry(i);
          end else begin
            check(cycle - m_drain_cycle[i] <= Watchdog, "walk over written-through writes");
          end
        end
        live += int'(m_live[i]);
        check(cmd_if.status[i].valid == m_live[i], "status valid");
        if (m_live[i]) begin
          check(cmd_if.status[i].line == pool_line[m_pool[i]], "status line");
          if (cmd_if.status[i].read_merge_ok) begin
            check(m_count[i] < MSHR_TARGETS && !m_presented[i],
                  "read merge allowed when it must not be");
          end
          if (cmd_if.status[i].write_merge_ok) begin
            check(m_count[i] < MSHR_TARGETS && !m_presented[i] && !m_has_read[i],
                  "write merge allowed when it must not be");
          end
          if (m_alloc_cycle[i] == cycle && !m_full_alloc[i]) begin
            check(cmd_if.status[i].read_merge_ok, "read merge refused right after allocation");
            check(cmd_if.status[i].write_merge_ok == !m_has_read[i],
                  "write merge state right after allocation");
          end
        end else begin
          check(!cmd_if.status[i].read_merge_ok && !cmd_if.status[i].write_merge_ok,
                "merge allowed on a free entry");
        end
      end
      // an entry freed at the last edge counts as free from the next
      begin
        int freed;
        freed = 0;
        for (int i = 0; i < Entries; i++) begin
          freed += int'(status_was_valid[i] && !cmd_if.status[i].valid);
          status_was_valid[i] = cmd_if.status[i].valid;
        end
        check(int'(cmd_if.free_count) == Entries - live - freed, "free count");
      end
      if (live < Entries) begin
        check(!m_live[cmd_if.alloc_idx], "allocation index points at a live entry");
      end else begin
        cov_all_busy++;
      end
    end
  end

  task automatic set_defaults();
    gen_percent = 60;
    read_percent = 50;
    atomic_percent = 8;
    full_write_percent = 10;
    pool_size = 24;
    mem_ready_percent = 70;
    mem_latency_min = 4;
    mem_latency_max = 60;
    mem_error_percent = 5;
    fill_ready_percent = 60;
    rsp_ready_percent = 60;
    wbb_add_percent = 10;
    wbb_hold_max = 80;
    bypass_percent = 50;
    generate_on = 1'b0;
    memory_stall = 1'b0;
  endtask

  task automatic wait_idle(input string phase);
    longint start;
    bit busy;
    start = cycle;
    busy  = 1'b1;
    while (busy) begin
      @(posedge clk);
      busy = (directed_q.size() > 0) || (mem_pending.size() > 0) || (done_q.size() > 0);
      for (int s = 0; s < PipeDelay; s++) begin
        busy |= pipe_stage[s].valid;
      end
      for (int i = 0; i < Entries; i++) begin
        busy |= m_live[i];
      end
      if (cycle - last_progress > Watchdog) begin
        $error("watchdog: %s made no progress for %0d cycles", phase, Watchdog);
        errors++;
        $finish;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic run_random(input int cycles);
    generate_on = 1'b1;
    repeat (cycles) begin
      @(posedge clk);
      if (cycle - last_progress > Watchdog) begin
        $error("watchdog: no progress for %0d cycles", Watchdog);
        errors++;
        $finish;
      end
    end
    generate_on = 1'b0;
  endtask

  function automatic pipe_op_m make_op(int pool, lreq_op_e kind, line_mask_t mask);
    pipe_op_m op;
    op = empty_op();
    op.valid = 1'b1;
    op.pool = pool;
    op.op = kind;
    op.mask = (kind == LREQ_WRITE) ? mask : '0;
    op.data = random_line();
    if (kind == LREQ_ATOMIC) begin
      random_atomic(op);
    end
    op.txn = int'($urandom % WR_TXNS);
    op.part = part_t'($urandom);
    op.install = 1'b1;
    return op;
  endfunction

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
  endtask

  int free_wbb;

  task automatic wait_rounds(input int pool, input int rounds, input string phase);
    longint start;
    start = cycle;
    while (live_entry_of(pool) < 0 || m_rounds[live_entry_of(pool)] < rounds ||
           m_presented[live_entry_of(pool)]) begin
      @(posedge clk);
      if (cycle - start > Watchdog) begin
        $error("watchdog: %s never reopened", phase);
        errors++;
        $finish;
      end
    end
  endtask

  task automatic wait_targets(input int pool, input int count, input string phase);
    longint start;
    start = cycle;
    while (live_entry_of(pool) < 0 || m_count[live_entry_of(pool)] < count) begin
      @(posedge clk);
      if (cycle - start > Watchdog) begin
        $error("watchdog: %s never took its targets", phase);
        errors++;
        $finish;
      end
    end
    repeat (3) @(posedge clk);
  endtask

  initial begin
    checks = 0;
    batch_pool = -1;
    batch_hold = 1'b0;
    close_request = 1'b0;
    errors = 0;
    cycle = 0;
    last_progress = 0;
    set_defaults();
    for (int i = 0; i < PoolMax; i++) begin
      bit unique_line;
      do begin
        pool_line[i] = line_addr_t'({$urandom, $urandom});
        unique_line  = 1'b1;
        for (int j = 0; j < i; j++) begin
          unique_line &= (pool_line[j] != pool_line[i]);
        end
      end while (!unique_line);
      mem_image[i] = random_line();
    end
    for (int k = 0; k < WBB_ENTRIES; k++) begin
      wbb_valid[k] = 1'b0;
    end
    for (int k = 0; k < SlotIds; k++) begin
      slot_busy[k] = 1'b0;
    end
    for (int s = 0; s < PipeDelay; s++) begin
      pipe_stage[s] = empty_op();
    end
    for (int i = 0; i < Entries; i++) begin
      m_live[i] = 1'b0;
    end
    wbb_status = '0;
    cmd_if.valid = 1'b0;
    cmd_drive = '0;
    bus_op = empty_op();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // read miss straight after reset
    directed_q.push_back(make_op(0, LREQ_READ, '0));
    wait_idle("single read");

    // full-line write needs no fetch, partial writes then reads merge
    wbb_add_percent = 0;
    directed_q.push_back(make_op(1, LREQ_WRITE, '1));
    directed_q.push_back(make_op(2, LREQ_WRITE, 64'h0000_0000_ffff_0000));
    directed_q.push_back(make_op(2, LREQ_WRITE, 64'h0f0f_0000_0000_00ff));
    directed_q.push_back(make_op(2, LREQ_READ, '0));
    directed_q.push_back(make_op(2, LREQ_READ, '0));
    wait_idle("merge");

    // writes that complete the line while its fetch is held back
    wbb_valid[1] = 1'b1;
    wbb_pool[1]  = 3;
    wbb_until[1] = cycle + 60;
    repeat (2) @(posedge clk);
    directed_q.push_back(make_op(3, LREQ_WRITE, 64'h0000_0000_ffff_ffff));
    directed_q.push_back(make_op(3, LREQ_WRITE, 64'hffff_ffff_0000_0000));
    wait_idle("line completed by writes");

    // a line waiting in the write-back buffer holds its fetch back
    free_wbb = 0;
    wbb_valid[free_wbb] = 1'b1;
    wbb_pool[free_wbb] = 4;
    wbb_until[free_wbb] = cycle + 200;
    repeat (2) @(posedge clk);
    directed_q.push_back(make_op(4, LREQ_READ, '0));
    directed_q.push_back(make_op(4, LREQ_READ, '0));
    wait_idle("write-back wait");

    // every read target sees a memory error
    mem_error_percent = 100;
    directed_q.push_back(make_op(5, LREQ_WRITE, 64'h00ff));
    directed_q.push_back(make_op(5, LREQ_READ, '0));
    directed_q.push_back(make_op(5, LREQ_READ, '0));
    wait_idle("memory error");
    mem_error_percent = 5;

    // an atomic miss with reads merged behind it, installed, left out and failed
    for (int k = 0; k < 3; k++) begin
      pipe_op_m op;
      mem_error_percent = (k == 2) ? 100 : 0;
      op = make_op(7 + k, LREQ_ATOMIC, '0);
      op.install = (k == 0);
      directed_q.push_back(op);
      directed_q.push_back(make_op(7 + k, LREQ_READ, '0));
      directed_q.push_back(make_op(7 + k, LREQ_READ, '0));
      wait_idle("atomic miss");
    end
    mem_error_percent = 5;

    // A fill that left its line out reopens for the requests that waited, takes a write
    // and a read in its next round, and writes the line through again.
    wbb_add_percent = 0;
    mem_error_percent = 0;
    batch_pool = 20;
    batch_hold = 1'b1;
    begin
      pipe_op_m op;
      op = make_op(20, LREQ_READ, '0);
      op.install = 1'b0;
      directed_q.push_back(op);
      directed_q.push_back(make_op(20, LREQ_READ, '0));
    end
    wait_rounds(20, 1, "batch with a write");
    directed_q.push_back(make_op(20, LREQ_WRITE, 64'h0000_00ff_0000_ff00));
    directed_q.push_back(make_op(20, LREQ_READ, '0));
    wait_targets(20, 2, "batch with a write");
    batch_hold = 1'b0;
    wait_idle("batch with a write");

    // a refused member closes the round, and a round that took nothing frees the entry
    batch_pool = 21;
    batch_hold = 1'b1;
    begin
      pipe_op_m op;
      op = make_op(21, LREQ_WRITE, 64'h00ff_0000);
      op.install = 1'b0;
      directed_q.push_back(op);
    end
    wait_rounds(21, 1, "closed batch");
    directed_q.push_back(make_op(21, LREQ_READ, '0));
    wait_targets(21, 1, "closed batch");
    close_request = 1'b1;
    wait_rounds(21, 2, "closed batch");
    repeat (5) @(posedge clk);
    close_request = 1'b1;
    wait_idle("closed batch");
    batch_hold = 1'b0;

    // an atomic round reopens with the changed line, and a waiting atomic and read join it
    batch_pool = 22;
    batch_hold = 1'b1;
    begin
      pipe_op_m op;
      op = make_op(22, LREQ_ATOMIC, '0);
      op.install = 1'b0;
      directed_q.push_back(op);
      directed_q.push_back(make_op(22, LREQ_READ, '0));
    end
    wait_rounds(22, 1, "atomic batch");
    directed_q.push_back(make_op(22, LREQ_WRITE, 64'h00ff_00ff));
    directed_q.push_back(make_op(22, LREQ_ATOMIC, '0));
    directed_q.push_back(make_op(22, LREQ_READ, '0));
    wait_targets(22, 3, "atomic batch");
    close_request = 1'b1;
    wait_rounds(22, 2, "atomic batch");
    directed_q.push_back(make_op(22, LREQ_READ, '0));
    wait_targets(22, 1, "atomic batch");
    batch_hold = 1'b0;
    wait_idle("atomic batch");
    batch_pool = -1;
    wbb_add_percent = 10;
    mem_error_percent = 5;

    // atomics to different lines back to back
    for (int k = 0; k < 8; k++) begin
      directed_q.push_back(make_op(10 + k, LREQ_ATOMIC, '0));
    end
    wait_idle("atomics back to back");

    // all entries busy behind a stalled memory
    memory_stall = 1'b1;
    pool_size = PoolMax;
    for (int i = 0; i < PoolMax; i++) begin
      directed_q.push_back(make_op(i, (i % 3 == 0) ? LREQ_WRITE : LREQ_READ, random_mask()));
    end
    repeat (300) @(posedge clk);
    memory_stall = 1'b0;
    wait_idle("all entries busy");

    // writes to one line in consecutive cycles
    set_defaults();
    pool_size = 2;
    gen_percent = 100;
    read_percent = 10;
    full_write_percent = 0;
    bypass_percent = 100;
    run_random(1500);
    wait_idle("consecutive writes");

    // random traffic, then with heavy backpressure
    set_defaults();
    run_random(8000);
    wait_idle("random");

    set_defaults();
    pool_size = 8;
    fill_ready_percent = 20;
    rsp_ready_percent = 20;
    mem_ready_percent = 25;
    wbb_add_percent = 25;
    run_random(6000);
    wait_idle("backpressure");

    set_defaults();
    pool_size = PoolMax;
    gen_percent = 90;
    mem_latency_min = 80;
    mem_latency_max = 300;
    fill_ready_percent = 90;
    rsp_ready_percent = 90;
    mem_ready_percent = 95;
    run_random(6000);
    wait_idle("long latency");

    // reset in mid-traffic, then an access in the first cycle after it
    set_defaults();
    generate_on = 1'b1;
    repeat (700) @(posedge clk);
    generate_on = 1'b0;
    apply_reset(3);
    directed_q.push_back(make_op(6, LREQ_READ, '0));
    @(posedge clk);
    wait_idle("after reset");

    set_defaults();
    run_random(4000);
    wait_idle("final random");

    check(cov_read_merge > 0, "cover: read merge");
    check(cov_write_merge > 0, "cover: write merge");
    check(cov_full_alloc > 0, "cover: full-line write allocation");
    check(cov_no_fetch_partial > 0, "cover: partial write completed by writes");
    check(cov_wbb_wait > 0, "cover: fetch held by the write-back buffer");
    check(cov_mem_error > 0, "cover: memory error");
    check(cov_all_busy > 0, "cover: all entries busy");
    check(cov_four_targets > 0, "cover: four targets");
    check(cov_back_to_back > 0, "cover: write merges in consecutive cycles");
    check(cov_rsp_stall > 0 && cov_fill_stall > 0 && cov_req_stall > 0, "cover: backpressure");
    $display("cover: read merges %0d, write merges %0d, full writes %0d, completed by writes %0d",
             cov_read_merge, cov_write_merge, cov_full_alloc, cov_no_fetch_partial);
    $display(
        "cover: write-back waits %0d, memory errors %0d, all-busy cycles %0d, four targets %0d",
        cov_wbb_wait, cov_mem_error, cov_all_busy, cov_four_targets);
    check(cov_written_through > 0, "cover: write targets written through");
    check(cov_atomic > 0 && cov_atomic_read_after > 0 && cov_atomic_through > 0 &&
          cov_atomic_error > 0, "cover: atomics, reads behind them, written through, failed");
    $display("cover: atomics %0d, reads behind an atomic %0d, written through %0d, failed %0d",
             cov_atomic, cov_atomic_read_after, cov_atomic_through, cov_atomic_error);
    check(cov_retry > 0, "cover: fill presented again");
    check(cov_reopen >= 5 && cov_empty_round > 0 && cov_batch_close >= 3 && cov_atomic_batch > 0,
          "cover: reopened rounds, an empty round and closed rounds");
    $display("cover: reopened rounds %0d, empty rounds %0d, closed rounds %0d, atomics joined %0d",
             cov_reopen, cov_empty_round, cov_batch_close, cov_atomic_batch);
    $display("cover: back-to-back write merges %0d, written through %0d", cov_back_to_back,
             cov_written_through);
    if (errors == 0) begin
      $display("%0d cycles", cycle);
      $display("PASS %0d checks", checks);
    end else begin
      $error("FAIL %0d of %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #50_000_000;
    $error("cycle limit reached");
    $finish;
  end

endmodule
