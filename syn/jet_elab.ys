# =============================================================================
# jet_elab.ys
# Structural checks of the whole jet engine at two sizes
# =============================================================================
read_slang --allow-use-before-declare -I rtl/include -f rtl/fu_jet.f --top fu_jet_top
hierarchy -check -top fu_jet_top
proc

# A net driven from two processes is reported before opt_clean can remove it
# as unused, which hides a shared loop variable.
check -assert -noinit
flatten
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# -----------------------------------------------------------------------------
# Reduced size of syn/jet_reduced.mk
# -----------------------------------------------------------------------------
design -reset
read_slang --allow-use-before-declare -I rtl/include -f rtl/fu_jet.f --top fu_jet_top -G REGIONS=6 -G KEPT=4
hierarchy -check -top fu_jet_top
proc
check -assert -noinit
flatten
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
