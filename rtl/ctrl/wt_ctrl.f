rtl/ctrl/wt_ctrl_pkg.sv
rtl/ctrl/wt_axil_slave.sv
rtl/ctrl/wt_regs.sv
rtl/ctrl/wt_epoch.sv
rtl/ctrl/wt_rate_meter.sv
rtl/ctrl/wt_policy_match.sv
rtl/ctrl/wt_counters.sv
rtl/ctrl/wt_ctrl.sv
