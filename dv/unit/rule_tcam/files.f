rtl/bss_pkg.sv
rtl/bss_rule_tcam.sv
rtl/checkers/bss_rule_tcam_checker.sv
rtl/checkers/bss_rule_tcam_bind.sv
