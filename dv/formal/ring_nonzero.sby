[tasks]
ring16
ring17
ring24
small

[options]
mode prove

[engines]
abc pdr

[script]
ring16: read_slang -GDECOMP_WIDTH=16 --top rlb_formal_ring -f dv/formal/rlb_formal_datapath.f
ring17: read_slang -GDECOMP_WIDTH=17 --top rlb_formal_ring -f dv/formal/rlb_formal_datapath.f
ring24: read_slang -GDECOMP_WIDTH=24 --top rlb_formal_ring -f dv/formal/rlb_formal_datapath.f
small: read_slang -GPRPG_WIDTH=32 -GDECOMP_WIDTH=64 --top rlb_formal_ring -f dv/formal/rlb_formal_datapath.f
prep -top rlb_formal_ring

[files]
rtl rtl
dv/formal dv/formal
