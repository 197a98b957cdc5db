[tasks]
hosts2 prove
hosts3 prove
reach

[options]
prove: mode prove
# A session end after reset needs the request, the check of two hosts, SETTLE and a finish.
reach: mode cover
reach: depth 16

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
hosts2: read_slang -GNUM_HOSTS=2 --top rlb_ssn_formal_done -f dv/formal/rlb_ssn_formal.f
reach: read_slang -GNUM_HOSTS=2 --top rlb_ssn_formal_done -f dv/formal/rlb_ssn_formal.f
hosts3: read_slang -GNUM_HOSTS=3 -GHOST_IN_LANES=128'h010302 -GHOST_OUT_LANES=128'h020103 -GNETWORK_LATENCY=13 --top rlb_ssn_formal_done -f dv/formal/rlb_ssn_formal.f
prep -top rlb_ssn_formal_done

[files]
rtl rtl
dv/formal dv/formal
