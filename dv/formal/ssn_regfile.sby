[tasks]
small prove
odd prove
reach

[options]
prove: mode prove
# A refused write, a partial write and a W1C against an event each need a setup and
# a decision cycle after reset.
reach: mode cover
reach: depth 6

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
small: read_slang --top rlb_ssn_formal_regfile -f dv/formal/rlb_ssn_formal.f
reach: read_slang --top rlb_ssn_formal_regfile -f dv/formal/rlb_ssn_formal.f
odd: read_slang -GBUS_WIDTH=13 -GNUM_HOSTS=3 -GHOST_IN_LANES=128'h052001 -GHOST_OUT_LANES=128'h070120 -GHOP_STAGES=128'h000102 -GMAX_PACKET_BITS=200 --top rlb_ssn_formal_regfile -f dv/formal/rlb_ssn_formal.f
prep -top rlb_ssn_formal_regfile

[files]
rtl rtl
dv/formal dv/formal
