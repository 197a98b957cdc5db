[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top rlb_formal_block +incdir+rtl -f rtl/rlb_files.f rlb_formal_apb_master.sv rlb_formal_block.sv
prep -top rlb_formal_block

[files]
rtl
dv/formal/rlb_formal_apb_master.sv
dv/formal/rlb_formal_block.sv
