module tb_data_array;
  import idl_pkg::*;

  localparam int unsigned SETS = 16;
  localparam int unsigned WAYS = NUM_WAYS + NUM_RSV_WAYS;
  localparam int unsigned WORDS = ECC_WORDS;
  localparam int unsigned CODE_BITS = ECC_WORD_W + ECC_CHECK_W;
  localparam int unsigned WORD_BYTES = ECC_WORD_W / 8;
  localparam int unsigned RANDOM_COMMANDS = 12000;
  localparam int unsigned AFTER_RESET_COMMANDS = 3000;
  localparam int unsigned INJECT_EVERY = 400;
  localparam int unsigned ECC_WORDS_TRIED = 300;
  localparam int unsigned ECC_WORDS_ALL_DOUBLES = 12;
  localparam int unsigned READ_LATENCY_LIMIT = 3;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  // clock, reset, bookkeeping
  logic clk;
  logic rst_n;
  logic powered;
  int unsigned cycle;
  int unsigned checks;
  int unsigned failures;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // design under test
  idl_da_cmd_if cmd_if ();
  idl_slice_rsp_if rsp_if ();
  idl_wbb_data_if wbb_if ();
  idl_da_merge_if merge_if ();

  logic ecc_corrected;
  logic ecc_uncorrectable;
  line_addr_t ecc_line;
  line_status_t [WBB_ENTRIES-1:0] wbb_status;

  idl_data_array #(
      .SETS(SETS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .powered          (powered),
      .cmd_if           (cmd_if),
      .rsp_if           (rsp_if),
      .wbb_if           (wbb_if),
      .merge_if         (merge_if),
      .wbb_status       (wbb_status),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .ecc_line         (ecc_line)
  );

  // encoder and decoder on their own
  logic [ECC_WORD_W-1:0] enc_data;
  logic [ECC_CHECK_W-1:0] enc_check;
  logic [ECC_WORD_W-1:0] dec_data_in;
  logic [ECC_CHECK_W-1:0] dec_check_in;
  logic [ECC_WORD_W-1:0] dec_data_out;
  logic dec_corrected;
  logic dec_uncorrectable;

  idl_ecc_enc u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  idl_ecc_dec u_dec (
      .data_in      (dec_data_in),
      .check_in     (dec_check_in),
      .data_out     (dec_data_out),
      .corrected    (dec_corrected),
      .uncorrectable(dec_uncorrectable)
  );

  task automatic decode(input logic [CODE_BITS-1:0] codeword);
    dec_data_in  = codeword[ECC_WORD_W-1:0];
    dec_check_in = codeword[CODE_BITS-1:ECC_WORD_W];
    #1;
  endtask

  task automatic ecc_word_test(input logic [ECC_WORD_W-1:0] word, input bit all_doubles);
    logic [CODE_BITS-1:0] codeword;
    logic [CODE_BITS-1:0] flip;
    int unsigned bit_a;
    int unsigned bit_b;
    enc_data = word;
    #1;
    codeword = {enc_check, word};

    decode(codeword);
    check(dec_data_out == word && !dec_corrected && !dec_uncorrectable, $sformatf(
          "ecc clean word %h misdecoded", word));

    for (int flip_bit = 0; flip_bit < CODE_BITS; flip_bit++) begin
      flip = '0;
      flip[flip_bit] = 1'b1;
      decode(codeword ^ flip);
      check(dec_data_out == word && dec_corrected && !dec_uncorrectable, $sformatf(
            "ecc word %h bit %0d not corrected", word, flip_bit));
    end

    if (all_doubles) begin
      for (int first = 0; first < CODE_BITS; first++) begin
        for (int second = first + 1; second < CODE_BITS; second++) begin
          flip = '0;
          flip[first] = 1'b1;
          flip[second] = 1'b1;
          decode(codeword ^ flip);
          check(dec_uncorrectable && !dec_corrected, $sformatf(
                "ecc word %h bits %0d,%0d not detected", word, first, second));
        end
      end
    end else begin
      for (int trial = 0; trial < 40; trial++) begin
        bit_a = $urandom_range(CODE_BITS - 1);
        do bit_b = $urandom_range(CODE_BITS - 1); while (bit_b == bit_a);
        flip = '0;
        flip[bit_a] = 1'b1;
        flip[bit_b] = 1'b1;
        decode(codeword ^ flip);
        check(dec_uncorrectable && !dec_corrected, $sformatf(
              "ecc word %h bits %0d,%0d not detected", word, bit_a, bit_b));
      end
    end

    // poison pattern
    decode({enc_check ^ idl_data_array_pkg::ECC_POISON, word});
    check(dec_uncorrectable && !dec_corrected, $sformatf("ecc poisoned word %h not flagged", word));
  endtask

  task automatic ecc_test();
    logic [ECC_WORD_W-1:0] word;
    for (int unsigned index = 0; index < ECC_WORDS_TRIED; index++) begin
      case (index)
        0: word = '0;
        1: word = '1;
        2: word = {(ECC_WORD_W / 2) {2'b10}};
        default: word = {$urandom, $urandom};
      endcase
      ecc_word_test(word, index < ECC_WORDS_ALL_DOUBLES);
    end
  endtask

  // reference model of the stored lines, without ecc
  // A word is uncorrectable when it carries two flipped bits or was rewritten as poisoned, and
  // corrected when it carries exactly one flip. The testbench never lets a word collect more.
  logic [LINE_W-1:0] model_data[SETS][WAYS];
  logic [WORDS-1:0] model_poison[SETS][WAYS];
  logic [CODE_BITS-1:0] model_flips[SETS][WAYS][WORDS];

  function automatic logic [WORDS-1:0] model_uncorrectable(int set, int way);
    logic [WORDS-1:0] result;
    for (int word = 0; word < WORDS; word++) begin
      result[word] = model_poison[set][way][word] || ($countones(model_flips[set][way][word]) >= 2);
    end
    return result;
  endfunction

  function automatic logic [WORDS-1:0] model_corrected(int set, int way);
    logic [WORDS-1:0] result;
    for (int word = 0; word < WORDS; word++) begin
      result[word] = !model_poison[set][way][word] &&
          ($countones(model_flips[set][way][word]) == 1);
    end
    return result;
  endfunction

  function automatic void model_write(int set, int way, logic [LINE_W-1:0] data);
    model_data[set][way]   = data;
    model_poison[set][way] = '0;
    for (int word = 0; word < WORDS; word++) begin
      model_flips[set][way][word] = '0;
    end
  endfunction

  // expectations, per bank in command order
  typedef struct {
    int unsigned id;
    logic atomic;
    logic [LINE_W-1:0] data;
    logic [WORDS-1:0] unknown;
    logic error;
    wr_txn_t txn;
    bucket_t bucket;
    int unsigned sent;
  } exp_read_t;

  typedef struct {
    wbb_idx_t idx;
    logic [LINE_W-1:0] data;
    logic [WORDS-1:0] unknown;
    logic poison;
    line_mask_t strobe;
  } exp_wbb_t;

  // only a merge or atomic on a clean line holds a lock and reports, naming its lock
  typedef struct {
    logic [LOCK_IDX_W-1:0] lock_idx;
    set_idx_t set;
    way_t way;
    logic uncorrectable;
    logic replay;
    line_req_t req;
  } exp_merge_t;

  typedef struct {
    logic corrected;
    logic uncorrectable;
    line_addr_t line;
  } exp_event_t;

  exp_read_t exp_read[DA_BANKS][$];
  exp_wbb_t exp_wbb[DA_BANKS][$];
  // an atomic's write-through leaves after the evictions issued just behind it
  exp_wbb_t exp_late[DA_BANKS][$];
  exp_merge_t exp_merge[DA_BANKS][$];
  exp_event_t exp_event[DA_BANKS][$];

  // coverage of the checked cases
  int unsigned seen_corrected_events;
  int unsigned seen_lockless;
  int unsigned seen_lock_reports;
  int unsigned seen_uncorrectable_events;
  int unsigned seen_read_errors;
  int unsigned seen_replays;
  int unsigned seen_dirty_poison;
  int unsigned seen_wbb_poison;
  int unsigned seen_moves_within;
  int unsigned seen_moves_between;
  int unsigned seen_swaps_within;
  int unsigned seen_swaps_between;
  int unsigned seen_same_line_pairs;
  int unsigned seen_held_answers;
  int unsigned seen_bank_waits;
  int unsigned max_read_latency;
  int unsigned last_read_latency;
  int unsigned seen_atomic_answers;
  int unsigned seen_atomic_replays;
  int unsigned seen_atomic_errors;
  int unsigned seen_atomic_dirty_poison;
  int unsigned seen_atomic_unchanged;
  int unsigned seen_atomic_back_to_back;
  int unsigned seen_merge_through;
  int unsigned seen_merge_through_poison;
  int unsigned seen_atomic_through_dirty;
  int unsigned seen_atomic_through_clean;
  int unsigned seen_atomic_through_none;
  int unsigned seen_late_overtaken;
  int unsigned seen_walks_normal;
  int unsigned seen_walks_reserve;
  int unsigned seen_walk_lines;

  // command driver, runs on the falling edge
  int credits[DA_BANKS];
  int unsigned next_read_id;
  int unsigned next_wbb;
  set_idx_t last_set;
  way_t last_way;

  function automatic logic words_equal(logic [LINE_W-1:0] got, logic [LINE_W-1:0] expected,
                                       logic [WORDS-1:0] unknown);
    for (int word = 0; word < WORDS; word++) begin
      if (!unknown[word] && got[word*ECC_WORD_W+:ECC_WORD_W] !=
          expected[word*ECC_WORD_W+:ECC_WORD_W]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void expect_event(int bank, logic [WORDS-1:0] corrected,
                                       logic [WORDS-1:0] uncorrectable, line_addr_t line);
    exp_event_t entry;
    if (corrected != '0 || uncorrectable != '0) begin
      entry.corrected = |corrected;
      entry.uncorrectable = |uncorrectable;
      entry.line = line;
      exp_event[bank].push_back(entry);
    end
  endfunction

  task automatic model_apply(input da_cmd_t cmd);
    int bank;
    int set;
    int way;
    logic [WORDS-1:0] uncorrectable;
    logic [WORDS-1:0] corrected;
    exp_read_t read_entry;
    exp_wbb_t wbb_entry;
    exp_merge_t merge_entry;
    logic [LINE_W-1:0] merged;
    logic full;

    bank = int'(cmd.way[0]);
    set = int'(cmd.set);
    way = int'(cmd.way);
    uncorrectable = model_uncorrectable(set, way);
    corrected = model_corrected(set, way);
    if (cmd.set == last_set && cmd.way == last_way) begin
      seen_same_line_pairs++;
    end
    last_set = cmd.set;
    last_way = cmd.way;

    case (cmd.op)
      DA_READ: begin
        read_entry.id = {cmd.req.port, cmd.req.slot};
        read_entry.atomic = 1'b0;
        read_entry.data = model_data[set][way];
        read_entry.unknown = uncorrectable;
        read_entry.error = |uncorrectable;
        read_entry.txn = cmd.req.txn;
        read_entry.bucket = cmd.req.bucket;
        read_entry.sent = cycle + 1;
        exp_read[bank].push_back(read_entry);
        expect_event(bank, corrected, uncorrectable, cmd.req.line);
      end
      DA_WRITE: model_write(set, way, cmd.req.data);
      DA_MERGE: begin
        merge_entry.lock_idx = cmd.lock_idx;
        merge_entry.set = cmd.set;
        merge_entry.way = cmd.way;
        merge_entry.uncorrectable = |uncorrectable;
        merge_entry.replay = cmd.line_clean && (|uncorrectable);
        merge_entry.req = cmd.req;
        if (cmd.line_clean) begin
          exp_merge[bank].push_back(merge_entry);
        end else begin
          seen_lockless++;
        end
        expect_event(bank, corrected, uncorrectable, cmd.req.line);
        // a write-through merge sends the merged line, or no byte when the merge replays
        wbb_entry.idx = cmd.wbb;
        wbb_entry.data = '0;
        wbb_entry.unknown = '1;
        wbb_entry.poison = 1'b0;
        wbb_entry.strobe = '0;
        if (!merge_entry.replay) begin
          merged = model_data[set][way];
          for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
            if (cmd.req.mask[byte_idx]) begin
              merged[byte_idx*8+:8] = cmd.req.data[byte_idx*8+:8];
            end
          end
          model_data[set][way] = merged;
          wbb_entry.data = merged;
          wbb_entry.unknown = '0;
          wbb_entry.strobe = '1;
          for (int word = 0; word < WORDS; word++) begin
            full = &cmd.req.mask[word*WORD_BYTES+:WORD_BYTES];
            model_poison[set][way][word] = uncorrectable[word] && !full;
            model_flips[set][way][word] = '0;
            wbb_entry.unknown[word] = uncorrectable[word] && !full;
            if (uncorrectable[word] && !full) begin
              seen_dirty_poison++;
              wbb_entry.poison = 1'b1;
            end
          end
        end
        if (cmd.through) begin
          seen_merge_through++;
          seen_merge_through_poison += int'(wbb_entry.poison);
          exp_wbb[bank].push_back(wbb_entry);
        end
      end
      DA_ATOMIC: begin
        // A clean line with an uncorrectable word is refetched instead, and a dirty line fails
        // the atomic when one of its own words is uncorrectable.
        merge_entry.lock_idx = cmd.lock_idx;
        merge_entry.set = cmd.set;
        merge_entry.way = cmd.way;
        merge_entry.uncorrectable = |uncorrectable;
        merge_entry.replay = cmd.line_clean && (|uncorrectable);
        merge_entry.req = cmd.req;
        if (cmd.line_clean) begin
          exp_merge[bank].push_back(merge_entry);
        end else begin
          seen_lockless++;
        end
        expect_event(bank, corrected, uncorrectable, cmd.req.line);
        wbb_entry.idx = cmd.wbb;
        wbb_entry.data = '0;
        wbb_entry.unknown = '1;
        wbb_entry.poison = 1'b0;
        wbb_entry.strobe = '0;
        if (!merge_entry.replay) begin
          model_atomic(cmd, uncorrectable, read_entry, wbb_entry);
          exp_read[bank].push_back(read_entry);
        end
        if (cmd.through) begin
          if (merge_entry.replay || wbb_entry.strobe == '0) begin
            seen_atomic_through_none++;
          end else if (cmd.line_clean) begin
            seen_atomic_through_clean++;
          end else begin
            seen_atomic_through_dirty++;
          end
          exp_late[bank].push_back(wbb_entry);
        end
      end
      DA_EVICT, DA_EVICT_WRITE: begin
        wbb_entry.idx = cmd.wbb;
        wbb_entry.data = model_data[set][way];
        wbb_entry.unknown = uncorrectable;
        wbb_entry.poison = |uncorrectable;
        wbb_entry.strobe = '1;
        exp_wbb[bank].push_back(wbb_entry);
        expect_event(bank, corrected, uncorrectable, cmd.evict_line);
        if (cmd.op == DA_EVICT_WRITE) begin
          model_write(set, way, cmd.req.data);
        end
      end
      DA_MOVE: begin
        if (cmd.way[0] == cmd.move_way[0]) begin
          seen_moves_within++;
        end else begin
          seen_moves_between++;
        end
        model_data[cmd.move_set][cmd.move_way]   = model_data[set][way];
        model_poison[cmd.move_set][cmd.move_way] = model_poison[set][way];
        for (int word = 0; word < WORDS; word++) begin
          model_flips[cmd.move_set][cmd.move_way][word] = model_flips[set][way][word];
        end
      end
      DA_SWAP: begin
        line_data_t data;
        logic [WORDS-1:0] poison;
        logic [CODE_BITS-1:0] flips[WORDS];
        if (cmd.way[0] == cmd.move_way[0]) begin
          seen_swaps_within++;
        end else begin
          seen_swaps_between++;
        end
        data = model_data[cmd.move_set][cmd.move_way];
        poison = model_poison[cmd.move_set][cmd.move_way];
        for (int word = 0; word < WORDS; word++) begin
          flips[word] = model_flips[cmd.move_set][cmd.move_way][word];
        end
        model_data[cmd.move_set][cmd.move_way]   = model_data[set][way];
        model_poison[cmd.move_set][cmd.move_way] = model_poison[set][way];
        for (int word = 0; word < WORDS; word++) begin
          model_flips[cmd.move_set][cmd.move_way][word] = model_flips[set][way][word];
        end
        model_data[set][way] = data;
        model_poison[set][way] = poison;
        for (int word = 0; word < WORDS; word++) begin
          model_flips[set][way][word] = flips[word];
        end
      end
      // Each bank reads its own dirty ways of the walk in way order, from the array as it stands
      // at the walk's place among the bank's commands.
      DA_WALK: begin
        for (int walk_bank = 0; walk_bank < DA_BANKS; walk_bank++) begin
          for (int entry = 0; entry < RSV_ROW_ENTRIES; entry++) begin
            if (cmd.walk_mask[entry] && (entry % DA_BANKS == walk_bank)) begin
              int walk_set;
              int walk_way;
              line_addr_t walk_line;
              walk_set = cmd.walk_rsv ? ((entry / GROUP_SETS) * (SETS / GROUP_SETS)) | int'(cmd.set) :
                  int'(cmd.set);
              walk_way = cmd.walk_rsv ? NUM_WAYS + entry % NUM_RSV_WAYS : entry;
              check(walk_way % DA_BANKS == walk_bank, "testbench walk way in the wrong bank");
              walk_line = {32'($urandom), 10'(walk_set)};
              wbb_status[cmd.walk_wbb[entry]].valid = 1'b1;
              wbb_status[cmd.walk_wbb[entry]].line = walk_line;
              wbb_entry.idx = cmd.walk_wbb[entry];
              wbb_entry.data = model_data[walk_set][walk_way];
              wbb_entry.unknown = model_uncorrectable(walk_set, walk_way);
              wbb_entry.poison = |wbb_entry.unknown;
              wbb_entry.strobe = '1;
              exp_wbb[walk_bank].push_back(wbb_entry);
              expect_event(walk_bank, model_corrected(walk_set, walk_way), wbb_entry.unknown,
                           walk_line);
              seen_walk_lines++;
            end
          end
        end
        if (cmd.walk_rsv) begin
          seen_walks_reserve++;
        end else begin
          seen_walks_normal++;
        end
      end
      default:  check(1'b0, "testbench built an illegal command");
    endcase
  endtask

  // words holding the bytes that an atomic reads and can write
  function automatic logic [WORDS-1:0] atomic_words(atomic_desc_t desc);
    int value_bytes;
    logic [WORDS-1:0] words;
    value_bytes = (desc.atop == ATOP_COMPARE) ? (1 << desc.size) / 2 : (1 << desc.size);
    words = '0;
    for (
        int byte_idx = int'(desc.offset); byte_idx < int'(desc.offset) + value_bytes; byte_idx++
    ) begin
      words[byte_idx/WORD_BYTES] = 1'b1;
    end
    return words;
  endfunction

  // The write-through of a dirty line is the whole line after the atomic, with poison where a
  // word is bad, and that of a clean line is the bytes the atomic wrote.
  task automatic model_atomic(input da_cmd_t cmd, input logic [WORDS-1:0] uncorrectable,
                              output exp_read_t answer, inout exp_wbb_t through);
    int set;
    int way;
    atomic_model_pkg::result_t result;
    set = int'(cmd.set);
    way = int'(cmd.way);
    answer.id = {cmd.req.port, cmd.req.slot};
    answer.atomic = 1'b1;
    answer.data = model_data[set][way];
    answer.unknown = uncorrectable;
    answer.error = |(uncorrectable & atomic_words(cmd.req.atomic));
    answer.txn = cmd.req.txn;
    answer.bucket = cmd.req.bucket;
    answer.sent = cycle + 1;
    through.data = model_data[set][way];
    through.unknown = uncorrectable;
    through.poison = !cmd.line_clean && (|uncorrectable);
    through.strobe = cmd.line_clean ? '0 : '1;
    if (answer.error) begin
      seen_atomic_errors++;
      return;
    end
    result = atomic_model_pkg::apply(
        model_data[set][way],
        cmd.req.atomic.atop,
        int'(cmd.req.atomic.size),
        int'(cmd.req.atomic.offset),
        cmd.req.data
    );
    through.data = result.new_line;
    if (cmd.line_clean) begin
      through.strobe = result.written;
    end
    if (result.written == '0) begin
      seen_atomic_unchanged++;
      return;
    end
    // the whole line is rewritten, and a bad word outside the atomic stays bad as poison
    model_data[set][way] = result.new_line;
    for (int word = 0; word < WORDS; word++) begin
      model_poison[set][way][word] = uncorrectable[word];
      model_flips[set][way][word]  = '0;
      if (uncorrectable[word]) begin
        seen_atomic_dirty_poison++;
      end
    end
  endtask

  task automatic send(input da_cmd_t cmd);
    bit [DA_BANKS-1:0] banks;
    bit waiting;
    banks = '0;
    if (cmd.op == DA_WALK) begin
      for (int entry = 0; entry < RSV_ROW_ENTRIES; entry++) begin
        if (cmd.walk_mask[entry]) begin
          banks[entry%DA_BANKS] = 1'b1;
        end
      end
    end else begin
      banks[cmd.way[0]] = 1'b1;
      if ((cmd.op == DA_MOVE || cmd.op == DA_SWAP) && (cmd.way[0] != cmd.move_way[0])) begin
        banks[cmd.move_way[0]] = 1'b1;
      end
    end
    cmd_if.valid = 1'b0;
    waiting = 1'b1;
    while (waiting) begin
      waiting = 1'b0;
      for (int bank = 0; bank < DA_BANKS; bank++) begin
        if (banks[bank] && credits[bank] == 0) begin
          waiting = 1'b1;
        end
      end
      if (waiting) begin
        seen_bank_waits++;
        @(negedge clk);
      end
    end
    model_apply(cmd);
    for (int bank = 0; bank < DA_BANKS; bank++) begin
      if (banks[bank]) begin
        credits[bank]--;
      end
    end
    cmd_if.valid = 1'b1;
    cmd_if.cmd   = cmd;
    @(negedge clk);
    cmd_if.valid = 1'b0;
  endtask

  task automatic idle(input int unsigned count);
    cmd_if.valid = 1'b0;
    repeat (count) @(negedge clk);
  endtask

  function automatic logic [LINE_W-1:0] random_line_data();
    logic [LINE_W-1:0] data;
    for (int chunk = 0; chunk < LINE_W / 32; chunk++) begin
      data[chunk*32+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic line_mask_t random_mask();
    line_mask_t  mask;
    int unsigned style;
    style = $urandom_range(9);
    if (style == 0) begin
      return '1;
    end
    if (style == 1) begin
      return '0;
    end
    for (int word = 0; word < WORDS; word++) begin
      case ($urandom_range(
          2
      ))
        0: mask[word*WORD_BYTES+:WORD_BYTES] = '0;
        1: mask[word*WORD_BYTES+:WORD_BYTES] = '1;
        default: mask[word*WORD_BYTES+:WORD_BYTES] = WORD_BYTES'($urandom);
      endcase
    end
    return mask;
  endfunction

  // write-back entries of a walk command, none of them still awaited by an earlier eviction
  function automatic bit wbb_pending(int idx);
    for (int bank = 0; bank < DA_BANKS; bank++) begin
      foreach (exp_wbb[bank][k]) begin
        if (int'(exp_wbb[bank][k].idx) == idx) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic da_cmd_t make_cmd(da_op_e op, int set, int way);
    da_cmd_t cmd;
    cmd = '0;
    cmd.op = op;
    cmd.set = set_idx_t'(set);
    cmd.way = way_t'(way);
    cmd.move_set = set_idx_t'(set);
    cmd.move_way = way_t'(way);
    cmd.line_clean = 1'($urandom);
    cmd.lock_idx = LOCK_IDX_W'($urandom);
    cmd.through = ((op == DA_MERGE) || (op == DA_ATOMIC)) && ($urandom_range(2) == 0);
    for (int tries = 0; tries < WBB_ENTRIES && wbb_pending(int'(next_wbb % WBB_ENTRIES)); tries++) begin
      next_wbb++;
    end
    cmd.wbb = wbb_idx_t'(next_wbb);
    next_wbb++;
    cmd.req.op = (op == DA_READ) ? LREQ_READ : (op == DA_ATOMIC) ? LREQ_ATOMIC : LREQ_WRITE;
    cmd.req.line = {32'($urandom), 10'(set)};
    cmd.evict_line = {32'($urandom), 10'(set)};
    {cmd.req.port, cmd.req.slot} = (PORT_W + RDB_SLOT_W)'(next_read_id);
    next_read_id++;
    cmd.req.txn = wr_txn_t'($urandom);
    cmd.req.part = part_t'($urandom);
    cmd.req.bucket = bucket_t'($urandom);
    cmd.req.mask = random_mask();
    cmd.req.data = random_line_data();
    if (op == DA_ATOMIC) begin
      set_atomic(cmd, random_atomic_desc());
    end
    return cmd;
  endfunction

  function automatic int pending_wbb_count();
    return exp_wbb[0].size() + exp_wbb[1].size();
  endfunction

  function automatic da_cmd_t make_walk(int set, bit reserve_row, logic [RSV_ROW_ENTRIES-1:0] mask);
    da_cmd_t cmd;
    logic [WBB_ENTRIES-1:0] used;
    int idx;
    cmd = make_cmd(DA_WALK, set, 0);
    cmd.walk_rsv = reserve_row;
    cmd.walk_mask = reserve_row ? mask : (mask & RSV_ROW_ENTRIES'((1 << NUM_WAYS) - 1));
    used = '0;
    idx = int'(next_wbb % WBB_ENTRIES);
    for (int entry = 0; entry < RSV_ROW_ENTRIES; entry++) begin
      cmd.walk_wbb[entry] = '0;
      if (cmd.walk_mask[entry]) begin
        for (int tries = 0; tries < WBB_ENTRIES && (used[idx] || wbb_pending(idx)); tries++) begin
          idx = (idx + 1) % WBB_ENTRIES;
        end
        check(!used[idx] && !wbb_pending(idx), "testbench ran out of write-back entries");
        used[idx] = 1'b1;
        cmd.walk_wbb[entry] = wbb_idx_t'(idx);
      end
    end
    next_wbb = idx + 1;
    return cmd;
  endfunction

  function automatic da_cmd_t random_walk();
    int reserve_row;
    reserve_row = ($urandom_range(2) == 0);
    return make_walk(reserve_row ? $urandom_range(SETS / GROUP_SETS - 1) : $urandom_range(SETS - 1),
                     reserve_row, RSV_ROW_ENTRIES'($urandom));
  endfunction

  function automatic da_cmd_t make_swap(int set, int way, int move_set, int move_way);
    da_cmd_t cmd;
    cmd = make_cmd(DA_SWAP, set, way);
    cmd.move_set = set_idx_t'(move_set);
    cmd.move_way = way_t'(move_way);
    return cmd;
  endfunction

  function automatic atomic_desc_t random_atomic_desc();
    atomic_desc_t desc;
    int value_bytes;
    case ($urandom_range(
        3
    ))
      0: begin
        desc.atop = ATOP_COMPARE;
        desc.size = AXI_SIZE_W'($urandom_range(1, 5));
      end
      1: begin
        desc.atop = ATOP_SWAP;
        desc.size = AXI_SIZE_W'($urandom_range(3));
      end
      default: begin
        desc.atop = {($urandom_range(1) == 0) ? ATOP_STORE : ATOP_LOAD, 4'($urandom)};
        desc.size = AXI_SIZE_W'($urandom_range(3));
      end
    endcase
    value_bytes = (desc.atop == ATOP_COMPARE) ? (1 << desc.size) / 2 : (1 << desc.size);
    desc.offset = OFFSET_W'($urandom_range(LINE_BYTES - 1) & ~(value_bytes - 1));
    return desc;
  endfunction

  // the request carries the outbound bytes of its container, as the ingress places them
  function automatic void set_atomic(ref da_cmd_t cmd, input atomic_desc_t desc);
    int container;
    int base;
    cmd.req.op = LREQ_ATOMIC;
    cmd.req.atomic = desc;
    container = 1 << desc.size;
    base = int'(desc.offset) & ~(container - 1);
    cmd.req.mask = '0;
    for (int byte_idx = base; byte_idx < base + container; byte_idx++) begin
      cmd.req.mask[byte_idx] = 1'b1;
    end
  endfunction

  function automatic da_cmd_t make_move(int set, int way, int move_set, int move_way);
    da_cmd_t cmd;
    cmd = make_cmd(DA_MOVE, set, way);
    cmd.move_set = set_idx_t'(move_set);
    cmd.move_way = way_t'(move_way);
    return cmd;
  endfunction

  // line choice favours recent lines, so commands meet on one line inside the bank pipeline
  int recent_set[4];
  int recent_way[4];

  function automatic da_cmd_t random_cmd();
    int unsigned pick;
    int unsigned slot;
    int set;
    int way;
    da_op_e op;
    da_cmd_t cmd;

    slot = $urandom_range(3);
    if ($urandom_range(9) < 4) begin
      set = recent_set[slot];
      way = recent_way[slot];
    end else begin
      set = $urandom_range(SETS - 1);
      way = $urandom_range(WAYS - 1);
      recent_set[slot] = set;
      recent_way[slot] = way;
    end

    pick = $urandom_range(99);
    if (pick < 30) op = DA_READ;
    else if (pick < 45) op = DA_WRITE;
    else if (pick < 60) op = DA_MERGE;
    else if (pick < 68) op = DA_EVICT;
    else if (pick < 76) op = DA_EVICT_WRITE;
    else if (pick < 88) op = DA_ATOMIC;
    else if (pick < 94) op = DA_MOVE;
    else op = DA_SWAP;

    cmd = make_cmd(op, set, way);
    if (op == DA_MOVE || op == DA_SWAP) begin
      slot = $urandom_range(3);
      if ($urandom_range(9) < 4) begin
        cmd.move_set = set_idx_t'(recent_set[slot]);
        cmd.move_way = way_t'(recent_way[slot]);
      end else begin
        cmd.move_set = set_idx_t'($urandom_range(SETS - 1));
        cmd.move_way = way_t'($urandom_range(WAYS - 1));
      end
    end
    return cmd;
  endfunction

  // quiet array: every credit back and the last second access written
  task automatic quiesce();
    cmd_if.valid = 1'b0;
    while (credits[0] != DA_QUEUE_DEPTH || credits[1] != DA_QUEUE_DEPTH ||
           exp_read[0].size() != 0 || exp_read[1].size() != 0 ||
           exp_wbb[0].size() != 0 || exp_wbb[1].size() != 0 ||
           exp_late[0].size() != 0 || exp_late[1].size() != 0 ||
           exp_merge[0].size() != 0 || exp_merge[1].size() != 0 ||
           exp_event[0].size() != 0 || exp_event[1].size() != 0) begin
      @(negedge clk);
    end
    idle(4);
  endtask

  // error injection, into words that hold no error yet
  task automatic inject(input int set, input int way, input int word, input int bit_a,
                        input int bit_b);
    dut.u_ecc_inject.idl_inject_error(set, way, word, bit_a, bit_b);
    model_flips[set][way][word][bit_a] ^= 1'b1;
    if (bit_b >= 0) begin
      model_flips[set][way][word][bit_b] ^= 1'b1;
    end
  endtask

  task automatic inject_random(input int unsigned count);
    int set;
    int way;
    int word;
    int bit_a;
    int bit_b;
    for (int unsigned index = 0; index < count; index++) begin
      set  = $urandom_range(SETS - 1);
      way  = $urandom_range(WAYS - 1);
      word = $urandom_range(WORDS - 1);
      if (!model_poison[set][way][word] && model_flips[set][way][word] == '0) begin
        bit_a = $urandom_range(CODE_BITS - 1);
        bit_b = -1;
        if ($urandom_range(1) == 0) begin
          do bit_b = $urandom_range(CODE_BITS - 1); while (bit_b == bit_a);
        end
        inject(set, way, word, bit_a, bit_b);
      end
    end
  endtask

  task automatic preload();
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        send(make_cmd(DA_WRITE, set, way));
      end
    end
  endtask

  // monitor, runs on the rising edge
  logic rsp_ready_random;
  logic rsp_ready_hold;
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end

    if (!rst_n) begin
      if (reset_seen) begin
        check(!rsp_if.valid && !wbb_if.valid && !merge_if.valid && cmd_if.credit == '0,
              "output valid during reset");
      end
      reset_seen = 1'b1;
    end else begin
      reset_seen = 1'b0;

      // credits
      for (int bank = 0; bank < DA_BANKS; bank++) begin
        if (cmd_if.credit[bank]) begin
          credits[bank]++;
          check(credits[bank] <= DA_QUEUE_DEPTH, $sformatf("bank %0d returned an extra credit", bank
                ));
        end
      end

      // read answers
      if (rsp_if.valid && !rsp_if.ready) begin
        seen_held_answers++;
      end
      if (rsp_if.valid && rsp_if.ready) begin
        monitor_read();
      end

      // eviction data
      if (wbb_if.valid) begin
        monitor_wbb();
      end

      // merge outcomes
      if (merge_if.valid) begin
        monitor_merge();
      end

      // ecc events
      if (ecc_corrected || ecc_uncorrectable) begin
        monitor_event();
      end
    end
  end

  task automatic monitor_read();
    exp_read_t expected;
    int unsigned id;
    int bank;
    id   = {rsp_if.rsp.rsp.port, rsp_if.rsp.rsp.slot};
    bank = -1;
    for (int candidate = 0; candidate < DA_BANKS; candidate++) begin
      if (exp_read[candidate].size() != 0 && exp_read[candidate][0].id == id) begin
        bank = candidate;
      end
    end
    check(bank >= 0, $sformatf("read answer %0d is not the oldest read of its bank", id));
    if (bank < 0) begin
      return;
    end
    expected = exp_read[bank].pop_front();
    check(rsp_if.rsp.rsp.kind == (expected.atomic ? LRSP_ATOMIC : LRSP_READ) && rsp_if.rsp.retire,
          $sformatf("answer %0d kind or retire", id));
    check(rsp_if.rsp.rsp.txn == expected.txn && rsp_if.rsp.bucket == expected.bucket,
          "read answer txn or bucket");
    check(rsp_if.rsp.rsp.error == expected.error, $sformatf(
          "read answer %0d error %0b, expected %0b", id, rsp_if.rsp.rsp.error, expected.error));
    check(words_equal(rsp_if.rsp.rsp.data, expected.data, expected.unknown), $sformatf(
          "read answer %0d data", id));
    if (expected.atomic) begin
      seen_atomic_answers++;
    end else if (expected.error) begin
      seen_read_errors++;
    end
    last_read_latency = cycle - expected.sent;
    if (last_read_latency > max_read_latency) begin
      max_read_latency = last_read_latency;
    end
  endtask

  task automatic monitor_wbb();
    exp_wbb_t expected;
    int bank;
    logic late;
    bank = -1;
    late = 1'b0;
    for (int candidate = 0; candidate < DA_BANKS; candidate++) begin
      if (exp_wbb[candidate].size() != 0 && exp_wbb[candidate][0].idx == wbb_if.data.idx) begin
        bank = candidate;
      end
      if (exp_late[candidate].size() != 0 && exp_late[candidate][0].idx == wbb_if.data.idx) begin
        bank = candidate;
        late = 1'b1;
      end
    end
    check(bank >= 0, $sformatf("eviction %0d is not the oldest of its bank", wbb_if.data.idx));
    if (bank < 0) begin
      return;
    end
    if (late) begin
      expected = exp_late[bank].pop_front();
    end else begin
      expected = exp_wbb[bank].pop_front();
      seen_late_overtaken += int'(exp_late[bank].size() != 0);
    end
    check(wbb_if.data.poison == expected.poison, $sformatf(
          "eviction %0d poison %0b", wbb_if.data.idx, wbb_if.data.poison));
    check(wbb_if.data.strobe == expected.strobe, $sformatf(
          "eviction %0d strobes %h, expected %h", wbb_if.data.idx, wbb_if.data.strobe,
          expected.strobe));
    check(words_equal(wbb_if.data.data, expected.data, expected.unknown | ~strobe_words(expected.strobe)),
          $sformatf("eviction %0d data", wbb_if.data.idx));
    if (expected.poison) begin
      seen_wbb_poison++;
    end
  endtask

  // words with at least one byte that memory takes
  function automatic logic [WORDS-1:0] strobe_words(line_mask_t strobe);
    logic [WORDS-1:0] words;
    for (int word = 0; word < WORDS; word++) begin
      words[word] = |strobe[word*WORD_BYTES+:WORD_BYTES];
    end
    return words;
  endfunction

  task automatic monitor_merge();
    exp_merge_t expected;
    int bank;
    bank = int'(merge_if.done.way[0]);
    check(exp_merge[bank].size() != 0, "merge outcome without a merge");
    if (exp_merge[bank].size() == 0) begin
      return;
    end
    expected = exp_merge[bank].pop_front();
    check(merge_if.done.set == expected.set && merge_if.done.way == expected.way,
          "merge outcome out of order");
    check(
        merge_if.done.uncorrectable == expected.uncorrectable &&
              merge_if.done.replay == expected.replay,
        $sformatf(
        "merge outcome uncorrectable %0b replay %0b, expected %0b %0b",
        merge_if.done.uncorrectable,
        merge_if.done.replay,
        expected.uncorrectable,
        expected.replay
        ));
    check(merge_if.done.req == expected.req, "merge outcome request");
    check(merge_if.done.lock_idx == expected.lock_idx, "merge outcome names the lock of its command");
    seen_lock_reports++;
    if (expected.replay && expected.req.op == LREQ_ATOMIC) begin
      seen_atomic_replays++;
    end else if (expected.replay) begin
      seen_replays++;
    end
  endtask

  task automatic monitor_event();
    exp_event_t expected;
    int bank;
    bank = -1;
    for (int candidate = 0; candidate < DA_BANKS; candidate++) begin
      if (exp_event[candidate].size() != 0 && exp_event[candidate][0].line == ecc_line) begin
        bank = candidate;
      end
    end
    check(bank >= 0, $sformatf("ecc event for line %h is not the oldest of its bank", ecc_line));
    if (bank < 0) begin
      return;
    end
    expected = exp_event[bank].pop_front();
    check(ecc_corrected == expected.corrected && ecc_uncorrectable == expected.uncorrectable,
          $sformatf(
          "ecc event line %h corrected %0b uncorrectable %0b, expected %0b %0b",
          ecc_line,
          ecc_corrected,
          ecc_uncorrectable,
          expected.corrected,
          expected.uncorrectable
          ));
    if (expected.corrected) begin
      seen_corrected_events++;
    end
    if (expected.uncorrectable) begin
      seen_uncorrectable_events++;
    end
  endtask

  // answer backpressure
  always @(negedge clk) begin
    rsp_if.ready = rsp_ready_hold ? 1'b0 : rsp_ready_random ? ($urandom_range(3) != 0) : 1'b1;
  end

  // internal pressure, peeked for coverage only
  int unsigned seen_event_stalls;

  always @(posedge clk) begin
    if (rst_n && ((dut.gen_bank[0].u_bank.head_checked && !dut.gen_bank[0].u_bank.event_room &&
                   !dut.gen_bank[0].u_bank.queue_empty) ||
                  (dut.gen_bank[1].u_bank.head_checked && !dut.gen_bank[1].u_bank.event_room &&
                   !dut.gen_bank[1].u_bank.queue_empty))) begin
      seen_event_stalls++;
    end
  end

  // directed cases
  task automatic directed();
    da_cmd_t cmd;

    // unloaded read latency
    quiesce();
    send(make_cmd(DA_READ, 0, 0));
    quiesce();
    check(last_read_latency <= READ_LATENCY_LIMIT, $sformatf(
          "unloaded read took %0d cycles", last_read_latency));
    send(make_cmd(DA_READ, 0, 1));
    quiesce();
    check(last_read_latency <= READ_LATENCY_LIMIT, $sformatf(
          "unloaded read took %0d cycles", last_read_latency));

    // single-bit errors, data and check bits
    inject(1, 2, 3, 5, -1);
    inject(1, 3, 0, 66, -1);
    inject(1, 3, 7, 63, -1);
    send(make_cmd(DA_READ, 1, 2));
    send(make_cmd(DA_READ, 1, 3));
    send(make_cmd(DA_READ, 1, 2));

    // double-bit error in a clean line meets a merge, and stays
    inject(2, 4, 1, 3, 40);
    cmd = make_cmd(DA_MERGE, 2, 4);
    cmd.line_clean = 1'b1;
    send(cmd);
    send(make_cmd(DA_READ, 2, 4));

    // double-bit errors in a dirty line meet a merge
    quiesce();
    inject(3, 5, 2, 0, 71);
    inject(3, 5, 6, 10, 11);
    inject(3, 5, 4, 64, 65);
    cmd = make_cmd(DA_MERGE, 3, 5);
    cmd.line_clean = 1'b0;
    cmd.req.mask = '0;
    cmd.req.mask[2*WORD_BYTES+:WORD_BYTES] = '1;
    cmd.req.mask[6*WORD_BYTES+:WORD_BYTES] = 8'h0f;
    cmd.req.mask[0*WORD_BYTES+:WORD_BYTES] = 8'h81;
    send(cmd);
    send(make_cmd(DA_READ, 3, 5));

    // dirty merge covering every bad word heals the line
    quiesce();
    inject(3, 7, 4, 1, 2);
    cmd = make_cmd(DA_MERGE, 3, 7);
    cmd.line_clean = 1'b0;
    cmd.req.mask = '0;
    cmd.req.mask[4*WORD_BYTES+:WORD_BYTES] = '1;
    send(cmd);
    send(make_cmd(DA_READ, 3, 7));

    // evictions with errors
    quiesce();
    inject(4, 6, 5, 20, 21);
    inject(4, 8, 1, 9, -1);
    send(make_cmd(DA_EVICT, 4, 6));
    send(make_cmd(DA_EVICT_WRITE, 4, 8));
    send(make_cmd(DA_READ, 4, 8));

    // moves carry raw codewords, inside a bank and between banks
    quiesce();
    inject(5, 0, 3, 30, -1);
    send(make_move(5, 0, 6, 2));
    send(make_cmd(DA_READ, 6, 2));
    send(make_move(3, 5, 7, 2));
    send(make_cmd(DA_READ, 7, 2));
    send(make_move(6, 2, 7, 9));
    send(make_move(7, 9, 8, 9));
    send(make_move(8, 9, 8, 4));
    send(make_cmd(DA_READ, 8, 4));
    send(make_cmd(DA_READ, 8, 9));

    // opposite moves back to back, and a write right behind a move destination
    send(make_move(9, 0, 9, 1));
    send(make_move(9, 3, 9, 2));
    send(make_cmd(DA_WRITE, 9, 1));
    send(make_cmd(DA_READ, 9, 1));
    send(make_cmd(DA_READ, 9, 2));

    // swaps inside a bank and between banks, an error travelling each way, reads right behind
    quiesce();
    inject(11, 0, 2, 17, -1);
    inject(11, 5, 4, 40, 41);
    send(make_swap(11, 0, 11, 2));
    send(make_cmd(DA_READ, 11, 2));
    send(make_cmd(DA_READ, 11, 0));
    send(make_swap(11, 2, 11, 5));
    send(make_swap(11, 5, 11, 2));
    send(make_cmd(DA_READ, 11, 5));
    send(make_swap(11, 2, 12, 13));
    send(make_cmd(DA_WRITE, 12, 13));
    send(make_cmd(DA_READ, 11, 2));
    send(make_cmd(DA_READ, 12, 13));

    // read, merge and read of one line back to back
    send(make_cmd(DA_READ, 10, 10));
    send(make_cmd(DA_MERGE, 10, 10));
    send(make_cmd(DA_READ, 10, 10));
    send(make_cmd(DA_EVICT_WRITE, 10, 10));
    send(make_cmd(DA_MERGE, 10, 10));
    send(make_cmd(DA_EVICT, 10, 10));
    quiesce();
  endtask

  // atomics
  function automatic atomic_desc_t make_desc(logic [AXI_ATOP_W-1:0] atop, int size, int offset);
    atomic_desc_t desc;
    desc.atop   = atop;
    desc.size   = AXI_SIZE_W'(size);
    desc.offset = OFFSET_W'(offset);
    return desc;
  endfunction

  function automatic da_cmd_t make_atomic(int set, int way, logic clean, atomic_desc_t desc);
    da_cmd_t cmd;
    cmd = make_cmd(DA_ATOMIC, set, way);
    cmd.line_clean = clean;
    set_atomic(cmd, desc);
    return cmd;
  endfunction

  // a compare value equal to the stored one
  function automatic da_cmd_t make_matching_compare(int set, int way, logic clean, int size,
                                                    int offset);
    da_cmd_t cmd;
    cmd = make_atomic(set, way, clean, make_desc(ATOP_COMPARE, size, offset));
    for (int byte_idx = offset; byte_idx < offset + (1 << size) / 2; byte_idx++) begin
      cmd.req.data[byte_idx*8+:8] = model_data[set][way][byte_idx*8+:8];
    end
    return cmd;
  endfunction

  // unit starts of a burst of atomics
  int unsigned atomic_starts;
  int unsigned first_atomic_start;
  int unsigned last_atomic_start;
  logic last_cycle_atomic;

  always @(posedge clk) begin
    if (rst_n && dut.u_atomic.in_valid) begin
      if (atomic_starts == 0) begin
        first_atomic_start = cycle;
      end
      atomic_starts++;
      last_atomic_start = cycle;
      if (last_cycle_atomic) begin
        seen_atomic_back_to_back++;
      end
    end
    last_cycle_atomic = rst_n && dut.u_atomic.in_valid;
  end

  task automatic atomic_directed();
    localparam logic [AXI_ATOP_W-1:0] LoadAddLittle = {ATOP_LOAD, 1'b0, AOP_ADD};
    localparam logic [AXI_ATOP_W-1:0] LoadUmaxBig = {ATOP_LOAD, 1'b1, AOP_UMAX};
    localparam logic [AXI_ATOP_W-1:0] StoreSetLittle = {ATOP_STORE, 1'b0, AOP_SET};
    localparam logic [AXI_ATOP_W-1:0] StoreSminBig = {ATOP_STORE, 1'b1, AOP_SMIN};
    localparam int unsigned BurstLength = 32;
    da_cmd_t cmd;

    // clean line, single-bit error in the atomic's word: corrected and performed
    quiesce();
    inject(15, 0, 2, 7, -1);
    send(make_atomic(15, 0, 1'b1, make_desc(LoadAddLittle, 3, 16)));
    send(make_cmd(DA_READ, 15, 0));

    // clean line, double-bit error in another word: replayed, line unchanged
    quiesce();
    inject(15, 1, 5, 3, 9);
    send(make_atomic(15, 1, 1'b1, make_desc(ATOP_SWAP, 2, 4)));
    send(make_cmd(DA_READ, 15, 1));

    // dirty line, double-bit error in the atomic's word: error, nothing changes
    quiesce();
    inject(15, 2, 3, 0, 70);
    send(make_atomic(15, 2, 1'b0, make_desc(StoreSetLittle, 0, 27)));
    send(make_cmd(DA_READ, 15, 2));

    // dirty line, a 16-byte compare value over a good and a bad word
    quiesce();
    inject(15, 3, 5, 1, 2);
    send(make_matching_compare(15, 3, 1'b0, 5, 32));
    send(make_cmd(DA_READ, 15, 3));

    // dirty line, bad word outside the atomic: performed, the bad word stays bad
    quiesce();
    inject(15, 4, 7, 12, 50);
    inject(15, 4, 6, 4, -1);
    send(make_atomic(15, 4, 1'b0, make_desc(LoadUmaxBig, 3, 8)));
    send(make_cmd(DA_READ, 15, 4));
    send(make_cmd(DA_EVICT, 15, 4));

    // dirty line, single-bit error in the atomic's word and a failing compare: nothing written
    quiesce();
    inject(15, 5, 0, 66, -1);
    cmd = make_matching_compare(15, 5, 1'b0, 1, 6);
    cmd.req.data[6*8] ^= 1'b1;
    send(cmd);
    send(make_cmd(DA_READ, 15, 5));

    // compares that match, in both halves of their container
    send(make_matching_compare(15, 6, 1'b1, 3, 12));
    send(make_matching_compare(15, 6, 1'b0, 4, 48));
    send(make_matching_compare(15, 7, 1'b1, 5, 0));
    send(make_cmd(DA_READ, 15, 6));
    send(make_cmd(DA_READ, 15, 7));

    // atomics to one line back to back, with a read and a merge between them
    quiesce();
    for (int index = 0; index < 6; index++) begin
      send(make_atomic(14, 5, 1'b0, make_desc(LoadAddLittle, 3, 0)));
    end
    send(make_cmd(DA_READ, 14, 5));
    send(make_atomic(14, 5, 1'b0, make_desc(StoreSminBig, 1, 2)));
    send(make_cmd(DA_MERGE, 14, 5));
    send(make_atomic(14, 5, 1'b0, make_desc(ATOP_SWAP, 0, 3)));
    send(make_cmd(DA_EVICT_WRITE, 14, 5));
    send(make_atomic(14, 5, 1'b0, make_desc(ATOP_SWAP, 3, 0)));
    send(make_cmd(DA_READ, 14, 5));

    // swaps right behind atomics to either of their lines, inside a bank and between banks
    quiesce();
    send(make_atomic(13, 4, 1'b0, make_desc(LoadAddLittle, 3, 8)));
    send(make_swap(13, 4, 13, 6));
    send(make_atomic(13, 6, 1'b1, make_desc(StoreSetLittle, 2, 4)));
    send(make_swap(13, 2, 13, 6));
    send(make_atomic(13, 6, 1'b0, make_desc(ATOP_SWAP, 1, 2)));
    send(make_swap(13, 6, 13, 7));
    send(make_atomic(13, 7, 1'b0, make_desc(LoadUmaxBig, 2, 12)));
    send(make_atomic(13, 6, 1'b0, make_desc(LoadAddLittle, 0, 1)));
    send(make_swap(13, 7, 13, 6));
    send(make_cmd(DA_READ, 13, 2));
    send(make_cmd(DA_READ, 13, 4));
    send(make_cmd(DA_READ, 13, 6));
    send(make_cmd(DA_READ, 13, 7));

    // atomics to different lines of alternating banks start one per cycle
    quiesce();
    rsp_ready_random = 1'b0;
    atomic_starts = 0;
    for (int index = 0; index < BurstLength; index++) begin
      send(make_atomic(12 + index / WAYS, index % WAYS, 1'($urandom), random_atomic_desc()));
    end
    quiesce();
    check(atomic_starts == BurstLength, $sformatf(
          "%0d atomics started, %0d sent", atomic_starts, BurstLength));
    check(last_atomic_start - first_atomic_start + 1 == BurstLength, $sformatf(
          "%0d atomics took %0d cycles to start",
          BurstLength,
          last_atomic_start - first_atomic_start + 1
          ));
  endtask

  // error storm: every read of both banks finds an error while answers are held back
  task automatic error_storm();
    int word;
    quiesce();
    for (int set = 11; set < 14; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        word = $urandom_range(WORDS - 1);
        if (!model_poison[set][way][word] && model_flips[set][way][word] == '0) begin
          inject(set, way, word, $urandom_range(CODE_BITS - 1), -1);
        end
      end
    end
    rsp_ready_random = 1'b1;
    for (int round = 0; round < 4; round++) begin
      for (int set = 11; set < 14; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          send(make_cmd(($urandom_range(3) == 0) ? DA_EVICT : DA_READ, set, way));
        end
      end
    end
    quiesce();
  endtask

  // Both banks hold a queue of erroneous lines to read, one behind held answers and one behind a
  // move from it, so that both find errors in the same cycles once the answers flow again.
  task automatic event_pressure();
    quiesce();
    rsp_ready_random = 1'b0;
    rsp_ready_hold   = 1'b1;
    for (int way = 0; way < 10; way += 2) begin
      send(make_cmd(DA_READ, 12, way));
    end
    send(make_move(12, 10, 14, 1));
    for (int way = 0; way < 12; way += 2) begin
      send(make_cmd(DA_READ, 11, way));
    end
    for (int way = 1; way < 15; way += 2) begin
      send(make_cmd(DA_EVICT, 13, way));
    end
    idle(6);
    rsp_ready_hold = 1'b0;
    quiesce();
  endtask

  task automatic random_phase(input int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      if (index % INJECT_EVERY == INJECT_EVERY - 1) begin
        quiesce();
        inject_random(8);
      end
      if ($urandom_range(19) == 0) begin
        idle($urandom_range(1, 6));
      end
      if ($urandom_range(24) == 0 && pending_wbb_count() < 8) begin
        send(random_walk());
      end else begin
        send(random_cmd());
      end
    end
  endtask

  // A walk command is followed at once by fills and writes of the ways it frees, in both banks;
  // each eviction must carry the line from before them.
  task automatic walk_directed();
    da_cmd_t cmd;
    quiesce();
    send(make_walk(5, 1'b0, 16'h0927));
    send(make_cmd(DA_WRITE, 5, 0));
    send(make_cmd(DA_EVICT_WRITE, 5, 1));
    send(make_cmd(DA_WRITE, 5, 2));
    send(make_cmd(DA_MERGE, 5, 5));
    send(make_cmd(DA_READ, 5, 0));
    send(make_cmd(DA_READ, 5, 1));
    send(make_cmd(DA_READ, 5, 2));
    quiesce();

    // a whole reserve row, then a move into one of its freed entries and a write to another
    send(make_walk(2, 1'b1, 16'hffff));
    send(make_move(3, 4, 2 + 3 * (SETS / GROUP_SETS), NUM_WAYS + 1));
    send(make_cmd(DA_WRITE, 2, NUM_WAYS));
    send(make_cmd(DA_READ, 2 + 3 * (SETS / GROUP_SETS), NUM_WAYS + 1));
    send(make_cmd(DA_READ, 2, NUM_WAYS));
    quiesce();

    // walks back to back with the answer path held, and one bank only
    rsp_ready_hold = 1'b1;
    send(make_cmd(DA_READ, 7, 3));
    send(make_walk(7, 1'b0, 16'h0555));
    send(make_walk(8, 1'b0, 16'h0aaa));
    cmd = make_cmd(DA_WRITE, 7, 4);
    send(cmd);
    send(make_cmd(DA_READ, 8, 1));
    idle(6);
    rsp_ready_hold = 1'b0;
    quiesce();
  endtask

  task automatic reset_expectations();
    for (int bank = 0; bank < DA_BANKS; bank++) begin
      exp_read[bank].delete();
      exp_wbb[bank].delete();
      exp_late[bank].delete();
      exp_merge[bank].delete();
      exp_event[bank].delete();
      credits[bank] = DA_QUEUE_DEPTH;
    end
  endtask

  task automatic final_checks();
    quiesce();
    idle(4);
    for (int bank = 0; bank < DA_BANKS; bank++) begin
      check(exp_read[bank].size() == 0, "reads never answered");
      check(exp_wbb[bank].size() == 0, "evictions never sent");
      check(exp_late[bank].size() == 0, "atomic write-throughs never sent");
      check(exp_merge[bank].size() == 0, "merges never reported");
      check(exp_event[bank].size() == 0, $sformatf(
            "%0d ecc events never reported in bank %0d", exp_event[bank].size(), bank));
      check(credits[bank] == DA_QUEUE_DEPTH, "credits not all returned");
    end
  endtask

  initial begin
    rst_n = 1'b0;
    powered = 1'b1;
    cycle = 0;
    checks = 0;
    failures = 0;
    next_read_id = 0;
    next_wbb = 0;
    rsp_ready_random = 1'b0;
    rsp_ready_hold = 1'b0;
    cmd_if.valid = 1'b0;
    cmd_if.cmd = '0;
    wbb_status = '0;
    for (int index = 0; index < 4; index++) begin
      recent_set[index] = 0;
      recent_way[index] = 0;
    end
    reset_expectations();

    ecc_test();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    preload();
    directed();
    atomic_directed();
    walk_directed();

    error_storm();
    event_pressure();
    rsp_ready_random = 1'b1;
    random_phase(RANDOM_COMMANDS);

    // reset in the middle of traffic, then a command in the first cycle out of reset
    repeat (6) send(random_cmd());
    // the slice also drops power while held in reset, which loses the array contents
    rst_n = 1'b0;
    cmd_if.valid = 1'b0;
    repeat (3) @(negedge clk);
    powered = 1'b0;
    repeat (3) @(negedge clk);
    powered = 1'b1;
    repeat (2) @(negedge clk);
    reset_expectations();
    rst_n = 1'b1;
    preload();
    random_phase(AFTER_RESET_COMMANDS);
    rsp_ready_random = 1'b0;
    final_checks();

    check(seen_corrected_events > 0, "no corrected event seen");
    check(seen_uncorrectable_events > 0, "no uncorrectable event seen");
    check(seen_read_errors > 0, "no read with an uncorrectable word seen");
    check(seen_replays > 0, "no clean-line merge replay seen");
    check(seen_lockless > 100 && seen_lock_reports > 100,
          "merges and atomics with and without a lock not covered");
    check(seen_dirty_poison > 0, "no dirty-line poison seen");
    check(seen_wbb_poison > 0, "no poisoned eviction seen");
    check(seen_moves_within > 0 && seen_moves_between > 0, "moves not covered");
    check(seen_swaps_within > 0 && seen_swaps_between > 0, "swaps not covered");
    check(seen_same_line_pairs > 0, "no back-to-back commands to one line");
    check(seen_held_answers > 0, "answer backpressure never applied");
    check(seen_event_stalls > 0, "event queue never full");
    check(seen_atomic_answers > 0 && seen_atomic_replays > 0 && seen_atomic_errors > 0,
          "atomic answers, replays or errors not covered");
    check(seen_atomic_dirty_poison > 0 && seen_atomic_unchanged > 0,
          "atomics next to a bad word or changing nothing not covered");
    check(seen_atomic_back_to_back > 0, "no atomics started back to back");
    check(seen_merge_through > 0 && seen_merge_through_poison > 0,
          "write-through merges, or one next to a bad word, not covered");
    check(seen_atomic_through_dirty > 0 && seen_atomic_through_clean > 0 &&
              seen_atomic_through_none > 0,
          "atomic write-throughs of dirty and clean lines, or one that sends no byte, not covered");
    check(seen_late_overtaken > 0, "no eviction sent ahead of an older atomic write-through");
    $display("write-through merges %0d (poisoned %0d), atomics dirty %0d clean %0d none %0d, overtaken %0d",
             seen_merge_through, seen_merge_through_poison, seen_atomic_through_dirty,
             seen_atomic_through_clean, seen_atomic_through_none, seen_late_overtaken);
    check(seen_walks_normal > 20 && seen_walks_reserve > 10, "walk commands not covered");
    $display("atomics answered %0d, replayed %0d, failed %0d, unchanged %0d, back to back %0d",
             seen_atomic_answers, seen_atomic_replays, seen_atomic_errors, seen_atomic_unchanged,
             seen_atomic_back_to_back);
    $display("walks of sets %0d, of reserve rows %0d, lines %0d", seen_walks_normal,
             seen_walks_reserve, seen_walk_lines);
    $display("read latency max %0d, held answers %0d, credit waits %0d, same-line pairs %0d",
             max_read_latency, seen_held_answers, seen_bank_waits, seen_same_line_pairs);
    $display("merges and atomics without a lock %0d, reports of locked ones %0d", seen_lockless,
             seen_lock_reports);
    $display("events corrected %0d uncorrectable %0d, replays %0d, dirty poison %0d, stalls %0d",
             seen_corrected_events, seen_uncorrectable_events, seen_replays, seen_dirty_poison,
             seen_event_stalls);

    if (failures == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $error("FAIL %0d of %0d checks", failures, checks);
    end
    $finish;
  end

endmodule
