package idl_pkg;

  // The proof of the whole top level defines IDL_FORMAL_SIZES, which shrinks the MSHR file, the
  // write-back buffer, the memory port's trackers and the hold queues to a size its solver can
  // build. The write-back buffer keeps room for the 16 evictions of a reserve row walk. Every
  // other build takes the sizes below.
`ifdef IDL_FORMAL_SIZES
  localparam bit FORMAL_SIZES = 1'b1;
`else
  localparam bit FORMAL_SIZES = 1'b0;
`endif

  // block sizes
  localparam int unsigned NUM_PORTS = 8;
  localparam int unsigned NUM_MEM_PORTS = 4;
  localparam int unsigned MAX_SLICES = 16;
  localparam int unsigned NUM_BUCKETS = 256;
  localparam int unsigned NUM_PARTITIONS = 16;
  localparam int unsigned NUM_WAYS = 12;
  localparam int unsigned NUM_RSV_WAYS = 4;
  localparam int unsigned GROUP_SETS = 4;
  localparam int unsigned RSV_ROW_ENTRIES = GROUP_SETS * NUM_RSV_WAYS;
  localparam int unsigned MSHR_ENTRIES = FORMAL_SIZES ? 8 : 48;
  localparam int unsigned MSHR_TARGETS = 4;
  localparam int unsigned WBB_ENTRIES = FORMAL_SIZES ? 24 : 32;
  localparam int unsigned WBB_WALK_CAP = FORMAL_SIZES ? 16 : 24;
  localparam int unsigned MAX_HOLD_QUEUES = 4;
  localparam int unsigned HOLD_QUEUE_DEPTH = FORMAL_SIZES ? 4 : 16;

  // address and data widths
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - OFFSET_W;
  localparam int unsigned LINE_W = LINE_BYTES * 8;
  localparam int unsigned UP_DATA_W = 256;
  localparam int unsigned UP_STRB_W = UP_DATA_W / 8;
  localparam int unsigned MEM_DATA_W = LINE_W;
  localparam int unsigned MEM_STRB_W = LINE_BYTES;
  localparam int unsigned ECC_WORD_W = 64;
  localparam int unsigned ECC_CHECK_W = 8;
  localparam int unsigned ECC_WORDS = LINE_W / ECC_WORD_W;
  localparam int unsigned LINE_ECC_W = LINE_W + ECC_WORDS * ECC_CHECK_W;

  // upstream AXI
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned AXI_ATOP_W = 6;
  localparam int unsigned PART_W = 4;
  localparam int unsigned RD_TXNS = 64;
  localparam int unsigned WR_TXNS = 64;
  localparam int unsigned RDB_SLOTS = 64;
  localparam int unsigned RD_TXN_W = $clog2(RD_TXNS);
  localparam int unsigned WR_TXN_W = $clog2(WR_TXNS);
  localparam int unsigned RDB_SLOT_W = $clog2(RDB_SLOTS);

  // downstream AXI
  localparam int unsigned MEM_ID_W = 8;
  // The layout and gate-level builds of the memory port may set fewer trackers per port, to keep
  // their netlists small, and the proof build keeps four. The product keeps 256.
`ifdef IDL_MEM_TRACKERS
  localparam int unsigned MEM_TRACKERS = `IDL_MEM_TRACKERS;
`else
  localparam int unsigned MEM_TRACKERS = FORMAL_SIZES ? 4 : 256;
`endif
  localparam int unsigned MEM_RSV_TRACKERS_MAX = FORMAL_SIZES ? 2 : MEM_TRACKERS * 3 / 4;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // derived indices
  localparam int unsigned PORT_W = $clog2(NUM_PORTS);
  localparam int unsigned MEM_PORT_W = $clog2(NUM_MEM_PORTS);
  localparam int unsigned SLICE_W = $clog2(MAX_SLICES);
  localparam int unsigned BUCKET_W = $clog2(NUM_BUCKETS);
  localparam int unsigned WAY_W = $clog2(NUM_WAYS + NUM_RSV_WAYS);
  localparam int unsigned MSHR_IDX_W = $clog2(MSHR_ENTRIES);
  localparam int unsigned WBB_IDX_W = $clog2(WBB_ENTRIES);
  localparam int unsigned PLRU_W = NUM_WAYS - 1;
  localparam int unsigned RSV_PLRU_W = RSV_ROW_ENTRIES - 1;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [LINE_W-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [LINE_ECC_W-1:0] line_ecc_t;
  typedef logic [PORT_W-1:0] port_idx_t;
  typedef logic [MEM_PORT_W-1:0] mem_port_idx_t;
  typedef logic [SLICE_W-1:0] slice_idx_t;
  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [RDB_SLOT_W-1:0] rdb_slot_t;
  typedef logic [WR_TXN_W-1:0] wr_txn_t;
  typedef logic [MSHR_IDX_W-1:0] mshr_idx_t;
  typedef logic [WBB_IDX_W-1:0] wbb_idx_t;
  typedef logic [NUM_WAYS-1:0] way_mask_t;
  typedef logic [WAY_W-1:0] way_t;

  // AXI encodings
  typedef enum logic [AXI_BURST_W-1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10,
    BURST_RSVD  = 2'b11
  } axi_burst_e;

  typedef enum logic [AXI_RESP_W-1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // AWATOP[5:4]
  localparam logic [1:0] ATOP_STORE = 2'b01;
  localparam logic [1:0] ATOP_LOAD = 2'b10;
  localparam logic [AXI_ATOP_W-1:0] ATOP_SWAP = 6'b110000;
  localparam logic [AXI_ATOP_W-1:0] ATOP_COMPARE = 6'b110001;

  // AWATOP[2:0] arithmetic operation of store and load
  typedef enum logic [2:0] {
    AOP_ADD  = 3'd0,
    AOP_CLR  = 3'd1,
    AOP_EOR  = 3'd2,
    AOP_SET  = 3'd3,
    AOP_SMAX = 3'd4,
    AOP_SMIN = 3'd5,
    AOP_UMAX = 3'd6,
    AOP_UMIN = 3'd7
  } atomic_op_e;

  // line request opcode
  typedef enum logic [1:0] {
    LREQ_READ   = 2'd0,
    LREQ_WRITE  = 2'd1,
    LREQ_ATOMIC = 2'd2
  } lreq_op_e;

  // atomic descriptor carried with an atomic line request
  typedef struct packed {
    logic [AXI_ATOP_W-1:0] atop;
    logic [AXI_SIZE_W-1:0] size;
    logic [OFFSET_W-1:0] offset;
  } atomic_desc_t;

  // ingress to slice, one line
  typedef struct packed {
    lreq_op_e op;
    line_addr_t line;
    port_idx_t port;
    rdb_slot_t slot;
    wr_txn_t txn;
    part_t part;
    bucket_t bucket;
    atomic_desc_t atomic;
    line_mask_t mask;
    line_data_t data;
  } line_req_t;

  // line response kinds
  typedef enum logic [1:0] {
    LRSP_READ   = 2'd0,
    LRSP_WRITE  = 2'd1,
    LRSP_ATOMIC = 2'd2
  } lrsp_kind_e;

  // slice to ingress, one line
  typedef struct packed {
    lrsp_kind_e kind;
    port_idx_t port;
    rdb_slot_t slot;
    wr_txn_t txn;
    logic error;
    line_data_t data;
  } line_rsp_t;

  // retirement report, one per slice per cycle
  localparam int unsigned RETIRE_COUNT_W = 3;

  typedef struct packed {
    bucket_t bucket;
    logic [RETIRE_COUNT_W-1:0] count;
  } retire_t;

  // slice to memory port
  typedef enum logic {
    MREQ_READ  = 1'b0,
    MREQ_WRITE = 1'b1
  } mreq_op_e;

  typedef struct packed {
    mreq_op_e op;
    line_addr_t line;
    mshr_idx_t mshr;
    logic poison;
    line_mask_t strobe;
    line_data_t data;
  } mem_req_t;

  // memory port to slice, read data of one fill
  typedef struct packed {
    mshr_idx_t mshr;
    logic error;
    line_data_t data;
  } mem_rsp_t;

  // bucket states
  typedef enum logic [1:0] {
    BKT_NORMAL   = 2'd0,
    BKT_DRAINING = 2'd1,
    BKT_HELD     = 2'd2
  } bucket_state_e;

  // walker operations
  typedef enum logic [2:0] {
    WALK_INIT        = 3'd0,
    WALK_CLEAN       = 3'd1,
    WALK_CLEAN_INV   = 3'd2,
    WALK_RSV_DISABLE = 3'd3
  } walk_op_e;

  typedef enum logic [1:0] {
    WFILT_ALL    = 2'd0,
    WFILT_RANGE  = 2'd1,
    WFILT_BUCKET = 2'd2
  } walk_filter_e;

  // handoff commands to the bucket map
  typedef enum logic [1:0] {
    BCMD_DRAIN       = 2'd0,
    BCMD_DRAIN_SLICE = 2'd1,
    BCMD_HOLD        = 2'd2
  } bucket_cmd_e;

  // firmware reconfiguration commands
  typedef enum logic [1:0] {
    RCMD_POWER_DOWN = 2'd0,
    RCMD_POWER_UP   = 2'd1,
    RCMD_MOVE       = 2'd2
  } reconfig_cmd_e;

  // running sequence
  typedef enum logic [1:0] {
    SEQ_NONE       = 2'd0,
    SEQ_POWER_DOWN = 2'd1,
    SEQ_POWER_UP   = 2'd2,
    SEQ_MOVE       = 2'd3
  } seq_kind_e;

  // reconfiguration register widths
  localparam int unsigned STEAL_W = 4;
  localparam int unsigned PCT_W = 8;
  localparam int unsigned HYST_W = 4;
  localparam int unsigned PERIOD_W = 32;
  localparam int unsigned USAGE_W = 32;

  // slice event pulses, also the order of the per-slice counters
  typedef enum logic [3:0] {
    EVT_ACCESS       = 4'd0,
    EVT_DIRECT_HIT   = 4'd1,
    EVT_INDIRECT_HIT = 4'd2,
    EVT_MISS         = 4'd3,
    EVT_EVICT        = 4'd4,
    EVT_WRITEBACK    = 4'd5,
    EVT_ECC_CORR     = 4'd6,
    EVT_ECC_UNCORR   = 4'd7,
    EVT_SWAP         = 4'd8,
    EVT_MOVE         = 4'd9
  } slice_event_e;

  localparam int unsigned NUM_EVENTS = 10;


  // slice internals
  localparam int unsigned SET_IDX_W = 10;
  localparam int unsigned DA_BANKS = 2;
  localparam int unsigned DA_QUEUE_DEPTH = 8;

  typedef logic [SET_IDX_W-1:0] set_idx_t;

  // tag pipeline sources, highest priority first
  typedef enum logic [2:0] {
    PSRC_ECC    = 3'd0,
    PSRC_FILL   = 3'd1,
    PSRC_REPLAY = 3'd2,
    PSRC_WALK   = 3'd3,
    PSRC_NEW    = 3'd4,
    PSRC_SWAP   = 3'd5
  } pipe_src_e;

  // response inside the slice, with what its departure retires
  typedef struct packed {
    line_rsp_t rsp;
    bucket_t bucket;
    logic retire;
  } slice_rsp_t;

  // data array commands
  // A merge or atomic on a clean line holds the ECC lock lock_idx of the tag pipeline's lock table
  // until the bank reports its merge outcome, which names that lock. No other command reports.
  localparam int unsigned LOCK_IDX_W = 2;

  typedef enum logic [3:0] {
    DA_READ        = 4'd0,
    DA_WRITE       = 4'd1,
    DA_MERGE       = 4'd2,
    DA_EVICT       = 4'd3,
    DA_EVICT_WRITE = 4'd4,
    DA_MOVE        = 4'd5,
    DA_ATOMIC      = 4'd6,
    DA_SWAP        = 4'd7,
    DA_WALK        = 4'd8
  } da_op_e;

  // A walker slot sends one DA_WALK for its set or reserve row. Each bank reads the dirty ways of
  // its own in walk_mask (ways of the set, or entries of the group's row when walk_rsv is set) into
  // the write-back entries given in walk_wbb.
  typedef wbb_idx_t [RSV_ROW_ENTRIES-1:0] walk_wbb_t;

  typedef struct packed {
    da_op_e op;
    set_idx_t set;
    way_t way;
    set_idx_t move_set;
    way_t move_way;
    logic line_clean;
    logic [LOCK_IDX_W-1:0] lock_idx;
    // a merge or atomic that also reads its changed line out to the write-back buffer
    logic through;
    wbb_idx_t wbb;
    line_addr_t evict_line;
    logic walk_rsv;
    logic [RSV_ROW_ENTRIES-1:0] walk_mask;
    walk_wbb_t walk_wbb;
    line_req_t req;
  } da_cmd_t;

  // merge outcome of a DA_MERGE or DA_ATOMIC on a clean line
  typedef struct packed {
    logic [LOCK_IDX_W-1:0] lock_idx;
    set_idx_t set;
    way_t way;
    logic uncorrectable;
    logic replay;
    line_req_t req;
  } da_merge_done_t;

  // write-back data from the array
  typedef struct packed {
    wbb_idx_t idx;
    logic poison;
    line_mask_t strobe;
    line_data_t data;
  } wbb_data_t;

  // write-back buffer allocation at stage 5
  typedef struct packed {
    line_addr_t line;
    logic data_valid;
    logic poison;
    logic writeback;
    bucket_t bucket;
    logic [RETIRE_COUNT_W-1:0] retire_count;
    line_mask_t strobe;
    line_data_t data;
  } wbb_alloc_t;

  typedef struct packed {
    logic valid;
    line_addr_t line;
  } line_status_t;

  // MSHR allocation or merge at stage 5
  typedef struct packed {
    logic alloc;
    mshr_idx_t idx;
    logic install;
    line_req_t req;
  } mshr_cmd_t;

  typedef struct packed {
    logic valid;
    line_addr_t line;
    logic read_merge_ok;
    logic write_merge_ok;
  } mshr_status_t;

  // fill entering the tag pipeline
  typedef struct packed {
    mshr_idx_t idx;
    line_addr_t line;
    part_t part;
    bucket_t bucket;
    logic dirty;
    logic error;
    line_mask_t mask;
    line_data_t data;
  } fill_t;

  // walker slot entering the tag pipeline
  typedef struct packed {
    walk_op_e op;
    set_idx_t set;
    logic rsv_row;
    walk_filter_e filter;
  } walk_slot_t;

  // line address fields
  // these helpers read only some bits of the line address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bucket_t bucket_of(line_addr_t line);
    logic [47:0] padded;
    bucket_t folded;
    padded = 48'(line);
    folded = '0;
    for (int chunk = 0; chunk < 6; chunk++) begin
      folded ^= padded[chunk*8+:8];
    end
    return folded;
  endfunction

  function automatic mem_port_idx_t mem_port_of(line_addr_t line);
    return line[1:0] ^ line[13:12];
  endfunction

  // write ID of a line: the XOR of the five bytes of byte address bits [47:8]
  function automatic logic [MEM_ID_W-1:0] mem_write_id(line_addr_t line);
    logic [MEM_ID_W-1:0] id;
    id = '0;
    for (int b = 0; b < 5; b++) begin
      id = id ^ line[2+8*b+:8];
    end
    return id;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // tree pseudo-LRU over 12 ways
  // node 0 splits 0-5 / 6-11, nodes 1 and 2 split each half in threes,
  // nodes 3/5/7/9 take the first way of a three against the other two,
  // nodes 4/6/8/10 split the remaining pair; a bit of 0 points left
  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] bits, logic [3:0] way);
    logic [PLRU_W-1:0] next;
    logic [1:0] three;
    logic [1:0] member;
    next = bits;
    if (way < 4'd3) begin
      three = 2'd0;
    end else if (way < 4'd6) begin
      three = 2'd1;
    end else if (way < 4'd9) begin
      three = 2'd2;
    end else begin
      three = 2'd3;
    end
    member = 2'(way - 4'(three) * 4'd3);
    next[0] = (way < 6);
    if (way < 6) begin
      next[1] = (three == 0);
    end else begin
      next[2] = (three == 2);
    end
    next[3+2*three] = (member == 0);
    if (member != 0) begin
      next[4+2*three] = (member == 1);
    end
    return next;
  endfunction

  function automatic logic [3:0] plru_victim(logic [PLRU_W-1:0] bits, way_mask_t allowed);
    logic left_ok;
    logic right_ok;
    logic half;
    logic [1:0] three;
    logic [3:0] base;
    logic [2:0] trio;
    left_ok = |allowed[5:0];
    right_ok = |allowed[11:6];
    half = right_ok && (bits[0] || !left_ok);
    if (!half) begin
      left_ok = |allowed[2:0];
      right_ok = |allowed[5:3];
      three = {1'b0, right_ok && (bits[1] || !left_ok)};
    end else begin
      left_ok = |allowed[8:6];
      right_ok = |allowed[11:9];
      three = {1'b1, right_ok && (bits[2] || !left_ok)};
    end
    base = 4'(three) * 4'd3;
    trio = allowed[base+:3];
    if (trio[0] && (!bits[3+2*three] || !(|trio[2:1]))) begin
      return base;
    end
    if (trio[1] && (!bits[4+2*three] || !trio[2])) begin
      return base + 4'd1;
    end
    return base + 4'd2;
  endfunction

  // atomic unit
  // cycles from an operation entering the atomic unit to its new line
  localparam int unsigned ATOMIC_LATENCY = 3;

  // AtomicCompare works on the half of its container that the address points at
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AXI_SIZE_W-1:0] atomic_value_size(atomic_desc_t desc);
    return (desc.atop == ATOP_COMPARE) ? desc.size - AXI_SIZE_W'(1) : desc.size;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // bytes of the line that an atomic reads and can write
  function automatic line_mask_t atomic_value_mask(atomic_desc_t desc);
    line_mask_t mask;
    logic [AXI_SIZE_W-1:0] value_size;
    logic [OFFSET_W-1:0] distance;
    value_size = atomic_value_size(desc);
    for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      distance = OFFSET_W'(byte_idx) ^ desc.offset;
      mask[byte_idx] = (distance >> value_size) == '0;
    end
    return mask;
  endfunction

endpackage
