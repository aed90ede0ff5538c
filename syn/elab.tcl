# yosys -c syn/elab.tcl, with ELAB_TOP and ELAB_DIR in the environment
set top $::env(ELAB_TOP)
set dir $::env(ELAB_DIR)
file mkdir $dir

# macro interface only
set stub [file join $dir fakeregfile_128x64_stub.v]
set fh [open $stub w]
puts $fh {module fakeregfile_128x64 (
  input rclk,
  input wclk,
  input ren_in,
  input wen_in,
  input [6:0] raddr_in,
  input [6:0] waddr_in,
  input [63:0] wdata_in,
  input [63:0] wmask_in,
  output [63:0] rdata_out
);
endmodule}
close $fh

yosys read_verilog -lib $stub
yosys read_slang -DSYNTHESIS -f rtl/cmg.f --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten

# latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# read_slang drives a variable or flop bit that nothing assigns (outside the
# reset branch) through a buffer from constant x, so such a buffer marks an
# undriven signal
set netlist [file join $dir $top.il]
yosys write_rtlil $netlist

# awk reads the netlist about ten times faster than a Tcl loop
set scan {
  /^[[:space:]]*cell [^[:space:]]/ { type = $2; flagged = 0; next }
  /^[[:space:]]*end/ { type = ""; next }
  /^[[:space:]]*connect \\[^[:space:]]+ [0-9]+'x+$/ {
    if (type == "") {
      sub(/^[[:space:]]+/, "")
      print
    } else if ((type == "$buf" || type == "$pos") && $2 == "\\A") {
      flagged = 1
    }
    next
  }
  flagged && /^[[:space:]]*connect \\Y / { sub(/^[[:space:]]*connect \\Y /, ""); print; flagged = 0 }
}
set undriven 0
foreach line [split [exec awk $scan $netlist] "\n"] {
  incr undriven
  yosys log "undriven: $line"
}

# loops, conflicting drivers, used wires without a driver
set report [file join $dir $top.check]
yosys tee -q -o $report check
set fh [open $report r]
set problems 0
while {[gets $fh line] >= 0} {
  regexp {Found and reported ([0-9]+) problems} $line -> problems
}
close $fh

yosys tee -q -o [file join $dir $top.stat] stat

if {$undriven > 0 || $problems > 0} {
  error "$top: $undriven undriven signals, $problems check problems"
}
