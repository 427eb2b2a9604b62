[tasks]
prove
bound

[options]
prove: mode prove
prove: depth 2
bound: mode bmc
bound: depth 15

[engines]
prove: smtbmc bitwuzla
bound: abc bmc3

[script]
read_slang -D MAX_WAIT=7 --top bss_burst_record_harness bss_pkg.sv bss_skid.sv bss_burst_record.sv bss_burst_record_formal_checker.sv bss_burst_record_bind.sv bss_burst_record_harness.sv
prep -top bss_burst_record_harness
prove: chformal -remove c:*formal_b_within_bound

[files]
../rtl/bss_pkg.sv
../rtl/bss_skid.sv
../rtl/bss_burst_record.sv
../rtl/checkers/bss_burst_record_formal_checker.sv
bss_burst_record_bind.sv
bss_burst_record_harness.sv
