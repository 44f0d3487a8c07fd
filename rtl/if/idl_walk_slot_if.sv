interface idl_walk_slot_if;
  import idl_pkg::*;

  logic valid;
  logic ready;
  walk_slot_t slot;

  modport walker(output valid, output slot, input ready);
  modport pipe(input valid, input slot, output ready);
endinterface
