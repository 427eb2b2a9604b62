rtl/bss_fifo.sv
rtl/bss_rr_arbiter.sv
rtl/checkers/bss_fifo_checker.sv
rtl/checkers/bss_fifo_bind.sv
rtl/checkers/bss_rr_arbiter_checker.sv
rtl/checkers/bss_rr_arbiter_bind.sv
