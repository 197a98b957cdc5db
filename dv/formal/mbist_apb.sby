[tasks]
mems1
mems2

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
mems1: read_slang --top rlb_mbist_formal_apb -f dv/formal/rlb_mbist_formal.f
mems2: read_slang -GNUM_MEMS=2 -GMEM_ROWS=128'h0003_0002 -GMEM_COL_MUX=128'h0002_0001 -GMEM_DATA_WIDTH=128'h0005_0004 -GMEM_SPARE_ROWS=128'h0000_0002 -GMEM_SPARE_IOS=128'h0002_0001 -GMEM_READ_LATENCY=128'h0002_0001 --top rlb_mbist_formal_apb -f dv/formal/rlb_mbist_formal.f
prep -top rlb_mbist_formal_apb

[files]
rtl rtl
dv/formal dv/formal
