rtl/checkers/rlb_session_checker.sv
rtl/checkers/rlb_pattern_checker.sv
rtl/checkers/rlb_chain_checker.sv
rtl/checkers/rlb_capture_checker.sv
rtl/checkers/rlb_apb_checker.sv
rtl/checkers/rlb_compactor_checker.sv
rtl/checkers/rlb_misr_checker.sv
rtl/checkers/rlb_session_cover.sv
rtl/checkers/rlb_capture_cover.sv
rtl/checkers/rlb_chain_cover.sv
rtl/checkers/rlb_pattern_cover.sv
rtl/checkers/rlb_compactor_cover.sv
rtl/checkers/rlb_regfile_cover.sv
