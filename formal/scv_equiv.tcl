# Miter of a unit against its copy with one mutant applied, written as AIGER for ABC
lassign $argv unit top mutated gold gate aiger

proc tree_files {root unit} {
  set files [list $root/pkg/scv_pkg.sv $root/pkg/scv_sine_pkg.sv]
  foreach path [lsort [glob $root/wrap/*.sv]] {
    if {![string match *model* $path]} {
      lappend files $path
    }
  }
  set list [open $root/$unit/$unit.f]
  foreach line [split [read $list] "\n"] {
    set line [string trim $line]
    if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
      lappend files [regsub {^rtl/} $line "$root/"]
    }
  }
  close $list
  return $files
}

proc read_tree {root unit top} {
  yosys read_slang -DSCV_SMALL -DSYNTHESIS --best-effort-hierarchy {*}[tree_files $root $unit] --top $top
  yosys hierarchy -top $top
  yosys proc
}

proc select_names {pattern} {
  set names {}
  foreach name [yosys tee -q -s result.string select -list $pattern] {
    lappend names $name
  }
  return $names
}

# Mutated module of the gate tree, one elaborated copy per instance
read_tree $gate $unit $top
if {$mutated eq $top} {
  set instances [list $top]
} else {
  set instances {}
  foreach name [select_names "${mutated}\$*"] {
    if {[string first / $name] < 0} {
      lappend instances $name
    }
  }
}
if {[llength $instances] == 0} {
  error "no instance of $mutated under $top"
}
yosys design -stash gate

# The gold unit, where each instance of the mutated module becomes a pair: the gold copy
# drives the unit and the gate copy must match it on every output in every cycle. The rest
# of the unit is shared, so only the mutated module is doubled, and whatever the shared
# part does is seen by both copies alike.
read_tree $gold $unit $top
set index 0
foreach module $instances {
  set pair equiv_pair_$index
  yosys copy $module equiv_gold_$index
  yosys design -copy-from gate -as equiv_gate_$index $module
  yosys miter -equiv -make_assert -make_outputs -ignore_gold_x equiv_gold_$index equiv_gate_$index $pair
  set inputs [select_names "$pair/i:in_*"]
  set outputs [select_names "$pair/o:gold_*"]
  yosys cd $pair
  foreach wire $inputs {
    set port [lindex [split $wire /] end]
    yosys rename $port [string range $port 3 end]
  }
  foreach wire $outputs {
    set port [lindex [split $wire /] end]
    yosys rename $port [string range $port 5 end]
  }
  yosys cd
  if {$module eq $top} {
    set top $pair
  } else {
    yosys chtype -map $module $pair
  }
  incr index
}

# Reset in the first cycle, every input free from then on, the reset too. The reset is
# forced through logic rather than assumed, because ABC's induction takes no constraints.
# Every flop, unreset ones included, starts at zero in both copies (write_aiger -zinit).
set harness [open [file rootname $aiger]_harness.v w]
puts $harness "module scv_equiv_fv (input clk, input rst_n);"
puts $harness "  reg started = 1'b0;"
puts $harness "  always @(posedge clk) started <= 1'b1;"
puts $harness "  $top u_unit (.clk(clk), .rst_n(rst_n && started));"
puts $harness "endmodule"
close $harness
yosys read_verilog [file rootname $aiger]_harness.v
yosys hierarchy -top scv_equiv_fv
yosys proc
yosys flatten
yosys setundef -undriven -anyseq
yosys opt -full
yosys memory_map
yosys opt -full
yosys async2sync
yosys techmap
yosys opt -fast
yosys dffunmap
yosys aigmap
yosys setundef -zero
yosys opt_clean
yosys stat
yosys write_aiger -zinit $aiger
