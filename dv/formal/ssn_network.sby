[tasks]
hosts1 prove
hosts2 prove
reach

[options]
prove: mode prove
# The lemmas tie every node, scan unit and the controller to the harness's own place of
# the words that each host sees. The induction length must exceed the delay D(h) of the
# last host, so that every word and marker in the bus stages entered within the trace:
# 8 for one host (D = 1) and 10 for the second host behind a repeater stage (D = 6).
hosts1: depth 8
hosts2: depth 10
reach: mode cover
reach: depth 24

[engines]
# Yices needed more than three minutes for the two-host task, and Bitwuzla needs
# less than two.
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
hosts1: read_slang --top rlb_ssn_formal_network -f dv/formal/rlb_ssn_formal.f
reach: read_slang --top rlb_ssn_formal_network -f dv/formal/rlb_ssn_formal.f
hosts2: read_slang -GNUM_HOSTS=2 -GHOST_IN_LANES=128'h0101 -GHOST_OUT_LANES=128'h0101 -GHOP_STAGES=128'h0001 --top rlb_ssn_formal_network -f dv/formal/rlb_ssn_formal.f
prep -top rlb_ssn_formal_network

[files]
rtl rtl
dv/formal dv/formal
