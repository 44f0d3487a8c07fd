interface idl_walker_ctl_if;
  import idl_pkg::*;

  logic start;
  walk_op_e op;
  walk_filter_e filter;
  line_addr_t range_base;
  line_addr_t range_limit;
  logic [NUM_BUCKETS-1:0] bucket_mask;
  logic busy;
  logic done;

  modport ctl(
      output start,
      output op,
      output filter,
      output range_base,
      output range_limit,
      output bucket_mask,
      input busy,
      input done
  );
  modport walker(
      input start,
      input op,
      input filter,
      input range_base,
      input range_limit,
      input bucket_mask,
      output busy,
      output done
  );
endinterface
