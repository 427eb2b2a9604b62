[tasks]
entries4
entries8

[options]
entries4: mode prove
entries8: mode bmc
entries8: depth 10

[engines]
entries4: abc pdr
entries8: smtbmc bitwuzla

[script]
entries4: read_slang --top bss_read_table_harness -G ENTRIES=4 -G ID_W=2 bss_find_first.sv bss_read_table.sv bss_read_table_formal_checker.sv bss_read_table_bind.sv bss_read_table_harness.sv
entries8: read_slang --top bss_read_table_harness -G ENTRIES=8 -G ID_W=2 bss_find_first.sv bss_read_table.sv bss_read_table_formal_checker.sv bss_read_table_bind.sv bss_read_table_harness.sv
prep -top bss_read_table_harness

[files]
../rtl/bss_find_first.sv
../rtl/bss_read_table.sv
../rtl/checkers/bss_read_table_formal_checker.sv
bss_read_table_bind.sv
bss_read_table_harness.sv
