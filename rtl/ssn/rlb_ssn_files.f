rtl/ssn/rlb_ssn_pkg.sv
rtl/ssn/rlb_ssn_cfg_if.sv
rtl/ssn/rlb_ssn_stat_if.sv
rtl/ssn/rlb_ssn_ctl_if.sv
rtl/ssn/rlb_ssn_bus_if.sv
rtl/ssn/rlb_ssn_scan_if.sv
rtl/ssn/rlb_ssn_result_if.sv
rtl/ssn/rlb_ssn_regfile.sv
rtl/ssn/rlb_ssn_ctrl.sv
rtl/ssn/rlb_ssn_hop.sv
rtl/ssn/rlb_ssn_node.sv
rtl/ssn/rlb_ssn_scan.sv
rtl/ssn/rlb_ssn_host.sv
rtl/ssn/rlb_ssn_top.sv
