[options]
mode prove
depth 1
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang --top formal_age_miter_libraries mk_pkg.sv formal_age_miter.sv -v original=original.sv -v mutant=mutant.sv
prep -top formal_age_miter

[files]
mk_pkg.sv rtl/pkg/mk_pkg.sv
formal_age_miter.sv formal/update_table/formal_age_miter.sv
original.sv rtl/port/mk_update_table_age.sv
mutant.sv $MUTANT_COPY/rtl/port/mk_update_table_age.sv
