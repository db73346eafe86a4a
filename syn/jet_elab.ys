# =============================================================================
# jet_elab.ys
# Structural checks of the elaborated jet engine
# =============================================================================
# The Makefile reads the design at each size of the jet engine, the full size
# and the reduced size of syn/jet_reduced.mk, and then runs this script.
hierarchy -check -top fu_jet_top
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
