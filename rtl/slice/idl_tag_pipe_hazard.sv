module idl_tag_pipe_hazard
  import idl_pkg::*;
(
    input line_addr_t line,

    input mshr_status_t [MSHR_ENTRIES-1:0] mshr_status,
    input line_status_t [ WBB_ENTRIES-1:0] wbb_status,

    output logic      mshr_match,
    output mshr_idx_t mshr_idx,
    output logic      mshr_read_ok,
    output logic      mshr_write_ok,
    output logic                   wbb_match,
    output logic [WBB_ENTRIES-1:0] wbb_hit,
    output logic                   mshr_multi
);

  logic [MSHR_ENTRIES-1:0] mshr_hit;

  always_comb begin
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      mshr_hit[i] = mshr_status[i].valid && (mshr_status[i].line == line);
    end
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      wbb_hit[i] = wbb_status[i].valid && (wbb_status[i].line == line);
    end
  end

  // at most one live entry per line, so an or-reduce picks it
  always_comb begin
    mshr_idx = '0;
    mshr_read_ok = 1'b0;
    mshr_write_ok = 1'b0;
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      if (mshr_hit[i]) begin
        mshr_idx |= MSHR_IDX_W'(i);
        mshr_read_ok |= mshr_status[i].read_merge_ok;
        mshr_write_ok |= mshr_status[i].write_merge_ok;
      end
    end
  end

  assign mshr_match = |mshr_hit;
  assign mshr_multi = (mshr_hit & (mshr_hit - 1'b1)) != '0;
  assign wbb_match  = |wbb_hit;

endmodule
