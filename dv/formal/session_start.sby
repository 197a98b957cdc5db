[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top rlb_formal_session +incdir+rtl -f rtl/rlb_files.f rlb_formal_session.sv
prep -top rlb_formal_session

[files]
rtl
dv/formal/rlb_formal_session.sv
