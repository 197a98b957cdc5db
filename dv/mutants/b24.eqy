# Repair analyzer: value of the unused root slot of the first-set-bit tree
# The tree is indexed from 1, so node[0] is written but never read. The runner
# links gold to an unchanged copy of the repository and gate to the mutated
# one, so the paths below resolve from the proof folder.

[gold]
read_slang --top rlb_mbist_bira_flat gold/rtl/mbist/rlb_mbist_pkg.sv gold/rtl/mbist/rlb_mbist_bira_if.sv gold/rtl/mbist/rlb_mbist_mem_if.sv gold/rtl/mbist/rlb_mbist_bira.sv gold/dv/mutants/rlb_mbist_bira_flat.sv
prep -top rlb_mbist_bira_flat
flatten
opt_clean

[gate]
read_slang --top rlb_mbist_bira_flat gate/rtl/mbist/rlb_mbist_pkg.sv gate/rtl/mbist/rlb_mbist_bira_if.sv gate/rtl/mbist/rlb_mbist_mem_if.sv gate/rtl/mbist/rlb_mbist_bira.sv gold/dv/mutants/rlb_mbist_bira_flat.sv
prep -top rlb_mbist_bira_flat
flatten
opt_clean

# Match the nets of both copies by name and prove each partition by induction.
# Both netlists are the same once node[0] is removed as unused, so every
# partition is small.
[strategy sat]
use sat
depth 5
