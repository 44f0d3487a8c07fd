module idl_data_array
  import idl_pkg::*;
  import idl_data_array_pkg::*;
#(
    parameter int unsigned SETS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic powered,

    idl_da_cmd_if.array   cmd_if,
    idl_slice_rsp_if.src  rsp_if,
    idl_wbb_data_if.src   wbb_if,
    idl_da_merge_if.array merge_if,

    // write-back buffer lines, for the ecc events of walk reads
    input line_status_t [WBB_ENTRIES-1:0] wbb_status,

    // ecc event of one line
    output logic       ecc_corrected,
    output logic       ecc_uncorrectable,
    output line_addr_t ecc_line
);

  localparam int unsigned RspDepth = 4;
  localparam int unsigned RspCountW = $clog2(RspDepth + 1);

  // bank ports
  logic           [DA_BANKS-1:0] push;
  da_entry_t      [DA_BANKS-1:0] push_entry;
  logic           [DA_BANKS-1:0] pop;
  logic           [DA_BANKS-1:0] issue_want;
  da_out_t        [DA_BANKS-1:0] issue_outputs;
  logic           [DA_BANKS-1:0] issue_grant;
  logic           [DA_BANKS-1:0] xfer_valid;
  line_ecc_t      [DA_BANKS-1:0] xfer_line;
  logic           [DA_BANKS-1:0] peer_xfer_take;
  logic           [DA_BANKS-1:0] bank_rsp_valid;
  slice_rsp_t     [DA_BANKS-1:0] bank_rsp;
  logic           [DA_BANKS-1:0] bank_wbb_late;
  logic           [DA_BANKS-1:0] bank_wbb_valid;
  wbb_data_t      [DA_BANKS-1:0] bank_wbb_data;
  logic           [DA_BANKS-1:0] bank_merge_valid;
  da_merge_done_t [DA_BANKS-1:0] bank_merge_done;
  logic           [DA_BANKS-1:0] event_valid;
  da_ecc_event_t  [DA_BANKS-1:0] event_head;
  logic           [DA_BANKS-1:0] event_pop;
  logic           [DA_BANKS-1:0] bank_atomic_valid;
  line_data_t     [DA_BANKS-1:0] bank_atomic_line;
  atomic_desc_t   [DA_BANKS-1:0] bank_atomic_desc;
  line_data_t     [DA_BANKS-1:0] bank_atomic_operand;
  line_data_t                    atomic_new_line;
  line_data_t                    atomic_old_line;
  line_mask_t                    atomic_new_mask;

  // command split
  // A move or swap whose ways sit in different banks takes an entry, and a credit, in each bank.
  logic                          cmd_cross;

  assign cmd_cross = ((cmd_if.cmd.op == DA_MOVE) || (cmd_if.cmd.op == DA_SWAP)) &&
      (cmd_if.cmd.way[0] != cmd_if.cmd.move_way[0]);

  // A walk command goes to each bank that holds one of its dirty ways, and reserve entry e sits
  // in way 12 + e[1:0], so bit 0 of the mask index names the bank in both kinds of row.
  logic [DA_BANKS-1:0] walk_banks;

  always_comb begin
    walk_banks = '0;
    for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
      walk_banks[e%DA_BANKS] |= cmd_if.cmd.walk_mask[e];
    end
  end

  always_comb begin
    for (int bank = 0; bank < DA_BANKS; bank++) begin
      push_entry[bank].cmd = cmd_if.cmd;
      push_entry[bank].move_dest = cmd_cross && (cmd_if.cmd.move_way[0] == 1'(bank));
      if (cmd_if.cmd.op == DA_WALK) begin
        push[bank] = cmd_if.valid && walk_banks[bank];
      end else begin
        push[bank] = cmd_if.valid && ((cmd_if.cmd.way[0] == 1'(bank)) || push_entry[bank].move_dest);
      end
    end
  end

  // credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_if.credit <= '0;
    end else begin
      cmd_if.credit <= pop;
    end
  end

  // issue arbitration
  // Every output takes one command per cycle, so two banks that want a common output alternate.
  // A read or atomic issues only when the answer fifo has room for it and the answer in decode.
  logic                 rsp_push;
  // room is judged from the count and the read in decode
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 rsp_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 rsp_empty;
  logic [RspCountW-1:0] rsp_count;
  logic                 rsp_room;
  logic [ DA_BANKS-1:0] issue_ready;
  logic                 clash;
  logic                 favour;

  assign rsp_push = |bank_rsp_valid;
  assign rsp_room = (rsp_count + RspCountW'(rsp_push)) < RspCountW'(RspDepth);

  always_comb begin
    for (int bank = 0; bank < DA_BANKS; bank++) begin
      issue_ready[bank] = issue_want[bank] && (!issue_outputs[bank].rsp || rsp_room) &&
          !(issue_outputs[bank].wbb && (|bank_wbb_late));
    end
  end

  assign clash = (&issue_ready) && ((issue_outputs[0] & issue_outputs[1]) != '0);
  assign issue_grant[0] = issue_ready[0] && !(clash && favour);
  assign issue_grant[1] = issue_ready[1] && !(clash && !favour);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      favour <= 1'b0;
    end else if (clash) begin
      favour <= !favour;
    end
  end

  // banks
  for (genvar bank = 0; bank < DA_BANKS; bank++) begin : gen_bank
    idl_data_array_bank #(
        .SETS(SETS),
        .BANK(bank)
    ) u_bank (
        .clk            (clk),
        .rst_n          (rst_n),
        .powered        (powered),
        .wbb_status     (wbb_status),
        .push           (push[bank]),
        .push_entry     (push_entry[bank]),
        .pop            (pop[bank]),
        .issue_want     (issue_want[bank]),
        .issue_outputs  (issue_outputs[bank]),
        .issue_grant    (issue_grant[bank]),
        .xfer_valid     (xfer_valid[bank]),
        .xfer_line      (xfer_line[bank]),
        .xfer_take      (peer_xfer_take[DA_BANKS-1-bank]),
        .peer_xfer_valid(xfer_valid[DA_BANKS-1-bank]),
        .peer_xfer_line (xfer_line[DA_BANKS-1-bank]),
        .peer_xfer_take (peer_xfer_take[bank]),
        .rsp_valid      (bank_rsp_valid[bank]),
        .rsp            (bank_rsp[bank]),
        .wbb_late       (bank_wbb_late[bank]),
        .wbb_valid      (bank_wbb_valid[bank]),
        .wbb_data       (bank_wbb_data[bank]),
        .merge_valid    (bank_merge_valid[bank]),
        .merge_done     (bank_merge_done[bank]),
        .event_valid    (event_valid[bank]),
        .event_head     (event_head[bank]),
        .event_pop      (event_pop[bank]),
        .atomic_valid   (bank_atomic_valid[bank]),
        .atomic_line    (bank_atomic_line[bank]),
        .atomic_desc    (bank_atomic_desc[bank]),
        .atomic_operand (bank_atomic_operand[bank]),
        .atomic_new_line(atomic_new_line),
        .atomic_new_mask(atomic_new_mask),
        .atomic_old_line(atomic_old_line)
    );
  end

  // atomic unit
  // Atomics answer and report through outputs that both banks share, so at most one bank starts
  // one per cycle and a single unit serves both. Each bank keeps its own atomics' write slots and
  // takes the result in its slot. The answer has already left from the decode.
  logic       atomic_in_bank;
  // the bank times its own write and answers from the decode, two cycles before the unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic       atomic_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign atomic_in_bank = bank_atomic_valid[1];

  idl_atomic u_atomic (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (|bank_atomic_valid),
      .in_line     (bank_atomic_line[atomic_in_bank]),
      .in_desc     (bank_atomic_desc[atomic_in_bank]),
      .in_data     (bank_atomic_operand[atomic_in_bank]),
      .out_valid   (atomic_out_valid),
      .out_line    (atomic_new_line),
      .out_mask    (atomic_new_mask),
      .out_old_line(atomic_old_line)
  );

  // read answers
  idl_fifo #(
      .WIDTH($bits(slice_rsp_t)),
      .DEPTH(RspDepth)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rsp_push),
      .push_data(bank_rsp_valid[1] ? bank_rsp[1] : bank_rsp[0]),
      .full     (rsp_full),
      .pop      (rsp_if.valid && rsp_if.ready),
      .pop_data (rsp_if.rsp),
      .empty    (rsp_empty),
      .count    (rsp_count)
  );

  assign rsp_if.valid = !rsp_empty;

  // eviction data and merge outcome
  assign wbb_if.valid = |bank_wbb_valid;
  assign wbb_if.data = bank_wbb_valid[1] ? bank_wbb_data[1] : bank_wbb_data[0];

  assign merge_if.valid = |bank_merge_valid;
  assign merge_if.done = bank_merge_valid[1] ? bank_merge_done[1] : bank_merge_done[0];

  // ecc events, alternating between the banks
  logic event_favour;
  logic event_bank;

  assign event_bank   = event_valid[1] && (!event_valid[0] || event_favour);
  assign event_pop[0] = event_valid[0] && !event_bank;
  assign event_pop[1] = event_valid[1] && event_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_favour <= 1'b0;
    end else if (&event_valid) begin
      event_favour <= !event_bank;
    end
  end

  assign ecc_corrected = (|event_valid) && event_head[event_bank].corrected;
  assign ecc_uncorrectable = (|event_valid) && event_head[event_bank].uncorrectable;
  assign ecc_line = event_head[event_bank].line;

endmodule
