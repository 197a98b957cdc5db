[tasks]
lanes2
lanes3

[options]
mode prove
# The lemmas tie the unit's window state and count to the harness's timeline, so an
# induction length of 8 covers the three-cycle trailer pipeline and the shift stage.
depth 8

[engines]
smtbmc yices

[script]
lanes2: read_slang --top rlb_ssn_formal_scan -f dv/formal/rlb_ssn_formal.f
lanes3: read_slang -GIN_LANES=3 -GOUT_LANES=1 --top rlb_ssn_formal_scan -f dv/formal/rlb_ssn_formal.f
prep -top rlb_ssn_formal_scan

[files]
rtl rtl
dv/formal dv/formal
