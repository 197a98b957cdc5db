[tasks]
mems2
mems3

[options]
mode prove
# The lemmas on the pointers and stored entries make the invariant inductive in one step.
# The base case runs 6 steps so that a wrong head after two takes and a pop shows as a trace.
depth 6

[engines]
smtbmc yices

[script]
mems2: read_slang -GNUM_MEMS=2 --top rlb_mbist_formal_log -f dv/formal/rlb_mbist_formal.f
mems3: read_slang -GNUM_MEMS=3 --top rlb_mbist_formal_log -f dv/formal/rlb_mbist_formal.f
prep -top rlb_mbist_formal_log

[files]
rtl rtl
dv/formal dv/formal
