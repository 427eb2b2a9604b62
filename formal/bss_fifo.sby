[tasks]
depth3
depth4
depth8

[options]
mode prove


[engines]
abc pdr

[script]
depth3: read_slang --top bss_fifo_harness -G DEPTH=3 bss_fifo.sv bss_fifo_formal_checker.sv bss_fifo_formal_bind.sv bss_fifo_harness.sv
depth4: read_slang --top bss_fifo_harness -G DEPTH=4 bss_fifo.sv bss_fifo_formal_checker.sv bss_fifo_formal_bind.sv bss_fifo_harness.sv
depth8: read_slang --top bss_fifo_harness -G DEPTH=8 bss_fifo.sv bss_fifo_formal_checker.sv bss_fifo_formal_bind.sv bss_fifo_harness.sv
prep -top bss_fifo_harness

[files]
../rtl/bss_fifo.sv
../rtl/checkers/bss_fifo_formal_checker.sv
../rtl/checkers/bss_fifo_formal_bind.sv
bss_fifo_harness.sv
