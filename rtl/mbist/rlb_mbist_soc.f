-f rtl/mbist/rlb_mbist_files.f
-GNUM_MEMS=4
-GMEM_ROWS="128'h00000000000000000040010000800100"
-GMEM_COL_MUX="128'h00000000000000000001000800040004"
-GMEM_DATA_WIDTH="128'h00000000000000000010002700400020"
-GMEM_SPARE_ROWS="128'h00000000000000000001000200020002"
-GMEM_SPARE_IOS="128'h00000000000000000000000100020002"
-GMEM_READ_LATENCY="128'h00000000000000000001000100020001"
