interface idl_cfg_if;
  import idl_pkg::*;

  way_mask_t alloc_mask[NUM_PARTITIONS];
  logic [NUM_BUCKETS-1:0] draining;
  logic [MAX_SLICES-1:0] rsv_enable;
  logic drain_share_enable;
  logic [3:0] drain_share;
  logic [7:0] drain_reserve;
  logic [MAX_SLICES-1:0] slice_draining;

  modport src(
      output alloc_mask,
      output draining,
      output rsv_enable,
      output drain_share_enable,
      output drain_share,
      output drain_reserve,
      output slice_draining
  );
  modport dst(
      input alloc_mask,
      input draining,
      input rsv_enable,
      input drain_share_enable,
      input drain_share,
      input drain_reserve,
      input slice_draining
  );
endinterface
