rtl/pkg/mk_fp_pkg.sv
rtl/fp/mk_fp_lzc.sv
rtl/fp/mk_fp_align.sv
rtl/fp/mk_fp_round.sv
rtl/fp/mk_fp_normalize.sv
rtl/fp/mk_fp_dequant.sv
rtl/fp/mk_fp_max.sv
rtl/fp/mk_fp_widen.sv
rtl/fp/mk_fp_narrow.sv
rtl/fp/mk_fp_divide_step.sv
rtl/fp/mk_fp_divide.sv
