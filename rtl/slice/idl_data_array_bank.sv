module idl_data_array_bank
  import idl_pkg::*;
  import idl_data_array_pkg::*;
#(
    parameter int unsigned SETS = 1024,
    parameter int unsigned BANK = 0,
    localparam int unsigned SetBits = $clog2(SETS),
    localparam int unsigned LineIdxW = SetBits + WAY_W - 1,
    localparam int unsigned BankLines = SETS * (NUM_WAYS + NUM_RSV_WAYS) / DA_BANKS,
    localparam int unsigned QueueCountW = $clog2(DA_QUEUE_DEPTH + 1),
    localparam int unsigned EventDepth = 4,
    localparam int unsigned EventCountW = $clog2(EventDepth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic powered,

    // command queue
    input  logic      push,
    input  da_entry_t push_entry,
    output logic      pop,

    // write-back buffer lines, for the ecc events of walk reads
    input line_status_t [WBB_ENTRIES-1:0] wbb_status,

    // issue arbitration between the banks
    output logic    issue_want,
    output da_out_t issue_outputs,
    input  logic    issue_grant,

    // move to the other bank, this bank as source
    output logic      xfer_valid,
    output line_ecc_t xfer_line,
    input  logic      xfer_take,

    // move from the other bank, this bank as destination
    input  logic      peer_xfer_valid,
    input  line_ecc_t peer_xfer_line,
    output logic      peer_xfer_take,

    // read answer in the decode cycle
    output logic       rsp_valid,
    output slice_rsp_t rsp,

    // eviction data and merge outcome
    // An atomic that writes through drives its line a fixed time after decode, and wbb_late
    // marks the cycle in which no command with eviction data may issue in either bank.
    output logic           wbb_late,
    output logic           wbb_valid,
    output wbb_data_t      wbb_data,
    output logic           merge_valid,
    output da_merge_done_t merge_done,

    // ecc events
    output logic          event_valid,
    output da_ecc_event_t event_head,
    input  logic          event_pop,

    // atomic unit, shared by the banks
    output logic         atomic_valid,
    output line_data_t   atomic_line,
    output atomic_desc_t atomic_desc,
    output line_data_t   atomic_operand,
    input  line_data_t   atomic_new_line,
    input  line_mask_t   atomic_new_mask,
    input  line_data_t   atomic_old_line
);

  typedef logic [LineIdxW-1:0] line_idx_t;

  // way bit 0 selects the bank, and the set index is narrower than set_idx_t below full size
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_idx_t line_index(set_idx_t set, way_t way);
    return {set[SetBits-1:0], way[WAY_W-1:1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the second access of a merge, an evict-write, or a move or swap inside the bank
  function automatic logic writes_later(da_op_e op, logic between_banks);
    return (op == DA_MERGE) || (op == DA_EVICT_WRITE) ||
        ((op == DA_MOVE || op == DA_SWAP) && !between_banks);
  endfunction

  function automatic line_idx_t later_line(da_op_e op, set_idx_t set, way_t way, set_idx_t move_set,
                                           way_t move_way);
    return (op == DA_MOVE || op == DA_SWAP) ? line_index(move_set, move_way) : line_index(set, way);
  endfunction

  // command queue
  da_entry_t                   head;
  logic                        queue_empty;
  // credits keep the queue from overflowing, the checker watches full and count
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        queue_full;
  logic      [QueueCountW-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  idl_fifo_ram #(
      .WIDTH($bits(da_entry_t)),
      .DEPTH(DA_QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_entry),
      .full     (queue_full),
      .pop      (pop),
      .pop_data (head),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  // walk expansion
  // A walk command stays at the head of the queue until this bank has read each of its own dirty
  // ways, one per issue, as an eviction into the write-back entry given for that way. Commands
  // behind it therefore reach the freed ways only after their old lines have been read.
  localparam logic [RSV_ROW_ENTRIES-1:0] OwnWays = RSV_ROW_ENTRIES'((BANK != 0) ? 32'haaaa : 32'h5555);
  localparam int unsigned EntryW = $clog2(RSV_ROW_ENTRIES);

  logic                       issue_fire;
  logic                       head_walk;
  logic [RSV_ROW_ENTRIES-1:0] walk_issued;
  logic [RSV_ROW_ENTRIES-1:0] walk_left;
  logic [RSV_ROW_ENTRIES-1:0] walk_pick;
  logic [         EntryW-1:0] walk_entry;
  logic                       walk_last;
  da_cmd_t                    head_cmd;

  assign head_walk = (head.cmd.op == DA_WALK);
  assign walk_left = head.cmd.walk_mask & OwnWays & ~walk_issued;
  assign walk_pick = walk_left & ~(walk_left - 1'b1);
  assign walk_last = ((walk_left & ~walk_pick) == '0);

  always_comb begin
    walk_entry = '0;
    for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
      if (walk_pick[e]) begin
        walk_entry = EntryW'(e);
      end
    end
  end

  // entry e of a reserve row sits in the set of member e[3:2], way 12 + e[1:0]
  always_comb begin
    head_cmd = head.cmd;
    if (head_walk) begin
      head_cmd.op  = DA_EVICT;
      head_cmd.wbb = head.cmd.walk_wbb[walk_entry];
      if (head.cmd.walk_rsv) begin
        head_cmd.set = (set_idx_t'(walk_entry[EntryW-1:2]) << (SetBits - 2)) | head.cmd.set;
        head_cmd.way = way_t'(NUM_WAYS) + way_t'(walk_entry[1:0]);
      end else begin
        head_cmd.way = way_t'(walk_entry);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_issued <= '0;
    end else if (issue_fire && head_walk) begin
      walk_issued <= walk_last ? '0 : (walk_issued | walk_pick);
    end
  end

  // pipeline registers
  // Stage r holds a command while the ram returns its line and the decoders run. Stage d merges,
  // drives the outputs and makes the second access.
  logic                       r_valid;
  da_cmd_t                    r_cmd;
  logic                       r_cross;
  logic                       r_walk;
  logic                       d_walk;

  logic                       d_valid;
  // the walk fields were expanded at the head
  /* verilator lint_off UNUSEDSIGNAL */
  da_cmd_t                    d_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       d_cross;
  line_data_t                 d_data;
  line_ecc_t                  d_raw;
  logic       [ECC_WORDS-1:0] d_word_corrected;
  logic       [ECC_WORDS-1:0] d_word_uncorrectable;

  // head decode
  logic                       head_cross;
  logic                       head_cross_source;
  logic                       head_reads;
  logic                       head_checked;
  line_idx_t                  head_line;

  // A swap between banks is a source and a destination in both banks: each bank reads its own
  // line, hands it over, and then waits to write the line of the other bank.
  logic head_swap;
  logic head_swap_cross;
  logic head_dest_only;

  assign head_swap = (head_cmd.op == DA_SWAP);
  assign head_cross = ((head_cmd.op == DA_MOVE) || head_swap) &&
      (head_cmd.way[0] != head_cmd.move_way[0]);
  assign head_swap_cross = head_swap && head_cross;
  assign head_dest_only = head.move_dest && !head_swap;
  assign head_cross_source = head_cross && !head_dest_only;
  assign head_reads = !head_dest_only && (head_cmd.op != DA_WRITE);
  assign head_checked = head_reads && (head_cmd.op != DA_MOVE) && !head_swap;

  always_comb begin
    if (head.move_dest) begin
      head_line = line_index(head_cmd.move_set, head_cmd.move_way);
    end else begin
      head_line = line_index(head_cmd.set, head_cmd.way);
    end
  end

  always_comb begin
    issue_outputs = '0;
    if (!head.move_dest) begin
      issue_outputs.rsp = (head_cmd.op == DA_READ) || (head_cmd.op == DA_ATOMIC);
      issue_outputs.wbb   = (head_cmd.op == DA_EVICT) || (head_cmd.op == DA_EVICT_WRITE) ||
          ((head_cmd.op == DA_MERGE) && head_cmd.through);
      issue_outputs.merge = ((head_cmd.op == DA_MERGE) || (head_cmd.op == DA_ATOMIC)) &&
          head_cmd.line_clean;
    end
  end

  // atomics in the shared unit, ATOMIC_LATENCY cycles from stage d to their write
  logic      [ATOMIC_LATENCY:1]                a_valid;
  line_idx_t [ATOMIC_LATENCY:1]                a_line;
  logic      [ATOMIC_LATENCY:1]                a_allowed;
  logic      [ATOMIC_LATENCY:1][ECC_WORDS-1:0] a_poison;
  logic      [ATOMIC_LATENCY:1]                a_through;
  logic      [ATOMIC_LATENCY:1]                a_clean;
  wbb_idx_t  [ATOMIC_LATENCY:1]                a_wbb;
  logic                                        a_writes;
  logic                                        a_line_busy;

  assign a_writes = a_valid[ATOMIC_LATENCY];
  assign wbb_late = a_valid[ATOMIC_LATENCY-2] && a_through[ATOMIC_LATENCY-2];

  // swaps
  // A swap inside the bank reads its second line in the cycle after its first, writes the
  // first line's codewords over the second in its d stage and the second's over the first one
  // cycle later. It issues only when no write of the command ahead can take the port meanwhile.
  logic      r_swap_within;
  logic      e_valid;
  line_idx_t e_line;
  line_ecc_t e_raw;
  logic      swap_wait;
  line_idx_t swap_line;
  logic      swap_write;
  logic      atomic_in_flight;

  // issue
  // The slot two cycles after a read-then-write command belongs to its write, and the slot
  // ATOMIC_LATENCY + 2 cycles after an atomic to the atomic's write. A command waits while its line
  // has a write still to come, so it never reads stale data or has its own write overtaken, and a
  // command with a second access waits when that access would meet an atomic's write.
  logic      d_writes;
  logic      r_writes;
  line_idx_t r_write_line;
  logic      r_atomic;
  logic      d_atomic;
  logic      hazard;
  logic      slot_taken;
  logic      xfer_busy;
  logic      event_room;

  assign d_writes = d_valid && writes_later(d_cmd.op, d_cross);
  assign r_writes = r_valid && writes_later(r_cmd.op, r_cross);
  assign r_write_line = later_line(r_cmd.op, r_cmd.set, r_cmd.way, r_cmd.move_set, r_cmd.move_way);
  assign r_atomic = r_valid && (r_cmd.op == DA_ATOMIC);
  assign d_atomic = d_valid && (d_cmd.op == DA_ATOMIC);

  // A move inside the bank writes a line other than the one it reads, and must not overtake an
  // atomic's write to it.
  line_idx_t head_write_line;
  line_idx_t d_line;
  logic      head_second_access;

  assign head_write_line = later_line(
      head_cmd.op, head_cmd.set, head_cmd.way, head_cmd.move_set, head_cmd.move_way
  );
  assign d_line = line_index(d_cmd.set, d_cmd.way);
  assign head_second_access = !head_dest_only && writes_later(head_cmd.op, head_cross);

  always_comb begin
    a_line_busy = 1'b0;
    for (int stage = 1; stage <= ATOMIC_LATENCY; stage++) begin
      a_line_busy |= a_valid[stage] &&
          ((a_line[stage] == head_line) || (a_line[stage] == head_write_line));
    end
    if (r_atomic) begin
      a_line_busy |= (r_write_line == head_line) || (r_write_line == head_write_line);
    end
    if (d_atomic) begin
      a_line_busy |= (d_line == head_line) || (d_line == head_write_line);
    end
  end

  assign hazard = (r_writes && (r_write_line == head_line)) || a_line_busy;
  assign slot_taken = d_writes || a_writes || (a_valid[ATOMIC_LATENCY-2] && head_second_access);

  // A swap's later accesses have no slot of their own, so it waits for every atomic ahead of it
  // to write back.
  assign r_swap_within = r_valid && (r_cmd.op == DA_SWAP) && !r_cross;
  assign swap_write = swap_wait && peer_xfer_valid && !d_writes && !a_writes;
  assign atomic_in_flight = r_atomic || d_atomic || (|a_valid);

  assign issue_want = !queue_empty && !slot_taken && !hazard && !r_swap_within && !e_valid &&
      !swap_wait && !(head_swap && !head_cross && r_writes) && !(head_swap && atomic_in_flight) &&
      !(head_cross_source && xfer_busy) && !(head_dest_only && !peer_xfer_valid) &&
      !(head_checked && !event_room);
  assign issue_fire = issue_want && issue_grant;
  assign pop = issue_fire && (!head_walk || walk_last);
  assign peer_xfer_take = (issue_fire && head_dest_only) || swap_write;

  // merge and second-access data
  logic       [ECC_WORDS-1:0] word_full;
  line_data_t                 merged_data;
  logic                       merge_replay;

  always_comb begin
    for (int word = 0; word < ECC_WORDS; word++) begin
      word_full[word] = &d_cmd.req.mask[word*(ECC_WORD_W/8)+:ECC_WORD_W/8];
    end
    for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      merged_data[byte_idx*8+:8] = d_cmd.req.mask[byte_idx] ? d_cmd.req.data[byte_idx*8+:8] :
          d_data[byte_idx*8+:8];
    end
  end

  assign merge_replay = d_cmd.line_clean && (|d_word_uncorrectable);

  // encoders, shared by the write of the head and the second access
  line_data_t                 encode_data;
  logic       [ECC_WORDS-1:0] encode_poison;
  line_ecc_t                  encoded_line;

  always_comb begin
    encode_data   = head_cmd.req.data;
    encode_poison = '0;
    if (a_writes) begin
      encode_data   = atomic_new_line;
      encode_poison = a_poison[ATOMIC_LATENCY];
    end else if (d_writes) begin
      encode_data = (d_cmd.op == DA_MERGE) ? merged_data : d_cmd.req.data;
      if (d_cmd.op == DA_MERGE) begin
        encode_poison = d_word_uncorrectable & ~word_full;
      end
    end
  end

  for (genvar word = 0; word < ECC_WORDS; word++) begin : gen_encode
    logic [ECC_CHECK_W-1:0] check;

    idl_ecc_enc u_enc (
        .data (encode_data[word*ECC_WORD_W+:ECC_WORD_W]),
        .check(check)
    );

    assign encoded_line[word*CODEWORD_W+:CODEWORD_W] = {
      check ^ (ECC_POISON & {ECC_CHECK_W{encode_poison[word]}}),
      encode_data[word*ECC_WORD_W+:ECC_WORD_W]
    };
  end

  // ram port
  logic      ram_en;
  logic      ram_we;
  line_idx_t ram_addr;
  line_ecc_t ram_wdata;
  line_ecc_t ram_rdata;

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = head_line;
    ram_wdata = encoded_line;
    if (a_writes) begin
      // an atomic that changes nothing leaves the stored codewords as they are
      ram_en   = a_allowed[ATOMIC_LATENCY] && (atomic_new_mask != '0);
      ram_we   = 1'b1;
      ram_addr = a_line[ATOMIC_LATENCY];
    end else if (d_writes) begin
      ram_en   = !((d_cmd.op == DA_MERGE) && merge_replay);
      ram_we   = 1'b1;
      ram_addr = later_line(d_cmd.op, d_cmd.set, d_cmd.way, d_cmd.move_set, d_cmd.move_way);
      if (d_cmd.op == DA_MOVE || d_cmd.op == DA_SWAP) begin
        ram_wdata = d_raw;
      end
    end else if (r_swap_within) begin
      ram_en   = 1'b1;
      ram_addr = line_index(r_cmd.move_set, r_cmd.move_way);
    end else if (e_valid) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = e_line;
      ram_wdata = e_raw;
    end else if (swap_write) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = swap_line;
      ram_wdata = peer_xfer_line;
    end else if (issue_fire) begin
      ram_en = 1'b1;
      ram_we = !head_reads;
      if (head_dest_only) begin
        ram_wdata = peer_xfer_line;
      end
    end
  end

  idl_ram_1rw #(
      .WIDTH(LINE_ECC_W),
      .DEPTH(BankLines)
  ) u_ram (
      .clk    (clk),
      .powered(powered),
      .en     (ram_en),
      .we     (ram_we),
      .addr   (ram_addr),
      .wdata  (ram_wdata),
      .rdata  (ram_rdata)
  );

  // decode
  line_ecc_t                  read_line;
  line_data_t                 read_data;
  logic       [ECC_WORDS-1:0] word_corrected;
  logic       [ECC_WORDS-1:0] word_uncorrectable;

  assign read_line = ram_rdata;

  for (genvar word = 0; word < ECC_WORDS; word++) begin : gen_decode
    idl_ecc_dec u_dec (
        .data_in      (read_line[word*CODEWORD_W+:ECC_WORD_W]),
        .check_in     (read_line[word*CODEWORD_W+ECC_WORD_W+:ECC_CHECK_W]),
        .data_out     (read_data[word*ECC_WORD_W+:ECC_WORD_W]),
        .corrected    (word_corrected[word]),
        .uncorrectable(word_uncorrectable[word])
    );
  end

  // read and atomic answers
  // An atomic answers with the line as it was before the atomic. In a clean line with an
  // uncorrectable word it gives no answer and is replayed as a miss, and in a dirty line it fails
  // when one of its own words is uncorrectable.
  logic [ECC_WORDS-1:0] r_atomic_words;
  logic                 r_atomic_replay;
  logic                 r_atomic_error;

  always_comb begin
    line_mask_t value_mask;
    value_mask = atomic_value_mask(r_cmd.req.atomic);
    for (int word = 0; word < ECC_WORDS; word++) begin
      r_atomic_words[word] = |value_mask[word*(ECC_WORD_W/8)+:ECC_WORD_W/8];
    end
  end

  assign r_atomic_replay = r_cmd.line_clean && (|word_uncorrectable);
  assign r_atomic_error = |(word_uncorrectable & r_atomic_words);

  assign rsp_valid = r_valid && ((r_cmd.op == DA_READ) || (r_atomic && !r_atomic_replay));

  always_comb begin
    rsp = '0;
    rsp.rsp.kind = r_atomic ? LRSP_ATOMIC : LRSP_READ;
    rsp.rsp.port = r_cmd.req.port;
    rsp.rsp.slot = r_cmd.req.slot;
    rsp.rsp.txn = r_cmd.req.txn;
    rsp.rsp.error = r_atomic ? r_atomic_error : (|word_uncorrectable);
    rsp.rsp.data = read_data;
    rsp.bucket = r_cmd.req.bucket;
    rsp.retire = 1'b1;
  end

  // pipeline control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      d_valid <= 1'b0;
    end else begin
      r_valid <= issue_fire && head_reads;
      d_valid <= r_valid;
    end
  end

  // pipeline payload
  always_ff @(posedge clk) begin
    if (issue_fire) begin
      r_cmd   <= head_cmd;
      r_cross <= head_cross;
      r_walk  <= head_walk;
    end
    if (r_valid) begin
      d_walk <= r_walk;
      d_cmd <= r_cmd;
      d_cross <= r_cross;
      d_data <= read_data;
      d_word_corrected <= word_corrected;
      d_word_uncorrectable <= word_uncorrectable;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid && (r_cmd.op == DA_MOVE || r_cmd.op == DA_SWAP) && !r_cross) begin
      d_raw <= read_line;
    end
  end

  // the last write of a swap inside the bank, and the wait of a swap between banks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e_valid   <= 1'b0;
      swap_wait <= 1'b0;
    end else begin
      e_valid <= d_valid && (d_cmd.op == DA_SWAP) && !d_cross;
      if (issue_fire && head_swap_cross) begin
        swap_wait <= 1'b1;
      end else if (swap_write) begin
        swap_wait <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (d_valid && (d_cmd.op == DA_SWAP) && !d_cross) begin
      e_line <= line_index(d_cmd.set, d_cmd.way);
      e_raw  <= read_line;
    end
    if (issue_fire && head_swap_cross) begin
      swap_line <= head_line;
    end
  end

  // atomic outcome, kept from the decode
  logic                 d_atomic_allowed;
  logic [ECC_WORDS-1:0] d_atomic_poison;

  always_ff @(posedge clk) begin
    if (r_atomic) begin
      d_atomic_allowed <= !r_atomic_replay && !r_atomic_error;
      d_atomic_poison  <= word_uncorrectable;
    end
  end

  // atomic through the shared unit
  assign atomic_valid   = d_atomic;
  assign atomic_line    = d_data;
  assign atomic_desc    = d_cmd.req.atomic;
  assign atomic_operand = d_cmd.req.data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= '0;
    end else begin
      a_valid <= {a_valid[ATOMIC_LATENCY-1:1], d_atomic};
    end
  end

  always_ff @(posedge clk) begin
    a_line    <= {a_line[ATOMIC_LATENCY-1:1], d_line};
    a_allowed <= {a_allowed[ATOMIC_LATENCY-1:1], d_atomic_allowed};
    a_poison  <= {a_poison[ATOMIC_LATENCY-1:1], d_atomic_poison};
    a_through <= {a_through[ATOMIC_LATENCY-1:1], d_cmd.through};
    a_clean   <= {a_clean[ATOMIC_LATENCY-1:1], d_cmd.line_clean};
    a_wbb     <= {a_wbb[ATOMIC_LATENCY-1:1], d_cmd.wbb};
  end

  // hand-over to the other bank
  line_ecc_t xfer_line_q;
  logic      xfer_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xfer_busy <= 1'b0;
      xfer_valid_q <= 1'b0;
    end else begin
      if (issue_fire && head_cross_source) begin
        xfer_busy <= 1'b1;
      end else if (xfer_take) begin
        xfer_busy <= 1'b0;
      end
      if (r_valid && (r_cmd.op == DA_MOVE || r_cmd.op == DA_SWAP) && r_cross) begin
        xfer_valid_q <= 1'b1;
      end else if (xfer_take) begin
        xfer_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid && (r_cmd.op == DA_MOVE || r_cmd.op == DA_SWAP) && r_cross) begin
      xfer_line_q <= read_line;
    end
  end

  assign xfer_valid = xfer_valid_q;
  assign xfer_line  = xfer_line_q;

  // outputs of the d stage
  logic r_checked;
  logic d_checked;

  assign r_checked = r_valid && (r_cmd.op != DA_MOVE) && (r_cmd.op != DA_SWAP);
  assign d_checked = d_valid && (d_cmd.op != DA_MOVE) && (d_cmd.op != DA_SWAP);

  // Eviction data leaves from the decode, and a merge that writes through sends its merged line.
  // An atomic that writes through sends its line from the atomic write, the whole line from a
  // dirty line and only the written bytes from a clean one. A clean line with an uncorrectable
  // word sends no byte, because memory holds the good copy and the atomic runs again as a miss.
  logic d_wbb_valid;
  logic d_merge_through;
  logic a_wbb_valid;

  assign d_merge_through = (d_cmd.op == DA_MERGE) && d_cmd.through;
  assign d_wbb_valid = d_valid && (d_cmd.op == DA_EVICT || d_cmd.op == DA_EVICT_WRITE ||
      d_merge_through);
  assign a_wbb_valid = a_writes && a_through[ATOMIC_LATENCY];
  assign wbb_valid = d_wbb_valid || a_wbb_valid;

  always_comb begin
    wbb_data.idx = d_cmd.wbb;
    wbb_data.poison = |d_word_uncorrectable;
    wbb_data.strobe = '1;
    wbb_data.data = d_data;
    if (a_wbb_valid) begin
      wbb_data.idx = a_wbb[ATOMIC_LATENCY];
      wbb_data.data = a_allowed[ATOMIC_LATENCY] ? atomic_new_line : atomic_old_line;
      if (a_clean[ATOMIC_LATENCY]) begin
        wbb_data.poison = 1'b0;
        wbb_data.strobe = a_allowed[ATOMIC_LATENCY] ? atomic_new_mask : '0;
      end else begin
        wbb_data.poison = |a_poison[ATOMIC_LATENCY];
      end
    end else if (d_merge_through) begin
      wbb_data.poison = !merge_replay && (|(d_word_uncorrectable & ~word_full));
      wbb_data.strobe = merge_replay ? '0 : '1;
      wbb_data.data = merged_data;
    end
  end

  // only a command that holds a lock reports, and it names the lock
  assign merge_valid = d_valid && ((d_cmd.op == DA_MERGE) || (d_cmd.op == DA_ATOMIC)) &&
      d_cmd.line_clean;
  assign merge_done.lock_idx = d_cmd.lock_idx;
  assign merge_done.set = d_cmd.set;
  assign merge_done.way = d_cmd.way;
  assign merge_done.uncorrectable = |d_word_uncorrectable;
  assign merge_done.replay = merge_replay;
  assign merge_done.req = d_cmd.req;

  // ecc events
  // Events queue per bank because both banks can find an error in one cycle. A checked command
  // issues only when the queue has room for its event and for those of the commands ahead of it.
  logic                            event_push;
  da_ecc_event_t                   event_new;
  logic                            event_empty;
  logic          [EventCountW-1:0] event_count;
  // the count decides the room
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            event_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign event_new.corrected = |d_word_corrected;
  assign event_new.uncorrectable = |d_word_uncorrectable;
  // an eviction reports the line it reads, not the line that replaces it
  // a walk read names its line through the write-back entry that it fills
  always_comb begin
    if (d_walk) begin
      event_new.line = wbb_status[d_cmd.wbb].line;
    end else if (d_cmd.op == DA_EVICT || d_cmd.op == DA_EVICT_WRITE) begin
      event_new.line = d_cmd.evict_line;
    end else begin
      event_new.line = d_cmd.req.line;
    end
  end
  assign event_push = d_checked && (event_new.corrected || event_new.uncorrectable);
  assign event_room = (event_count + EventCountW'(r_checked) + EventCountW'(d_checked)) <
      EventCountW'(EventDepth);

  idl_fifo #(
      .WIDTH($bits(da_ecc_event_t)),
      .DEPTH(EventDepth)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (event_push),
      .push_data(event_new),
      .full     (event_full),
      .pop      (event_pop),
      .pop_data (event_head),
      .empty    (event_empty),
      .count    (event_count)
  );

  assign event_valid = !event_empty;

endmodule
