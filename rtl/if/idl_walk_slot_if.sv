interface idl_walk_slot_if;
  import idl_pkg::*;

  logic valid;
  logic ready;
  walk_slot_t slot;
  logic hold;

  modport walker(output valid, output slot, input ready, input hold);
  modport pipe(input valid, input slot, output ready, output hold);
endinterface
