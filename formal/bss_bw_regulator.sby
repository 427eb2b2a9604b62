[tasks]
bank
counts
free_takes

[options]
bank: mode prove
bank: depth 2
counts: mode bmc
counts: depth 20
free_takes: mode bmc
free_takes: depth 20

[engines]
smtbmc bitwuzla

[script]
counts: read_slang --top bss_bw_regulator_harness bss_pkg.sv bss_bw_regulator.sv bss_bw_regulator_formal_checker.sv bss_bw_regulator_harness.sv
bank: read_slang --top bss_bw_regulator_harness bss_pkg.sv bss_bw_regulator.sv bss_bw_regulator_formal_checker.sv bss_bw_regulator_harness.sv
free_takes: read_slang -D FREE_TAKES --top bss_bw_regulator_harness bss_pkg.sv bss_bw_regulator.sv bss_bw_regulator_formal_checker.sv bss_bw_regulator_harness.sv
prep -top bss_bw_regulator_harness
bank: chformal -remove */*u_checker.formal_* */*u_checker.formal_bank_follows_rule %d

[files]
../rtl/bss_pkg.sv
../rtl/bss_bw_regulator.sv
../rtl/checkers/bss_bw_regulator_formal_checker.sv
bss_bw_regulator_harness.sv
