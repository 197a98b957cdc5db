[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
# The covers of the maximum start from an arbitrary count and need two steps. The first
# failing compare after reset needs the clear, the check, a first load and one more shift.
reach: mode cover
reach: depth 16

[engines]
smtbmc yices

[script]
read_slang -GIN_LANES=2 -GOUT_LANES=2 --top rlb_ssn_formal_count -f dv/formal/rlb_ssn_formal.f
prep -top rlb_ssn_formal_count

[files]
rtl rtl
dv/formal dv/formal
