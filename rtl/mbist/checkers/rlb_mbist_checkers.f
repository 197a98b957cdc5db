rtl/mbist/checkers/rlb_mbist_apb_checker.sv
rtl/mbist/checkers/rlb_mbist_bira_checker.sv
rtl/mbist/checkers/rlb_mbist_ctrl_checker.sv
rtl/mbist/checkers/rlb_mbist_log_checker.sv
rtl/mbist/checkers/rlb_mbist_port_checker.sv
rtl/mbist/checkers/rlb_mbist_seq_checker.sv
rtl/mbist/checkers/rlb_mbist_ctrl_cover.sv
rtl/mbist/checkers/rlb_mbist_seq_cover.sv
rtl/mbist/checkers/rlb_mbist_port_cover.sv
rtl/mbist/checkers/rlb_mbist_log_cover.sv
rtl/mbist/checkers/rlb_mbist_bira_cover.sv
rtl/mbist/checkers/rlb_mbist_regfile_cover.sv
