[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 6
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 15

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang --top bss_slice_port_harness bss_pkg.sv bss_reset_stage.sv bss_fifo.sv bss_slice_port.sv bss_slice_port_formal_checker.sv bss_slice_port_formal_bind.sv bss_slice_port_harness.sv
prep -top bss_slice_port_harness

[files]
../rtl/bss_pkg.sv
../rtl/bss_reset_stage.sv
../rtl/bss_fifo.sv
../rtl/bss_slice_port.sv
../rtl/checkers/bss_slice_port_formal_checker.sv
../rtl/checkers/bss_slice_port_formal_bind.sv
bss_slice_port_harness.sv
