[tasks]
stages0
stages1
stages2

[options]
mode prove
# The harness compares after its own delay line has filled, so an induction
# length of STAGES + 1 covers every register of the hop.
depth 4

[engines]
smtbmc yices

[script]
stages0: read_slang -GBUS_WIDTH=8 -GSTAGES=0 --top rlb_ssn_formal_hop -f dv/formal/rlb_ssn_formal.f
stages1: read_slang -GBUS_WIDTH=8 -GSTAGES=1 --top rlb_ssn_formal_hop -f dv/formal/rlb_ssn_formal.f
stages2: read_slang -GBUS_WIDTH=8 -GSTAGES=2 --top rlb_ssn_formal_hop -f dv/formal/rlb_ssn_formal.f
prep -top rlb_ssn_formal_hop

[files]
rtl rtl
dv/formal dv/formal
