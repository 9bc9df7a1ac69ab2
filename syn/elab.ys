# =============================================================================
# elab.ys : whole-design elaboration check
# =============================================================================
read_slang --ignore-assertions --ignore-timing -f rtl/apd.f syn/fakeram7_64x256_bb.sv syn/fakeram7_256x256_bb.sv --top apd_top -G ECHO_TAPS=32 -G NEXT_TAPS=16
hierarchy -check -top apd_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -noinit
