rtl/check/idl_ecc_dec_chk.sv
rtl/check/idl_data_array_bank_chk.sv
rtl/check/idl_data_array_chk.sv
rtl/check/idl_atomic_chk.sv
