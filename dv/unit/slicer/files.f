rtl/pkg/apd_pkg.sv
rtl/slicer/apd_train_ref.sv
rtl/slicer/apd_dfe_slicer.sv
rtl/slicer/apd_slicer_pair.sv
rtl/slicer/apd_slicer.sv
dv/unit/slicer/slicer_model.sv
dv/unit/slicer/tb.sv
