-f rtl/ssn/rlb_ssn_files.f
dv/formal/rlb_ssn_formal_count.sv
