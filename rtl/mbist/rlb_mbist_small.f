-f rtl/mbist/rlb_mbist_files.f
-GNUM_MEMS=1
-GMEM_ROWS="128'h00000000000000000000000000000040"
-GMEM_COL_MUX="128'h00000000000000000000000000000004"
-GMEM_DATA_WIDTH="128'h00000000000000000000000000000020"
-GMEM_SPARE_ROWS="128'h00000000000000000000000000000001"
-GMEM_SPARE_IOS="128'h00000000000000000000000000000001"
-GMEM_READ_LATENCY="128'h00000000000000000000000000000001"
