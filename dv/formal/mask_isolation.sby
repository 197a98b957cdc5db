[tasks]
tree1
tree2

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
tree1: read_slang -GNUM_CHAINS=16 -GNUM_CHANNELS=2 --top rlb_formal_response -f dv/formal/rlb_formal_datapath.f
tree2: read_slang -GNUM_CHAINS=130 -GNUM_CHANNELS=2 --top rlb_formal_response -f dv/formal/rlb_formal_datapath.f
prep -top rlb_formal_response

[files]
rtl rtl
dv/formal dv/formal
