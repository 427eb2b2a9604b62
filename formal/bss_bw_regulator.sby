[tasks]
prove
bounded
free_takes

[options]
prove: mode prove
prove: depth 2
bounded: mode bmc
bounded: depth 6
free_takes: mode bmc
free_takes: depth 6

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D REFILL_EVERY_CYCLE --top bss_bw_regulator_harness bss_pkg.sv bss_bw_bucket_next.sv bss_bw_regulator.sv bss_bw_regulator_formal_checker.sv bss_bw_regulator_formal_bind.sv bss_bw_regulator_harness.sv
bounded: read_slang --top bss_bw_regulator_harness bss_pkg.sv bss_bw_bucket_next.sv bss_bw_regulator.sv bss_bw_regulator_formal_checker.sv bss_bw_regulator_formal_bind.sv bss_bw_regulator_harness.sv
free_takes: read_slang -D FREE_TAKES --top bss_bw_regulator_harness bss_pkg.sv bss_bw_bucket_next.sv bss_bw_regulator.sv bss_bw_regulator_formal_checker.sv bss_bw_regulator_formal_bind.sv bss_bw_regulator_harness.sv
prep -top bss_bw_regulator_harness

[files]
../rtl/bss_pkg.sv
../rtl/bss_bw_bucket_next.sv
../rtl/bss_bw_regulator.sv
../rtl/checkers/bss_bw_regulator_formal_checker.sv
../rtl/checkers/bss_bw_regulator_formal_bind.sv
bss_bw_regulator_harness.sv
