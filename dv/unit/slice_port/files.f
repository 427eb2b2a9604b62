rtl/bss_pkg.sv
rtl/bss_reset_stage.sv
rtl/bss_fifo.sv
rtl/bss_slice_port.sv
rtl/checkers/bss_fifo_checker.sv
rtl/checkers/bss_fifo_bind.sv
rtl/checkers/bss_slice_port_checker.sv
rtl/checkers/bss_slice_port_bind.sv
