-f rtl/mbist/rlb_mbist_files.f
dv/formal/rlb_formal_apb_master.sv
dv/formal/rlb_mbist_formal_log.sv
dv/formal/rlb_mbist_formal_apb.sv
dv/formal/rlb_mbist_formal_pins.sv
