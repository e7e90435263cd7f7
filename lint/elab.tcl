# Elaboration check of the synthesis build
set files [list]
set list_file [open rtl/rl.f r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && [string index $line 0] ne "#"} {
    lappend files $line
  }
}
close $list_file

yosys read_slang -DSYNTHESIS --top rl_top syn/asap7_macros.sv {*}$files
yosys hierarchy -check -top rl_top
yosys proc

# Latches left after proc are never intended in this design
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr}
yosys check -assert
