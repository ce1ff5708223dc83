# Structural checks on the synthesis view that make elab has read: no latch, loop, undriven or
# multiply driven net
hierarchy -check -top ath_rsu
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
# No output port in the combinational fan-out of an input port. The cone stops at
# flip-flops, and a memory is reached only through its clocked write port.
select -set comb_cone i:* w:i_clk %d %co*:-$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre
select -assert-none @comb_cone o:* %i
stat
