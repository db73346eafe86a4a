# =============================================================================
# reset_check.tcl
# Reset synchronizer structure of the elaborated block
# =============================================================================
# The check splits every net into single bits, so it runs last.

proc selection {args} {
  return [split [string trim [yosys tee -q -s result.string select -list {*}$args]] "\n"]
}

proc cells_of_types {types} {
  set expression [list t:[lindex $types 0]]
  foreach type [lrange $types 1 end] {
    lappend expression t:$type %u
  }
  return $expression
}

proc object_name {entry} {
  return [string range $entry [expr {[string first / $entry] + 1}] end]
}

set plain_flops {$dff $dffe $sdff $sdffe $sdffce}
set async_pins  [dict create \
  ARST  {$adff $adffe $memrd_v2} \
  ALOAD {$aldff $aldffe} \
  SET   {$dffsr $dffsre} \
  CLR   {$dffsr $dffsre}]
set plain       "a flop without asynchronous reset, set or load"
set failures    [list]

# -----------------------------------------------------------------------------
# Preconditions
# -----------------------------------------------------------------------------
if {[llength [selection t:\$_*]] != 0} {
  lappend failures "fine-grained cells are present, the check reads coarse cells only"
}
if {[llength [selection i:rst_n]] != 1} {
  lappend failures "no single input port rst_n found"
}

yosys splitnets -ports
yosys opt_clean -purge

# -----------------------------------------------------------------------------
# Asynchronous pins
# -----------------------------------------------------------------------------
yosys select -set reset_sources {*}[cells_of_types $plain_flops] %co1:+\[Q\] w:* %i
set pin_nets  0
set pin_cells 0
dict for {pin types} $async_pins {
  set nets [concat [cells_of_types $types] %ci1:+\[$pin\] w:* %i]
  incr pin_nets [llength [selection {*}$nets]]
  incr pin_cells [llength [selection {*}$nets %co1:+[join $types ,]\[$pin\] t:* %i]]
  foreach entry [selection {*}$nets @reset_sources %d] {
    set net     [object_name $entry]
    set cells   [selection w:$net %co1:+[join $types ,]\[$pin\] t:* %i]
    set drivers [lmap cell [selection w:$net %ci1 t:* %i] {object_name $cell}]
    if {[llength $drivers] == 0} {
      set drivers [list [expr {[llength [selection i:$net]] ? "the input port" : "no driver"}]]
    }
    lappend failures [format "%s of cell %s and %d more is on net %s from %s, not from the Q of %s" \
      $pin [object_name [lindex $cells 0]] [expr {[llength $cells] - 1}] $net [join $drivers ", "] \
      $plain]
  }
}
if {$pin_nets == 0} {
  lappend failures "no flop with an asynchronous reset, set or load found"
}

# A flop held in reset follows its load data, which must be a constant.
foreach entry [selection t:\$aldff t:\$aldffe %u %ci1:+\[AD\] w:* %i %co1:+\[AD\] t:* %i] {
  lappend failures "AD of cell [object_name $entry] is not a constant reset value"
}

# -----------------------------------------------------------------------------
# Reset input
# -----------------------------------------------------------------------------
foreach entry [selection i:rst_n %a o:* %i] {
  lappend failures "rst_n drives the output port [object_name $entry]"
}
foreach entry [selection i:rst_n %a %co1:-[join $plain_flops ,]\[D\] t:* %i] {
  lappend failures "rst_n drives cell [object_name $entry] other than at the D pin of $plain"
}
set rst_n_loads [llength [selection i:rst_n %a %co1:+[join $plain_flops ,]\[D\] t:* %i]]
if {$rst_n_loads == 0} {
  lappend failures "rst_n drives no D pin of $plain"
}

# -----------------------------------------------------------------------------
# Result
# -----------------------------------------------------------------------------
yosys log "reset check: $pin_cells asynchronous pins on $pin_nets nets, rst_n at $rst_n_loads D pins,\
  [llength $failures] failures"
foreach failure $failures {
  yosys log -stderr "reset check: $failure"
}
if {[llength $failures] != 0} {
  error "reset check failed"
}
