[tasks]
tree1
tree2
fold

[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
tree1: read_slang -GNUM_CHAINS=16 -GNUM_CHANNELS=2 -GSINGLE_ERROR=1 --top rlb_formal_response -f dv/formal/rlb_formal_datapath.f
tree2: read_slang -GNUM_CHAINS=130 -GNUM_CHANNELS=2 -GSINGLE_ERROR=1 --top rlb_formal_response -f dv/formal/rlb_formal_datapath.f
fold: read_slang -GNUM_CHAINS=32 -GNUM_CHANNELS=32 -GSINGLE_ERROR=1 --top rlb_formal_response -f dv/formal/rlb_formal_datapath.f
prep -top rlb_formal_response

[files]
rtl rtl
dv/formal dv/formal
