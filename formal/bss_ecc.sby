[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top bss_ecc_harness bss_pkg.sv bss_ecc_encode.sv bss_ecc_decode.sv bss_ecc_decode_checker.sv bss_ecc_harness.sv
prep -top bss_ecc_harness

[files]
../rtl/bss_pkg.sv
../rtl/bss_ecc_encode.sv
../rtl/bss_ecc_decode.sv
../rtl/checkers/bss_ecc_decode_checker.sv
bss_ecc_harness.sv
