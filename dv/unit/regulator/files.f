rtl/bss_pkg.sv
rtl/bss_bw_regulator.sv
rtl/checkers/bss_bw_regulator_formal_checker.sv
