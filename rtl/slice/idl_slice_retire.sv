module idl_slice_retire
  import idl_pkg::*;
#(
    parameter int unsigned SOURCES = 4,
    parameter int unsigned DEPTH   = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic    [SOURCES-1:0] event_valid,
    input  bucket_t [SOURCES-1:0] event_bucket,
    output logic    [SOURCES-1:0] event_ready,

    idl_retire_if.src out
);

  localparam int unsigned SrcW = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int unsigned CountW = $clog2(DEPTH + 1);

  bucket_t head[SOURCES];
  logic [SOURCES-1:0] empty;
  logic [SOURCES-1:0] full;
  logic [SOURCES-1:0] pop;
  logic [SOURCES-1:0] request;
  // every head of the granted bucket leaves, so the one-hot grant itself is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SOURCES-1:0] grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SrcW-1:0] grant_idx;
  logic grant_valid;
  // the depth check lives in the checker of each queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CountW-1:0] count[SOURCES];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    idl_fifo #(
        .WIDTH(BUCKET_W),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (event_valid[s]),
        .push_data(event_bucket[s]),
        .full     (full[s]),
        .pop      (pop[s]),
        .pop_data (head[s]),
        .empty    (empty[s]),
        .count    (count[s])
    );
  end

  assign event_ready = ~full;
  assign request = ~empty;

  idl_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (1'b1),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  retire_t report;

  always_comb begin
    report.bucket = head[grant_idx];
    report.count  = '0;
    for (int s = 0; s < SOURCES; s++) begin
      pop[s] = request[s] && (head[s] == head[grant_idx]);
      report.count += RETIRE_COUNT_W'(pop[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid  <= 1'b0;
      out.retire <= '0;
    end else begin
      out.valid  <= grant_valid;
      out.retire <= report;
    end
  end

endmodule
