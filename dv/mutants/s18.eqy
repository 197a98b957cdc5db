# Streaming-scan node: reset value of the current packet kind
# The mutant writes '0 where the reset writes the literal of PHASE_PATTERN with
# both flags low, which packs to the same zero. The runner links gold to an
# unchanged copy of the repository and gate to the mutated one, so the paths
# below resolve from the proof folder.

[gold]
read_slang --top rlb_ssn_node_flat gold/rtl/ssn/rlb_ssn_pkg.sv gold/rtl/ssn/rlb_ssn_cfg_if.sv gold/rtl/ssn/rlb_ssn_ctl_if.sv gold/rtl/ssn/rlb_ssn_bus_if.sv gold/rtl/ssn/rlb_ssn_scan_if.sv gold/rtl/ssn/rlb_ssn_node.sv gold/dv/mutants/rlb_ssn_node_flat.sv
prep -top rlb_ssn_node_flat
flatten
opt_clean

[gate]
read_slang --top rlb_ssn_node_flat gate/rtl/ssn/rlb_ssn_pkg.sv gate/rtl/ssn/rlb_ssn_cfg_if.sv gate/rtl/ssn/rlb_ssn_ctl_if.sv gate/rtl/ssn/rlb_ssn_bus_if.sv gate/rtl/ssn/rlb_ssn_scan_if.sv gate/rtl/ssn/rlb_ssn_node.sv gold/dv/mutants/rlb_ssn_node_flat.sv
prep -top rlb_ssn_node_flat
flatten
opt_clean

# Match the nets of both copies by name and prove each partition by induction.
# Both netlists are the same once the reset constant is folded, so every
# partition is small.
[strategy sat]
use sat
depth 5
