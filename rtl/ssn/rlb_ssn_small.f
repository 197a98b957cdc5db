-f rtl/ssn/rlb_ssn_files.f
-GBUS_WIDTH=16
-GNUM_HOSTS=2
-GHOST_IN_LANES="128'h00000000000000000000000000000404"
-GHOST_OUT_LANES="128'h00000000000000000000000000000404"
-GHOP_STAGES="128'h00000000000000000000000000000000"
-GMAX_PACKET_BITS=256
