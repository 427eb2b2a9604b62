rtl/bss_pkg.sv
rtl/bss_ecc_encode.sv
rtl/bss_ecc_decode.sv
rtl/checkers/bss_ecc_decode_checker.sv
