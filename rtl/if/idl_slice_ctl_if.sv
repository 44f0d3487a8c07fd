interface idl_slice_ctl_if;
  import idl_pkg::*;

  // maintenance walk
  logic walk_start;
  walk_op_e walk_op;
  walk_filter_e walk_filter;
  line_addr_t walk_base;
  line_addr_t walk_limit;
  logic [NUM_BUCKETS-1:0] walk_buckets;
  logic [STEAL_W-1:0] walk_steal;
  logic walk_busy;
  logic walk_done;

  // miss entries allocated before a mark
  logic mshr_mark;
  logic mshr_marked_clear;

  // slice state
  logic tags_ready;
  logic idle;

  modport ctl(
      output walk_start,
      output walk_op,
      output walk_filter,
      output walk_base,
      output walk_limit,
      output walk_buckets,
      output walk_steal,
      input walk_busy,
      input walk_done,
      output mshr_mark,
      input mshr_marked_clear,
      input tags_ready,
      input idle
  );
  modport slice(
      input walk_start,
      input walk_op,
      input walk_filter,
      input walk_base,
      input walk_limit,
      input walk_buckets,
      input walk_steal,
      output walk_busy,
      output walk_done,
      input mshr_mark,
      output mshr_marked_clear,
      output tags_ready,
      output idle
  );
endinterface
