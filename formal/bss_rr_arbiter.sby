[tasks]
num4
num17

[options]
mode prove

[engines]
abc pdr

[script]
num4: read_slang --top bss_rr_arbiter_harness -G NUM=4 bss_rr_arbiter.sv bss_rr_arbiter_formal_checker.sv bss_rr_arbiter_formal_bind.sv bss_rr_arbiter_harness.sv
num17: read_slang --top bss_rr_arbiter_harness -G NUM=17 bss_rr_arbiter.sv bss_rr_arbiter_formal_checker.sv bss_rr_arbiter_formal_bind.sv bss_rr_arbiter_harness.sv
prep -top bss_rr_arbiter_harness

[files]
../rtl/bss_rr_arbiter.sv
../rtl/checkers/bss_rr_arbiter_formal_checker.sv
../rtl/checkers/bss_rr_arbiter_formal_bind.sv
bss_rr_arbiter_harness.sv
