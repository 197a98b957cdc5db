-f rtl/ssn/rlb_ssn_files.f
dv/formal/rlb_ssn_formal_shadow.sv
dv/formal/rlb_ssn_formal_phase.sv
dv/formal/rlb_ssn_formal_host_shadow.sv
dv/formal/rlb_ssn_formal_host_start.sv
dv/formal/rlb_ssn_formal_slices.sv
dv/formal/rlb_ssn_formal_scan_unit.sv
dv/formal/rlb_ssn_formal_ctrl_unit.sv
dv/formal/rlb_ssn_formal_count.sv
dv/formal/rlb_ssn_formal_hop.sv
dv/formal/rlb_ssn_formal_stream.sv
dv/formal/rlb_ssn_formal_ctrl.sv
dv/formal/rlb_ssn_formal_scan.sv
dv/formal/rlb_ssn_formal_done.sv
rtl/ssn/checkers/rlb_ssn_regfile_model.sv
dv/formal/rlb_ssn_formal_regfile.sv
dv/formal/rlb_ssn_formal_network.sv
