`verilator_config
// The model computes in 64-bit integers and narrows on purpose where it packs record fields.
lint_off -rule WIDTHEXPAND -file "*dv/model/*"
lint_off -rule WIDTHTRUNC -file "*dv/model/*"
// Class members written through handles from other classes are reported as undriven or unused.
lint_off -rule UNDRIVEN -file "*dv/model/ppy_model_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/model/ppy_model_pkg.sv"
// One package holds the model's classes.
lint_off -rule DECLFILENAME -file "*dv/model/ppy_model_pkg.sv"
