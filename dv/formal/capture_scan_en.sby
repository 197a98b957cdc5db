[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top rlb_formal_capture +incdir+rtl -f rtl/rlb_files.f rlb_formal_capture.sv
prep -top rlb_formal_capture

[files]
rtl
dv/formal/rlb_formal_capture.sv
