rtl/bss_pkg.sv
rtl/bss_reset_stage.sv
rtl/bss_fifo.sv
rtl/bss_skid.sv
rtl/bss_find_first.sv
rtl/bss_read_table.sv
rtl/bss_mem_master.sv
rtl/checkers/bss_fifo_checker.sv
rtl/checkers/bss_fifo_bind.sv
rtl/checkers/bss_skid_checker.sv
rtl/checkers/bss_skid_bind.sv
rtl/checkers/bss_read_table_formal_checker.sv
rtl/checkers/bss_read_table_formal_bind.sv
rtl/checkers/bss_mem_master_checker.sv
rtl/checkers/bss_mem_master_bind.sv
