# =============================================================================
# lock.sby : the training reference feeds the DFE only while locked, and a
#            lock is set only at a window end with COUNT below LOCK_LEVEL and
#            RUN = 15, on 15 decisions checked outside a clip window (unbounded)
# =============================================================================

[options]
mode prove

[engines]
abc pdr

# The design is read apart from the harness, with its concurrent assertions
# ignored, because the formal flow takes only immediate assertions. The
# reference module is proved alone, at its full widths, with every input free.
[script]
read_slang --ignore-assertions apd_pkg.sv apd_train_ref.sv --top apd_train_ref
read_slang apd_pkg.sv apd_formal_lock.sv --top apd_formal_lock
hierarchy -top apd_formal_lock
prep -flatten -top apd_formal_lock

[files]
../../../rtl/pkg/apd_pkg.sv
../../../rtl/slicer/apd_train_ref.sv
apd_formal_lock.sv
