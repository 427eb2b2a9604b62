rtl/bss_pkg.sv
rtl/bss_rule_tcam.sv
rtl/bss_scope_match.sv
rtl/checkers/bss_rule_tcam_checker.sv
rtl/checkers/bss_rule_tcam_bind.sv
rtl/checkers/bss_scope_match_checker.sv
rtl/checkers/bss_scope_match_bind.sv
rtl/checkers/bss_scope_match_formal_checker.sv
rtl/checkers/bss_scope_match_formal_bind.sv
rtl/bss_window_match.sv
rtl/checkers/bss_window_match_checker.sv
rtl/checkers/bss_window_match_bind.sv
