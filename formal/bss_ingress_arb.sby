[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang --top bss_ingress_arb_harness bss_pkg.sv bss_reset_stage.sv bss_ingress_arb.sv bss_ingress_arb_shadow.sv bss_ingress_arb_formal_checker.sv bss_ingress_arb_formal_bind.sv bss_ingress_arb_harness.sv
prep -top bss_ingress_arb_harness

[files]
../rtl/bss_pkg.sv
../rtl/bss_reset_stage.sv
../rtl/bss_ingress_arb.sv
../rtl/checkers/bss_ingress_arb_shadow.sv
../rtl/checkers/bss_ingress_arb_formal_checker.sv
../rtl/checkers/bss_ingress_arb_formal_bind.sv
bss_ingress_arb_harness.sv
