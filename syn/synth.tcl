yosys -import

set out $::env(SYNTH_OUT)
set stdcell_libs $::env(SYNTH_STDCELL_LIBS)
set macro_libs $::env(SYNTH_MACRO_LIBS)
set top $::env(SYNTH_TOP)
set clock_period 2220

set lib_args {}
foreach lib $stdcell_libs {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $cell
}

# macros as black boxes
foreach lib $macro_libs {
  read_liberty -lib $lib
}

# the mac cell is read and kept as one module, so its 1,024 instances share
# a single netlist
read_slang -Irtl/include rtl/bmx_mac_cell.v rtl/bmx_array_decode.v --top bmx_mac_cell
read_slang -DBMX_ASAP7_MACROS -Irtl/include -f $out/top.f --top $top
hierarchy -check -top $top
setattr -mod -set keep_hierarchy 1 bmx_mac_cell
tee -o $out/elab_stat.txt stat

# generic synthesis, flat except for the mac cell
synth -top $top -flatten -noabc {*}$::env(SYNTH_ARGS)
chformal -remove
delete t:\$print
rename -wire
opt -purge

# technology mapping
dfflibmap {*}$lib_args {*}$dont_use_args
opt
setundef -zero
abc -D $clock_period {*}$lib_args {*}$dont_use_args
rename -wire
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

tee -o $out/check.txt check
tee -o $out/stat.txt stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
