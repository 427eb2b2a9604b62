[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top bss_scope_match_harness bss_pkg.sv bss_scope_match.sv bss_scope_match_formal_checker.sv bss_scope_match_formal_bind.sv bss_scope_match_harness.sv
prep -top bss_scope_match_harness

[files]
../rtl/bss_pkg.sv
../rtl/bss_scope_match.sv
../rtl/checkers/bss_scope_match_formal_checker.sv
../rtl/checkers/bss_scope_match_formal_bind.sv
bss_scope_match_harness.sv
