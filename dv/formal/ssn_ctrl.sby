[tasks]
hosts2
hosts3

[options]
mode prove
# The lemmas tie the controller's state, check step and drain count to the harness,
# so that an induction length of 8 covers the whole check of three hosts.
depth 8

[engines]
smtbmc yices

[script]
hosts2: read_slang -GNUM_HOSTS=2 --top rlb_ssn_formal_ctrl -f dv/formal/rlb_ssn_formal.f
hosts3: read_slang -GNUM_HOSTS=3 -GHOST_IN_LANES=128'h010302 -GHOST_OUT_LANES=128'h020103 -GNETWORK_LATENCY=13 --top rlb_ssn_formal_ctrl -f dv/formal/rlb_ssn_formal.f
prep -top rlb_ssn_formal_ctrl

[files]
rtl rtl
dv/formal dv/formal
