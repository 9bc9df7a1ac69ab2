# =============================================================================
# synth_module.tcl : ASAP7 synthesis of one distinct module of apd_top
# =============================================================================
# Run from the repository root: yosys -c syn/synth_module.tcl
#   SYN_TOP        module to synthesize (apd_ffir)
#   SYN_OPTIONS    extra options of synth (-noshare)
#   SYN_ABC        extra options of the ASAP7 abc mapping (-fast)
#   SYN_PARAMS     parameter overrides (-G IS_NEXT=0 -G NUM_TAPS=192)
#   SYN_BLACKBOX   child modules kept as black boxes (apd_ffir)
#   SYN_FILES      extra sources read after the RTL (syn/apd_win_sum_timing.sv)
#   SYN_OUT        output folder
#   SYN_LIBS       ASAP7 RVT slow-corner liberty files, uncompressed

yosys -import

set top    $::env(SYN_TOP)
set opts   [expr {[info exists ::env(SYN_OPTIONS)] ? $::env(SYN_OPTIONS) : ""}]
set params [expr {[info exists ::env(SYN_PARAMS)] ? $::env(SYN_PARAMS) : ""}]
set boxes  [expr {[info exists ::env(SYN_BLACKBOX)] ? $::env(SYN_BLACKBOX) : ""}]
set abcopt [expr {[info exists ::env(SYN_ABC)] ? $::env(SYN_ABC) : ""}]
set extra  [expr {[info exists ::env(SYN_FILES)] ? $::env(SYN_FILES) : ""}]
set out    $::env(SYN_OUT)
set libs   $::env(SYN_LIBS)
file mkdir $out

# Scan and clock-gate cells are kept out. DFFHQx4 is kept out so that flops
# map to DFFHQNx1, whose output inversion abc absorbs.
set dont_use {SDF* ICG* DFFHQx4*}
set lib_args {}
set dont_args {}
set box_args {}
foreach lib $libs { lappend lib_args -liberty $lib }
foreach cell $dont_use { lappend dont_args -dont_use $cell }
foreach box $boxes { lappend box_args --blackboxed-module $box }

# ------------------------------------------------------------------------------
# Elaboration
# ------------------------------------------------------------------------------
# Children listed in SYN_BLACKBOX are synthesized in their own runs and kept
# here as instances, so every distinct module is mapped exactly once.
read_slang --ignore-assertions {*}$params {*}$box_args --top $top \
  -f rtl/apd.f syn/fakeram7_64x256_bb.sv syn/fakeram7_256x256_bb.sv {*}$extra
hierarchy -check -top $top

# ------------------------------------------------------------------------------
# Generic synthesis
# ------------------------------------------------------------------------------
synth -top $top {*}$opts
opt_clean -purge
# registers named after their outputs, so that timing reports can be read
yosys rename -wire -suffix _reg {t:$_*DFF*}

# ------------------------------------------------------------------------------
# ASAP7 mapping
# ------------------------------------------------------------------------------
foreach lib $libs { read_liberty -lib $lib }
dfflibmap {*}$lib_args {*}$dont_args

set constr $out/abc.constr
set file [open $constr w]
puts $file "set_driving_cell BUFx2_ASAP7_75t_R"
puts $file "set_load 3.898"
close $file
abc {*}$lib_args {*}$dont_args {*}$abcopt -constr $constr -D 2500
opt_clean -purge
hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero

# ------------------------------------------------------------------------------
# Results
# ------------------------------------------------------------------------------
# Black boxes have no area, so the area is taken over the ASAP7 cells alone.
tee -o $out/stat.txt stat -top $top {*}$lib_args
tee -q -o $out/stat.json stat -json -top $top
tee -q -o $out/area.json stat -json {*}$lib_args t:*_ASAP7_75t_R
write_verilog -noattr $out/netlist.v
