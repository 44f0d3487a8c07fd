module idl_tag_pipe_rsv
  import idl_pkg::*;
  import idl_tag_pipe_pkg::*;
  import idl_rsv_store_pkg::*;
#(
    parameter int unsigned SETS = 1024,
    parameter int unsigned SWAP_ENTRIES = 4,
    localparam int unsigned EvictCountW = $clog2(RSV_ROW_ENTRIES + 1),
    localparam int unsigned WayEvictW = $clog2(NUM_WAYS + 1),
    localparam int unsigned BankCreditW = $clog2(DA_QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic powered,
    input logic enable,

    // swap ops behind indirect hits, with the swap ops in stages 2 to 4
    input  logic             swap_push,
    // only the line and its routing fields are queued
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_req_t        swap_push_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [1:0] swap_in_pipe,
    input  logic       [1:0] request_in_pipe,
    input  logic             swap_pop,
    output logic             swap_valid,
    output line_addr_t       swap_line,
    output part_t            swap_part,
    output bucket_t          swap_bucket,
    output logic             swap_room,
    output logic             swap_request_ok,

    // stage 1: row read
    input logic     read_en,
    input set_idx_t read_set,

    // stage 3: compare, and the reserve location that a fill would place its victim in
    // the fields of the ops pass through unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  pipe_op_t s3_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     s3_place_locked,
    output set_idx_t s3_place_set,
    output way_t     s3_place_way,

    // stage 4: the op and the normal-storage facts around it
    input  logic         s4_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  pipe_op_t     s4_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         s4_draining,
    input  logic         s4_alloc_ok,
    input  logic         s4_normal_hit,
    // the way and tree bits of the choice are for the normal row
    /* verilator lint_off UNUSEDSIGNAL */
    input  fill_choice_t s4_choice,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         unit_locked,
    input  logic         s4_commit,
    output rsv_plan_t    s4_plan,

    // walker slots: filter, room, and write-backs from the normal ways or the reserve row
    input  line_addr_t                                    walk_base,
    input  line_addr_t                                    walk_limit,
    input  logic       [NUM_BUCKETS-1:0]                  walk_buckets,
    input  logic       [    WBB_IDX_W:0]                  wbb_room,
    input  logic       [BankCreditW-1:0]                  bank_credit       [DA_BANKS],
    input  logic       [  WayEvictW-1:0]                  s4_way_evict_count,
    input  logic       [   DA_BANKS-1:0][  WayEvictW-1:0] s4_way_evict_bank,
    output logic       [EvictCountW-1:0]                  s4_evict_count,
    output logic       [   DA_BANKS-1:0][EvictCountW-1:0] s4_evict_bank,
    output logic                                          walk_room_ok,
    output rsv_mask_t                                     walk_covered,

    // stage 5: the entries of the row written, for a walker slot's write-backs
    output line_addr_t s5_lines[RSV_ROW_ENTRIES]
);

  localparam int unsigned SwapCountW = $clog2(SWAP_ENTRIES + 1);

  // swap queue
  typedef struct packed {
    line_addr_t line;
    part_t part;
    bucket_t bucket;
  } swap_entry_t;

  swap_entry_t swap_head;
  swap_entry_t swap_push_data;
  logic swap_empty;
  // room is judged from the count and the ops on their way back
  /* verilator lint_off UNUSEDSIGNAL */
  logic swap_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SwapCountW-1:0] swap_count;

  assign swap_push_data = '{
          line: swap_push_req.line,
          part: swap_push_req.part,
          bucket: swap_push_req.bucket
      };
  assign swap_room = ((SwapCountW + 2)'(swap_count) + (SwapCountW + 2)'(swap_push) +
                      (SwapCountW + 2)'(swap_in_pipe)) < (SwapCountW + 2)'(SWAP_ENTRIES);

  // A request enters only while the queue has an entry for it and for every op ahead of it
  // that may still push, so the swap of every indirect hit finds room at stage 4.
  assign swap_request_ok = ((SwapCountW + 2)'(swap_count) + (SwapCountW + 2)'(swap_push) +
                            (SwapCountW + 2)'(swap_in_pipe) + (SwapCountW + 2)'(request_in_pipe)) <
      (SwapCountW + 2)'(SWAP_ENTRIES);

  idl_fifo #(
      .WIDTH($bits(swap_entry_t)),
      .DEPTH(SWAP_ENTRIES)
  ) u_swap_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (swap_push),
      .push_data(swap_push_data),
      .full     (swap_full),
      .pop      (swap_pop),
      .pop_data (swap_head),
      .empty    (swap_empty),
      .count    (swap_count)
  );

  assign swap_valid  = !swap_empty;
  assign swap_line   = swap_head.line;
  assign swap_part   = swap_head.part;
  assign swap_bucket = swap_head.bucket;

  // request of the op in stage 4
  set_idx_t s2_set;
  line_addr_t s3_lines[RSV_ROW_ENTRIES];
  logic s3_forward;
  logic s4_place_locked;
  rsv_request_t request;
  rsv_mask_t covered;
  logic [EvictCountW-1:0] row_evict_count;
  logic [DA_BANKS-1:0][EvictCountW-1:0] row_evict_bank;
  way_t s4_ways[RSV_ROW_ENTRIES];
  // the write strobe is for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic s5_write;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    s4_place_locked <= s3_place_locked;
  end

  always_comb begin
    request = '0;
    unique case (s4_op.src)
      PSRC_NEW, PSRC_REPLAY: begin
        request.op = (s4_draining && (s4_op.req.op != LREQ_READ)) ? RSV_OP_CLEAN : RSV_OP_LOOKUP;
      end
      PSRC_SWAP: request.op = RSV_OP_SWAP;
      PSRC_FILL: request.op = RSV_OP_INSTALL;
      PSRC_ECC:  request.op = (s4_op.ecc_way < WAY_W'(NUM_WAYS)) ? RSV_OP_NONE : RSV_OP_DROP;
      // every initialization slot clears its group's reserve row as well
      default: begin
        if (s4_op.walk.op == WALK_INIT) begin
          request.op = RSV_OP_INIT;
        end else if (s4_op.walk.rsv_row) begin
          request.op = RSV_OP_WALK;
        end
      end
    endcase
    request.write = (s4_op.req.op != LREQ_READ);
    request.normal_hit = s4_normal_hit;
    request.alloc_ok = s4_alloc_ok;
    request.victim_ok = (s4_choice.allowed != '0);
    request.victim_valid = s4_choice.valid;
    request.victim_dirty = s4_choice.dirty;
    request.victim_line = s4_choice.line;
    request.enable = enable;
    request.unit_locked = unit_locked;
    request.place_locked = s4_place_locked;
    request.walk_invalidate = (s4_op.walk.op != WALK_CLEAN);
    request.walk_covered = covered;
  end

  idl_rsv_store #(
      .SETS(SETS)
  ) u_rsv (
      .clk         (clk),
      .rst_n       (rst_n),
      .powered     (powered),
      .read_en     (read_en),
      .read_set    (read_set),
      .s2_set      (s2_set),
      .s3_line     (s3_op.req.line),
      .s3_lines    (s3_lines),
      .s3_forward  (s3_forward),
      .s3_place_set(s3_place_set),
      .s3_place_way(s3_place_way),
      .s4_valid    (s4_valid),
      .s4_request  (request),
      .s4_plan     (s4_plan),
      .s4_commit   (s4_commit),
      .s5_write    (s5_write),
      .s5_lines    (s5_lines)
  );

  // walker slots of reserve rows
  always_comb begin
    for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
      s4_ways[e] = way_t'(NUM_WAYS) + way_t'(e % NUM_RSV_WAYS);
    end
  end

  idl_rsv_store_walk #(
      .SETS(SETS)
  ) u_walk (
      .clk         (clk),
      .walk_base   (walk_base),
      .walk_limit  (walk_limit),
      .walk_buckets(walk_buckets),
      .s2_set      (s2_set),
      .s3_lines    (s3_lines),
      .s3_forward  (s3_forward),
      .s5_lines    (s5_lines),
      .s3_filter   (s3_op.walk.filter),
      .s3_disable  (s3_op.walk.op == WALK_RSV_DISABLE),
      .s4_evict    (s4_plan.walk_evict),
      .s4_ways     (s4_ways),
      .wbb_room    (wbb_room),
      .bank_credit (bank_credit),
      .covered     (covered),
      .evict_count (row_evict_count),
      .evict_bank  (row_evict_bank),
      .room_ok     (walk_room_ok)
  );

  assign walk_covered = covered;

  always_comb begin
    if (s4_op.walk.rsv_row) begin
      s4_evict_count = row_evict_count;
      s4_evict_bank  = row_evict_bank;
    end else begin
      s4_evict_count = EvictCountW'(s4_way_evict_count);
      for (int b = 0; b < DA_BANKS; b++) begin
        s4_evict_bank[b] = EvictCountW'(s4_way_evict_bank[b]);
      end
    end
  end

endmodule
