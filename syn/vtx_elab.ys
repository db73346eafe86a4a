# =============================================================================
# vtx_elab.ys
# Structural checks of the whole vertex finder
# =============================================================================
read_slang --allow-use-before-declare -I rtl/include -f rtl/fu_vtx.f --top fu_vtx_top
hierarchy -check -top fu_vtx_top
proc

# A net driven from two processes is reported before opt_clean can remove it
# as unused, which hides a shared loop variable.
check -assert -noinit
flatten
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Reset synchronizer structure, last because it splits the nets
tcl syn/reset_check.tcl
