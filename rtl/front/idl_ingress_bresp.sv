module idl_ingress_bresp
  import idl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // new transaction
    input logic    init_valid,
    input wr_txn_t init_txn,

    // progress from the write gather
    input logic    line_issued,
    input wr_txn_t line_issued_txn,
    input logic    data_done,
    input wr_txn_t data_done_txn,
    input logic    data_done_error,

    // write acknowledgements from the response crossbar
    input logic    ack_valid,
    input wr_txn_t ack_txn,
    input logic    ack_error,

    // ID chains of the write transactions
    input  logic    [WR_TXNS-1:0] txn_head,
    input  axi_id_t               txn_id        [WR_TXNS],
    output logic                  txn_retire,
    output wr_txn_t               txn_retire_idx,

    // write response channel
    output logic                     bvalid,
    input  logic                     bready,
    output axi_id_t                  bid,
    output logic    [AXI_RESP_W-1:0] bresp
);

  // a burst touches at most 129 lines
  localparam int unsigned PendingW = 8;

  logic [PendingW-1:0] pending[WR_TXNS];
  logic [WR_TXNS-1:0] all_data;
  logic [WR_TXNS-1:0] any_error;
  logic [WR_TXNS-1:0] complete;
  // the arbiter index is used, the one-hot grant is not
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WR_TXNS-1:0] grant_vec;
  /* verilator lint_on UNUSEDSIGNAL */
  wr_txn_t grant_idx;
  logic grant_any;
  logic out_take;
  logic fire;

  logic b_valid_q;
  axi_id_t b_id_q;
  logic [AXI_RESP_W-1:0] b_resp_q;

  always_comb begin
    for (int t = 0; t < WR_TXNS; t++) begin
      complete[t] = txn_head[t] && all_data[t] && (pending[t] == '0);
    end
  end

  // per transaction progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      all_data  <= '0;
      any_error <= '0;
      for (int t = 0; t < WR_TXNS; t++) begin
        pending[t] <= '0;
      end
    end else begin
      for (int t = 0; t < WR_TXNS; t++) begin
        if (init_valid && (init_txn == WR_TXN_W'(t))) begin
          all_data[t]  <= 1'b0;
          any_error[t] <= 1'b0;
          pending[t]   <= '0;
        end else begin
          pending[t] <= pending[t]
                      + PendingW'(line_issued && (line_issued_txn == WR_TXN_W'(t)))
                      - PendingW'(ack_valid && (ack_txn == WR_TXN_W'(t)));
          if (data_done && (data_done_txn == WR_TXN_W'(t))) begin
            all_data[t] <= 1'b1;
            if (data_done_error) begin
              any_error[t] <= 1'b1;
            end
          end
          if (ack_valid && (ack_txn == WR_TXN_W'(t)) && ack_error) begin
            any_error[t] <= 1'b1;
          end
        end
      end
    end
  end

  // response selection among the complete chain heads
  assign out_take = !b_valid_q || bready;
  assign fire = out_take && grant_any;

  idl_rr_arb #(
      .N(WR_TXNS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (complete),
      .advance    (fire),
      .grant      (grant_vec),
      .grant_idx  (grant_idx),
      .grant_valid(grant_any)
  );

  assign txn_retire = fire;
  assign txn_retire_idx = grant_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (out_take) begin
      b_valid_q <= grant_any;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      b_id_q   <= txn_id[grant_idx];
      b_resp_q <= any_error[grant_idx] ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign bvalid = b_valid_q;
  assign bid = b_id_q;
  assign bresp = b_resp_q;

endmodule
