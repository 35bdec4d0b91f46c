rtl/pkg/mk_pkg.sv
rtl/lib/mk_sync_2ff.sv
rtl/ctrl/mk_power_ctrl.sv
rtl/ctrl/mk_power_ctrl_chk.sv
