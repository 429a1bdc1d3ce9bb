# M23: acf_out against its mutant from a common reset state. Every register except state and
# started is cut into a shared input and a compared output, so only those two are explored.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --allow-toplevel-iface-ports -F ../../gold/rtl/acf_rtl.f --top acf_out
hierarchy -top acf_out
proc
flatten
opt_clean
sim -clock clk -resetn rst_n -rstlen 2 -n 2 -zinit -w acf_out
expose -dff -cut w:* w:started %d w:state %d
rename acf_out gold
design -stash gold
read_slang --allow-toplevel-iface-ports -F ../../gate/rtl/acf_rtl.f --top acf_out
hierarchy -top acf_out
proc
flatten
opt_clean
sim -clock clk -resetn rst_n -rstlen 2 -n 2 -zinit -w acf_out
expose -dff -cut w:* w:started %d w:state %d
rename acf_out gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
