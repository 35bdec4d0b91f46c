rtl/pkg/mk_fp_pkg.sv
rtl/fp/mk_fp_lzc.sv
rtl/fp/mk_fp_align.sv
rtl/fp/mk_fp_round.sv
rtl/fp/mk_fp_normalize.sv
rtl/fp/mk_fp_fma.sv
