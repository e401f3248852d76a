`verilator_config

// the testbench computes block and page numbers as int and compares them with the 16-bit and
// 8-bit fields of the design's structs; the widening and narrowing follow the language rules
lint_off -rule WIDTHEXPAND -file "*dv/unit/space_mgr/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/space_mgr/*"
