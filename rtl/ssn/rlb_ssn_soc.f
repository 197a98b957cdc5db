-f rtl/ssn/rlb_ssn_files.f
-GBUS_WIDTH=32
-GNUM_HOSTS=4
-GHOST_IN_LANES="128'h00000000000000000000000004081010"
-GHOST_OUT_LANES="128'h00000000000000000000000004081010"
-GHOP_STAGES="128'h00000000000000000000000000010001"
-GMAX_PACKET_BITS=1024
