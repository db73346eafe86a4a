# =============================================================================
# m22.eqy
# Equivalence of mutant m22 with the unchanged fu_esum
# =============================================================================
# run_mutants.sh runs this file in <build>/mutants/m22/eqy, where gold/rtl is
# the unchanged copy and gate/rtl the copy with the m22 line. The mutant
# compares with <= where the design compares with <. At equality both
# branches give the same pT, so the clamp is unchanged. The sat strategy skips
# partitions with memories, so memory_map turns the RAM models and register
# arrays into flops.

[gold]
read_slang --allow-use-before-declare -I gold/rtl/include --top fu_esum gold/rtl/fu_ram_1r1w.v gold/rtl/fu_esum_accumulate.v gold/rtl/fu_esum_tracker.v gold/rtl/fu_esum.v
prep -top fu_esum
memory_map
opt_clean

[gate]
read_slang --allow-use-before-declare -I gate/rtl/include --top fu_esum gate/rtl/fu_ram_1r1w.v gate/rtl/fu_esum_accumulate.v gate/rtl/fu_esum_tracker.v gate/rtl/fu_esum.v
prep -top fu_esum
memory_map
opt_clean

[strategy sat]
use sat
depth 5
