module tb_rsv_store_walk;
  import idl_pkg::*;
  import idl_rsv_store_pkg::*;

  localparam int unsigned Entries = RSV_ROW_ENTRIES;
  localparam int unsigned EvictCountW = $clog2(RSV_ROW_ENTRIES + 1);
  localparam int unsigned BankCreditW = $clog2(DA_QUEUE_DEPTH + 1);
  localparam int unsigned Rows = 20000;
  localparam int unsigned SmallSets = 16;
  localparam int unsigned LowBits = 8;

  logic clk;

  line_addr_t walk_base;
  line_addr_t walk_limit;
  logic [NUM_BUCKETS-1:0] walk_buckets;
  set_idx_t s2_set;
  line_addr_t s3_lines[Entries];
  logic s3_forward;
  line_addr_t s5_lines[Entries];
  walk_filter_e s3_filter;
  logic s3_disable;
  rsv_mask_t s4_evict;
  way_t s4_ways[Entries];
  logic [WBB_IDX_W:0] wbb_room;
  logic [BankCreditW-1:0] bank_credit[DA_BANKS];
  rsv_mask_t covered;
  logic [EvictCountW-1:0] evict_count;
  logic [DA_BANKS-1:0][EvictCountW-1:0] evict_bank;
  logic room_ok;
  rsv_mask_t small_covered;
  // the small build's write-back counts are those of the full one
  /* verilator lint_off UNUSEDSIGNAL */
  logic [EvictCountW-1:0] small_evict_count;
  logic [DA_BANKS-1:0][EvictCountW-1:0] small_evict_bank;
  logic small_room_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  // The lines of a row end in the low bits of the set at stage 2, as in the slice, so one stimulus
  // serves the full-size build (eight group bits) and a reduced one (two group bits).
  idl_rsv_store_walk dut (
      .clk         (clk),
      .walk_base   (walk_base),
      .walk_limit  (walk_limit),
      .walk_buckets(walk_buckets),
      .s2_set      (s2_set),
      .s3_lines    (s3_lines),
      .s3_forward  (s3_forward),
      .s5_lines    (s5_lines),
      .s3_filter   (s3_filter),
      .s3_disable  (s3_disable),
      .s4_evict    (s4_evict),
      .s4_ways     (s4_ways),
      .wbb_room    (wbb_room),
      .bank_credit (bank_credit),
      .covered     (covered),
      .evict_count (evict_count),
      .evict_bank  (evict_bank),
      .room_ok     (room_ok)
  );

  idl_rsv_store_walk #(
      .SETS(SmallSets)
  ) dut_small (
      .clk         (clk),
      .walk_base   (walk_base),
      .walk_limit  (walk_limit),
      .walk_buckets(walk_buckets),
      .s2_set      (s2_set),
      .s3_lines    (s3_lines),
      .s3_forward  (s3_forward),
      .s5_lines    (s5_lines),
      .s3_filter   (s3_filter),
      .s3_disable  (s3_disable),
      .s4_evict    (s4_evict),
      .s4_ways     (s4_ways),
      .wbb_room    (wbb_room),
      .bank_credit (bank_credit),
      .covered     (small_covered),
      .evict_count (small_evict_count),
      .evict_bank  (small_evict_bank),
      .room_ok     (small_room_ok)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int checks;
  int errors;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // bucket bit i is the parity of line bits i, i + 8, i + 16 and so on
  function automatic int model_bucket(line_addr_t line);
    int bucket;
    bucket = 0;
    for (int bit_idx = 0; bit_idx < LINE_ADDR_W; bit_idx++) begin
      if (line[bit_idx]) begin
        bucket ^= 1 << (bit_idx % 8);
      end
    end
    return bucket;
  endfunction

  function automatic bit model_covered(line_addr_t line);
    if (s3_disable) begin
      return 1'b1;
    end
    case (s3_filter)
      WFILT_RANGE: return (line >= walk_base) && (line <= walk_limit);
      WFILT_BUCKET: return walk_buckets[model_bucket(line)];
      default: return 1'b1;
    endcase
  endfunction

  function automatic line_addr_t random_line();
    return LINE_ADDR_W'({$urandom, $urandom});
  endfunction

  // many lines at the range's ends
  function automatic line_addr_t edge_line();
    case ($urandom_range(5))
      0: return walk_base;
      1: return walk_limit;
      2: return walk_base - 1'b1;
      3: return walk_limit + 1'b1;
      4: return walk_base + LINE_ADDR_W'($urandom_range(0, 200));
      default: return random_line();
    endcase
  endfunction

  // a line of the row: the upper bits of a line near the range, the low bits of the row's set
  function automatic line_addr_t row_line_near();
    line_addr_t line;
    line = edge_line();
    line[LowBits-1:0] = s2_set[LowBits-1:0];
    return line;
  endfunction

  // coverage
  int cov_range_in;
  int cov_range_out;
  int cov_range_edge;
  int cov_bucket_in;
  int cov_bucket_out;
  int cov_empty_range;
  int cov_disable;
  int cov_forward_taken;
  int cov_forward_passed;
  int cov_room_wbb;
  int cov_room_bank;
  int cov_room_ok;

  initial begin
    rsv_mask_t expect_covered;
    line_addr_t row_line;
    int count;
    int bank_count[DA_BANKS];
    bit expect_room;

    walk_base = '0;
    walk_limit = '0;
    walk_buckets = '0;
    s3_filter = WFILT_ALL;
    s3_disable = 1'b0;
    s4_evict = '0;
    wbb_room = '0;
    s3_forward = 1'b0;
    s2_set = '0;
    for (int e = 0; e < Entries; e++) begin
      s3_lines[e] = '0;
      s5_lines[e] = '0;
      s4_ways[e] = way_t'(NUM_WAYS);
    end
    for (int b = 0; b < DA_BANKS; b++) begin
      bank_credit[b] = '0;
    end

    for (int row = 0; row < Rows; row++) begin
      @(negedge clk);

      // filter of the walk
      walk_base = random_line();
      walk_limit = ($urandom_range(9) == 0) ? walk_base - LINE_ADDR_W'($urandom_range(1, 50)) :
          walk_base + LINE_ADDR_W'($urandom_range(0, 200));
      cov_empty_range += int'(walk_base > walk_limit);
      walk_buckets = {8{$urandom}};

      // the set read at stage 2, often with the low bits of a range end or next to one
      s2_set = set_idx_t'($urandom);
      case ($urandom_range(4))
        0: s2_set[LowBits-1:0] = walk_base[LowBits-1:0];
        1: s2_set[LowBits-1:0] = walk_limit[LowBits-1:0];
        2: s2_set[LowBits-1:0] = walk_base[LowBits-1:0] - 1'b1;
        3: s2_set[LowBits-1:0] = walk_limit[LowBits-1:0] + 1'b1;
        default: begin
        end
      endcase

      // the row at stage 3 a cycle later, under the same walk
      @(negedge clk);
      case ($urandom_range(2))
        0: s3_filter = WFILT_ALL;
        1: s3_filter = WFILT_RANGE;
        default: s3_filter = WFILT_BUCKET;
      endcase
      s3_disable = ($urandom_range(9) == 0);
      // the row as read and the row written at stage 5, one of which the forward select picks
      s3_forward = ($urandom_range(2) == 0);
      for (int e = 0; e < Entries; e++) begin
        s3_lines[e] = row_line_near();
        s5_lines[e] = ($urandom_range(3) == 0) ? s3_lines[e] : row_line_near();
      end
      for (int e = 0; e < Entries; e++) begin
        row_line = s3_forward ? s5_lines[e] : s3_lines[e];
        expect_covered[e] = model_covered(row_line);
        if (model_covered(s3_lines[e]) != model_covered(s5_lines[e])) begin
          cov_forward_taken += int'(s3_forward);
          cov_forward_passed += int'(!s3_forward);
        end
        if (!s3_disable && s3_filter == WFILT_RANGE) begin
          cov_range_in += int'(expect_covered[e]);
          cov_range_out += int'(!expect_covered[e]);
          cov_range_edge += int'(expect_covered[e] &&
                                 (row_line == walk_base || row_line == walk_limit));
        end
        if (!s3_disable && s3_filter == WFILT_BUCKET) begin
          cov_bucket_in += int'(expect_covered[e]);
          cov_bucket_out += int'(!expect_covered[e]);
        end
      end
      cov_disable += int'(s3_disable && s3_filter != WFILT_ALL);

      // write-backs of the slot in stage 4 and their room
      s4_evict = rsv_mask_t'($urandom) & rsv_mask_t'($urandom);
      for (int e = 0; e < Entries; e++) begin
        s4_ways[e] = way_t'(NUM_WAYS + $urandom_range(NUM_RSV_WAYS - 1));
      end
      wbb_room = (WBB_IDX_W + 1)'($urandom_range(0, 12));
      for (int b = 0; b < DA_BANKS; b++) begin
        bank_credit[b] = BankCreditW'($urandom_range(0, DA_QUEUE_DEPTH));
      end
      #1;

      count = 0;
      expect_room = 1'b1;
      for (int b = 0; b < DA_BANKS; b++) begin
        bank_count[b] = 0;
      end
      for (int e = 0; e < Entries; e++) begin
        if (s4_evict[e]) begin
          count++;
          bank_count[(s4_ways[e] - NUM_WAYS) % 2]++;
        end
      end
      if (count > int'(wbb_room)) begin
        expect_room = 1'b0;
        cov_room_wbb++;
      end
      for (int b = 0; b < DA_BANKS; b++) begin
        check(int'(evict_bank[b]) == bank_count[b], $sformatf(
              "bank %0d write-backs %0d, expected %0d", b, evict_bank[b], bank_count[b]));
        // the slot's one walk command takes a queue entry in each bank that it reads from
        if (bank_count[b] > 0 && bank_credit[b] == 0) begin
          cov_room_bank += int'(expect_room);
          expect_room = 1'b0;
        end
      end
      cov_room_ok += int'(expect_room);
      check(int'(evict_count) == count, $sformatf("write-backs %0d, expected %0d", evict_count, count));
      check(room_ok == expect_room, $sformatf(
            "room %0b with %0d write-backs, room %0d, credits %0d %0d",
            room_ok,
            count,
            wbb_room,
            bank_credit[0],
            bank_credit[1]
            ));

      // the filter's answer appears one cycle later
      @(posedge clk);
      #1;
      check(covered == expect_covered, $sformatf(
            "covered %h, expected %h (filter %s, disable %0b, forward %0b)",
            covered,
            expect_covered,
            s3_filter.name(),
            s3_disable,
            s3_forward
            ));
      check(small_covered == expect_covered, $sformatf(
            "reduced build: covered %h, expected %h (filter %s, disable %0b, forward %0b)",
            small_covered,
            expect_covered,
            s3_filter.name(),
            s3_disable,
            s3_forward
            ));
    end

    $display("range in %0d out %0d at its ends %0d, empty ranges %0d, bucket in %0d out %0d",
             cov_range_in, cov_range_out, cov_range_edge, cov_empty_range, cov_bucket_in,
             cov_bucket_out);
    $display("entries whose two rows filter apart, forwarded %0d, as read %0d", cov_forward_taken,
             cov_forward_passed);
    $display("reserve disable over a filter %0d, room refused by the buffer %0d, by a bank %0d, given %0d",
             cov_disable, cov_room_wbb, cov_room_bank, cov_room_ok);
    check(cov_range_in > 0 && cov_range_out > 0 && cov_range_edge > 0 && cov_empty_range > 0,
          "range filter inside, outside, at its ends and empty seen");
    check(cov_bucket_in > 0 && cov_bucket_out > 0, "bucket filter inside and outside seen");
    check(cov_disable > 0, "reserve disable over a filter seen");
    check(cov_forward_taken > 0 && cov_forward_passed > 0,
          "both choices of the forward select between rows that filter apart seen");
    check(cov_room_wbb > 0 && cov_room_bank > 0 && cov_room_ok > 0, "room refused both ways and given seen");
    if (errors == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $display("FAIL %0d of %0d checks", errors, checks);
      $fatal(1, "tb_rsv_store_walk failed");
    end
    $finish;
  end

endmodule
