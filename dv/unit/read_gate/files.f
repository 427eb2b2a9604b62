rtl/bss_pkg.sv
rtl/bss_reset_stage.sv
rtl/bss_read_gate.sv
rtl/checkers/bss_read_gate_checker.sv
rtl/checkers/bss_read_gate_bind.sv
