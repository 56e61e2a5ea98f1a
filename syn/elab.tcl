# elaborate one build, or one unit of it, and fail on latches, loops, undriven or multiply driven nets
set build [lindex $argv 0]
if {$build eq "large"} { set n 16 } else { set n 1 }
set top [expr {[llength $argv] > 1 ? [lindex $argv 1] : "cpd_top"}]
set lists [list "rtl/cpd_${build}.f"]

set files {}
foreach list $lists {
  set fh [open $list r]
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "+*" $line] || [string match "-*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend files $line
  }
  close $fh
}

yosys read_slang -D SYNTHESIS -D CPD_N=$n --top $top {*}$files
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
