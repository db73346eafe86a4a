# =============================================================================
# v34.sby
# Equivalence of mutant v34 with the unchanged fu_vtx_peak, by k-induction
# =============================================================================
# run_mutants.sh runs this file in <build>/mutants/v34/sby, where gold/ is the
# unchanged copy and gate/rtl the copy with the v34 line. The library map
# gives each copy of fu_vtx_peak.v its own library, and the configuration
# takes one instance of the miter from each. The two copies share the include
# files of the unchanged copy, which the mutant does not touch.

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --allow-use-before-declare -I include --libmap peak.map fu_formal_vtx_peak_miter.sv peak_config.sv --top fu_formal_vtx_peak_miter_config
prep -top fu_formal_vtx_peak_miter

[files]
include/fu_vtx_defaults.vh gold/rtl/include/fu_vtx_defaults.vh
include/fu_vtx_fields.vh gold/rtl/include/fu_vtx_fields.vh
include/fu_vtx_schedule.vh gold/rtl/include/fu_vtx_schedule.vh
include/fu_vtx_phase.vh gold/rtl/include/fu_vtx_phase.vh
gold/fu_vtx_peak.v gold/rtl/fu_vtx_peak.v
gate/fu_vtx_peak.v gate/rtl/fu_vtx_peak.v
fu_formal_vtx_peak_miter.sv gold/dv/vtx/formal/fu_formal_vtx_peak_miter.sv

[file peak.map]
library gold gold/fu_vtx_peak.v;
library gate gate/fu_vtx_peak.v;

[file peak_config.sv]
config fu_formal_vtx_peak_miter_config;
  design work.fu_formal_vtx_peak_miter;
  instance fu_formal_vtx_peak_miter.u_gold liblist gold;
  instance fu_formal_vtx_peak_miter.u_gate liblist gate;
endconfig
