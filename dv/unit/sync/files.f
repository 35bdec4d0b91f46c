rtl/lib/mk_sync_2ff.sv
