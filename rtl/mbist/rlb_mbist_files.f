rtl/mbist/rlb_mbist_pkg.sv
rtl/mbist/rlb_mbist_cfg_if.sv
rtl/mbist/rlb_mbist_stat_if.sv
rtl/mbist/rlb_mbist_seq_if.sv
rtl/mbist/rlb_mbist_op_if.sv
rtl/mbist/rlb_mbist_port_if.sv
rtl/mbist/rlb_mbist_fail_if.sv
rtl/mbist/rlb_mbist_bira_if.sv
rtl/mbist/rlb_mbist_log_if.sv
rtl/mbist/rlb_mbist_mem_if.sv
rtl/mbist/rlb_mbist_regfile.sv
rtl/mbist/rlb_mbist_ctrl.sv
rtl/mbist/rlb_mbist_seq.sv
rtl/mbist/rlb_mbist_port.sv
rtl/mbist/rlb_mbist_bira.sv
rtl/mbist/rlb_mbist_fail_log.sv
rtl/mbist/rlb_mbist_top.sv
