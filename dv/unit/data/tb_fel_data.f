rtl/fel_pkg.sv
rtl/fel_secded_pkg.sv
rtl/fel_secded_enc.sv
rtl/fel_secded_dec.sv
rtl/fel_ram_1p.sv
rtl/fel_atomic_alu.sv
rtl/fel_data_merge.sv
rtl/fel_data_lane.sv
rtl/fel_data_ecc_report.sv
rtl/fel_data.sv
rtl/macros/fakeram7_2048x39.sv
dv/unit/data/tb_fel_data.sv
