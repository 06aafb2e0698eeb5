# Whole-design elaboration: fails on latches, combinational loops, undriven or
# multiply driven nets, for the full and the pnr build.
foreach build {full pnr} {
  yosys design -reset
  yosys read_slang -f rtl/$build.f --top bnp_top
  yosys hierarchy -check -top bnp_top
  yosys proc
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  yosys flatten
  yosys check -assert
  puts "elab $build: no latch, loop, undriven or multiply driven net"
}
