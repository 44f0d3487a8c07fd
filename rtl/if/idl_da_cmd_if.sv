interface idl_da_cmd_if;
  import idl_pkg::*;

  logic valid;
  da_cmd_t cmd;
  logic [DA_BANKS-1:0] credit;

  modport pipe(output valid, output cmd, input credit);
  modport array(input valid, input cmd, output credit);
endinterface
