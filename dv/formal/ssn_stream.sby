[tasks]
bw8
bw9

[options]
mode prove
# The lemmas tie the node's position, runs, packet kinds and slice buffer to the
# harness, so an induction length of 6 covers the four-cycle bus pipeline and the
# slice hand-over.
depth 6

# Bitwuzla, because Yices needs more than four minutes for the induction of bw9.
[engines]
smtbmc bitwuzla

[script]
bw8: read_slang --top rlb_ssn_formal_stream -f dv/formal/rlb_ssn_formal.f
bw9: read_slang -GBUS_WIDTH=9 -GMAX_PACKET_BITS=20 -GIN_LANES=3 -GOUT_LANES=1 --top rlb_ssn_formal_stream -f dv/formal/rlb_ssn_formal.f
prep -top rlb_ssn_formal_stream
memory_map
opt -fast

[files]
rtl rtl
dv/formal dv/formal
