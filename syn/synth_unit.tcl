# =============================================================================
# synth_unit.tcl : ASAP7 unit synthesis of one canceller module
# =============================================================================
# Run from the repository root: yosys -c syn/synth_unit.tcl
#   SYN_TOP     top module (apd_ffir)
#   SYN_PARAMS  parameter overrides for read_slang (-G IS_NEXT=0 -G NUM_TAPS=192)
#   SYN_OUT     output folder
#   SYN_LIBS    ASAP7 RVT slow-corner liberty files, uncompressed; when unset,
#               the set is unpacked from the flow platform into build/syn_canc/lib

yosys -import

set top    $::env(SYN_TOP)
set params $::env(SYN_PARAMS)
set out    $::env(SYN_OUT)
file mkdir $out

if {[info exists ::env(SYN_LIBS)]} {
  set libs $::env(SYN_LIBS)
} else {
  set lib_dir build/syn_canc/lib
  file mkdir $lib_dir
  set libs {}
  foreach src [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] {
    set dst $lib_dir/[file rootname [file tail $src]]
    if {[file extension $src] ne ".gz"} { set dst $lib_dir/[file tail $src] }
    if {![file exists $dst]} {
      if {[file extension $src] eq ".gz"} { exec zcat $src > $dst } else { file copy $src $dst }
    }
    lappend libs $dst
  }
}

# Scan and clock-gate cells are kept out. DFFHQx4 is kept out so that flops
# map to DFFHQNx1, whose output inversion abc absorbs (4 percent less area).
set dont_use {SDF* ICG* DFFHQx4*}
if {[info exists ::env(SYN_DONT_USE)]} { set dont_use $::env(SYN_DONT_USE) }
set lib_args {}
set dont_args {}
foreach lib $libs { lappend lib_args -liberty $lib }
foreach cell $dont_use { lappend dont_args -dont_use $cell }

set sources [concat rtl/pkg/apd_pkg.sv [lsort [glob rtl/canc/*.sv]]]

# elaboration
read_slang --ignore-assertions {*}$params --top $top {*}$sources
hierarchy -check -top $top

# generic synthesis, hierarchy kept
synth -top $top
opt_clean -purge

# ASAP7 mapping
foreach lib $libs { read_liberty -lib $lib }
dfflibmap {*}$lib_args {*}$dont_args
# abc buffers and sizes against a BUFx2 driver and the flow platform's load
set constr $out/abc.constr
set file [open $constr w]
puts $file "set_driving_cell BUFx2_ASAP7_75t_R"
puts $file "set_load 3.898"
close $file
abc {*}$lib_args {*}$dont_args -constr $constr -D 2500
opt_clean -purge
hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero

tee -o $out/stat.txt stat {*}$lib_args
write_verilog -noattr $out/netlist.v
