rtl/ssn/checkers/rlb_ssn_apb_checker.sv
rtl/ssn/checkers/rlb_ssn_regfile_model.sv
rtl/ssn/checkers/rlb_ssn_regfile_checker.sv
rtl/ssn/checkers/rlb_ssn_ctrl_checker.sv
rtl/ssn/checkers/rlb_ssn_node_checker.sv
rtl/ssn/checkers/rlb_ssn_hop_checker.sv
rtl/ssn/checkers/rlb_ssn_scan_checker.sv
rtl/ssn/checkers/rlb_ssn_network_checker.sv
rtl/ssn/checkers/rlb_ssn_top_checker.sv
rtl/ssn/checkers/rlb_ssn_ctrl_cover.sv
rtl/ssn/checkers/rlb_ssn_node_cover.sv
rtl/ssn/checkers/rlb_ssn_scan_cover.sv
rtl/ssn/checkers/rlb_ssn_regfile_cover.sv
