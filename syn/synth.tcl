# =============================================================================
# synth.tcl
# Yosys synthesis of the full design to ASAP7 cells
# =============================================================================
yosys -import

set top        $::env(FU_SYNTH_TOP)
set file_list  $::env(FU_SYNTH_FILELIST)
set include    $::env(FU_SYNTH_INCLUDE)
set out        $::env(FU_SYNTH_OUT)
set period     $::env(FU_SYNTH_PERIOD)
set slang_args $::env(FU_SYNTH_SLANG_ARGS)
set extra      $::env(FU_SYNTH_EXTRA)
set platform   $::env(FLOW_HOME)/platforms/asap7
set lib_dir    $platform/lib/NLDM

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
set std_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]
set seq_lib    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set macro_libs [lsort [glob $lib_dir/fakeregfile*.lib]]

set dont_use_args [list]
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $cell
}
set liberty_args [list]
foreach lib [concat $std_libs $macro_libs] {
  lappend liberty_args -liberty $lib
}

read_liberty -overwrite -setattr liberty_cell -lib {*}$std_libs {*}$macro_libs

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
# The shared localparam files are included inside module bodies, after the
# port lists that use them.
read_slang -D SYNTHESIS -D FU_ASAP7_MACROS --keep-hierarchy --ignore-assertions \
  --allow-use-before-declare --top $top -I $include -f $file_list {*}$extra {*}$slang_args
# Initial values have no meaning on the chip
setattr -unset init
hierarchy -check -top $top

# Units below the top keep their boundary, so the report can count them.
# The hierarchical run keeps unit boundaries for the per-unit figures. The
# flattened run optimizes across them, as the layout flow does, and gives the
# total that is compared with the cell target.
if {$::env(FU_SYNTH_FLATTEN) == 0} {
  set units [tee -q -s result.string select -list-mod $top/t:* %M]
  foreach unit $units {
    if {![rtlil::has_attr -mod $unit liberty_cell] && ![rtlil::has_attr -mod $unit blackbox]} {
      setattr -mod -set keep_hierarchy 1 $unit
    }
  }
}

# -----------------------------------------------------------------------------
# Generic synthesis
# -----------------------------------------------------------------------------
synth -top $top -flatten -run :fine -noabc \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v

# An array left in flops over the limit means a wrapper missed its macro.
json -o $out/memories.json
exec python3 $::env(FLOW_HOME)/scripts/mem_dump.py --max-bits 4096 $out/memories.json \
  >@ stdout

synth -top $top -run fine: -noabc \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
opt -purge

# -----------------------------------------------------------------------------
# Technology mapping
# -----------------------------------------------------------------------------
techmap -map $platform/yoSys/cells_latch_R.v
dfflibmap -liberty $seq_lib {*}$dont_use_args
opt
setundef -zero

set constraints [open $out/abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$liberty_args {*}$dont_use_args \
  -constr $out/abc.constr -D $period

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

# -----------------------------------------------------------------------------
# Reports and netlist
# -----------------------------------------------------------------------------
tee -o $out/check.txt check -mapped
tee -o $out/stat.txt stat -top $top {*}$liberty_args
tee -q -o $out/stat.json stat -json -top $top {*}$liberty_args
write_verilog -noexpr -noattr -nohex -nodec $out/$top.v
