rtl/lib/mk_ram_1r1w.sv
rtl/lib/mk_ram_1rw.sv
rtl/lib/mk_ram_1r1w_chk.sv
rtl/lib/mk_ram_1r1w_bank_chk.sv
rtl/lib/mk_ram_1rw_chk.sv
rtl/lib/mk_ram_1rw_bank_chk.sv
dv/unit/ram/ram_1r1w_test.sv
dv/unit/ram/ram_1rw_test.sv
