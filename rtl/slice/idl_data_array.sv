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
  da_out_e        [DA_BANKS-1:0] issue_class;
  logic           [DA_BANKS-1:0] issue_grant;
  logic           [DA_BANKS-1:0] xfer_valid;
  line_ecc_t      [DA_BANKS-1:0] xfer_line;
  logic           [DA_BANKS-1:0] peer_xfer_take;
  logic           [DA_BANKS-1:0] bank_rsp_valid;
  slice_rsp_t     [DA_BANKS-1:0] bank_rsp;
  logic           [DA_BANKS-1:0] bank_wbb_valid;
  wbb_data_t      [DA_BANKS-1:0] bank_wbb_data;
  logic           [DA_BANKS-1:0] bank_merge_valid;
  da_merge_done_t [DA_BANKS-1:0] bank_merge_done;
  logic           [DA_BANKS-1:0] event_valid;
  da_ecc_event_t  [DA_BANKS-1:0] event_head;
  logic           [DA_BANKS-1:0] event_pop;

  // command split
  // A move or swap whose ways sit in different banks takes an entry, and a credit, in each bank.
  logic                          cmd_cross;

  assign cmd_cross = ((cmd_if.cmd.op == DA_MOVE) || (cmd_if.cmd.op == DA_SWAP)) &&
      (cmd_if.cmd.way[0] != cmd_if.cmd.move_way[0]);

  always_comb begin
    for (int bank = 0; bank < DA_BANKS; bank++) begin
      push_entry[bank].cmd = cmd_if.cmd;
      push_entry[bank].move_dest = cmd_cross && (cmd_if.cmd.move_way[0] == 1'(bank));
      push[bank] = cmd_if.valid && ((cmd_if.cmd.way[0] == 1'(bank)) || push_entry[bank].move_dest);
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
  // Every output class takes one command per cycle, so two banks that want the same class
  // alternate. A read issues only when the answer fifo has room for it and the read in decode.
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
      issue_ready[bank] = issue_want[bank] && ((issue_class[bank] != DA_OUT_RSP) || rsp_room);
    end
  end

  assign clash = (&issue_ready) && (issue_class[0] == issue_class[1]) &&
      (issue_class[0] != DA_OUT_NONE);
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
        .SETS(SETS)
    ) u_bank (
        .clk            (clk),
        .rst_n          (rst_n),
        .powered        (powered),
        .push           (push[bank]),
        .push_entry     (push_entry[bank]),
        .pop            (pop[bank]),
        .issue_want     (issue_want[bank]),
        .issue_class    (issue_class[bank]),
        .issue_grant    (issue_grant[bank]),
        .xfer_valid     (xfer_valid[bank]),
        .xfer_line      (xfer_line[bank]),
        .xfer_take      (peer_xfer_take[DA_BANKS-1-bank]),
        .peer_xfer_valid(xfer_valid[DA_BANKS-1-bank]),
        .peer_xfer_line (xfer_line[DA_BANKS-1-bank]),
        .peer_xfer_take (peer_xfer_take[bank]),
        .rsp_valid      (bank_rsp_valid[bank]),
        .rsp            (bank_rsp[bank]),
        .wbb_valid      (bank_wbb_valid[bank]),
        .wbb_data       (bank_wbb_data[bank]),
        .merge_valid    (bank_merge_valid[bank]),
        .merge_done     (bank_merge_done[bank]),
        .event_valid    (event_valid[bank]),
        .event_head     (event_head[bank]),
        .event_pop      (event_pop[bank])
    );
  end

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

  // error injection for testbenches
`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  // Flips bit_a, and bit_b unless it is negative, of codeword word (0 to 7) of the line at
  // (set, way); bits 0 to 63 are data and 64 to 71 the check bits. The flips stay until the line is
  // written again. Call it while no command to that line is queued.
  // The C++ harness reaches it as idl_inject_error after setting the scope to this instance.
  export "DPI-C" function idl_inject_error;

  function automatic void idl_inject_error(input int set, input int way, input int word,
                                           input int bit_a, input int bit_b);
    inject_error(set, way, word, bit_a, bit_b);
  endfunction

  function automatic void inject_error(input int set, input int way, input int word, input int bit_a,
                                       input int bit_b);
    line_ecc_t flips;
    flips = '0;
    flips[word*CODEWORD_W+bit_a] = 1'b1;
    if (bit_b >= 0) begin
      flips[word*CODEWORD_W+bit_b] = 1'b1;
    end
    if (way % 2 == 0) begin
      gen_bank[0].u_bank.inject_flips(set_idx_t'(set), way_t'(way), flips);
    end else begin
      gen_bank[1].u_bank.inject_flips(set_idx_t'(set), way_t'(way), flips);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
