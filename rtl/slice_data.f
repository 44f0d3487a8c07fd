rtl/slice/idl_data_array_pkg.sv
rtl/slice/idl_ecc_enc.sv
rtl/slice/idl_ecc_dec.sv
rtl/slice/idl_data_array_bank.sv
rtl/slice/idl_data_array.sv
rtl/slice/idl_atomic.sv
