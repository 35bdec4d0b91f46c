rtl/pkg/mk_pkg.sv
rtl/pkg/mk_fp_pkg.sv
rtl/fp/mk_fp_lzc.sv
rtl/fp/mk_fp_round.sv
rtl/fp/mk_fp_normalize.sv
rtl/fp/mk_fp_divide_step.sv
rtl/fp/mk_fp_divide.sv
rtl/fp/mk_fp_add.sv
rtl/fp/mk_fp_sqrt_step.sv
rtl/fp/mk_fp_sqrt.sv
rtl/fp/mk_fp_quotient.sv
rtl/fp/mk_opt_fold.sv
rtl/fp/mk_opt_scalar.sv
rtl/fp/mk_opt_fold_chk.sv
