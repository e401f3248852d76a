`verilator_config

// the model mixes narrow format fields with int counters and queue indices; the widening and
// narrowing follow the language rules on purpose
lint_off -rule WIDTHEXPAND -file "*dv/tb/rfdr_ref_pkg.sv"
lint_off -rule WIDTHTRUNC -file "*dv/tb/rfdr_ref_pkg.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/ref/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/ref/*"
