[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top rlb_formal_block -G MASK_ENTRIES=2 -G PROVE_ABORT=0 -G PROVE_MASK=1 +incdir+rtl -f rtl/rlb_files.f rlb_formal_apb_master.sv rlb_formal_block.sv
prep -top rlb_formal_block

[files]
rtl
dv/formal/rlb_formal_apb_master.sv
dv/formal/rlb_formal_block.sv
