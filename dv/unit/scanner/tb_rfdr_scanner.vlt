`verilator_config

// testbench arithmetic mixes narrow format fields with int and longint counters, addresses and
// associative keys; the widening and narrowing follow the language rules on purpose
lint_off -rule WIDTHEXPAND -file "*dv/unit/scanner/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/scanner/*"
