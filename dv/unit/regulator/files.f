rtl/bss_pkg.sv
rtl/bss_bw_bucket_next.sv
rtl/bss_bw_regulator.sv
rtl/checkers/bss_bw_regulator_checker.sv
rtl/checkers/bss_bw_regulator_bind.sv
rtl/checkers/bss_bw_regulator_formal_checker.sv
rtl/checkers/bss_bw_regulator_formal_bind.sv
