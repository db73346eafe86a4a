# =============================================================================
# elab.ys
# Structural checks of the whole design
# =============================================================================
read_slang --allow-use-before-declare -I rtl/include -f rtl/fu.f --top fu_top
hierarchy -check -top fu_top
proc
flatten
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Reset synchronizer structure, last because it splits the nets
tcl syn/reset_check.tcl
