rtl/bss_pkg.sv
rtl/bss_reset_stage.sv
rtl/bss_fifo.sv
rtl/bss_skid.sv
rtl/bss_burst_record.sv
rtl/bss_ingress.sv
rtl/bss_ingress_arb.sv
rtl/bss_read_gate.sv
rtl/checkers/bss_fifo_checker.sv
rtl/checkers/bss_fifo_bind.sv
rtl/checkers/bss_skid_checker.sv
rtl/checkers/bss_skid_bind.sv
rtl/checkers/bss_ingress_checker.sv
rtl/checkers/bss_ingress_bind.sv
rtl/checkers/bss_ingress_arb_shadow.sv
rtl/checkers/bss_ingress_arb_checker.sv
rtl/checkers/bss_ingress_arb_bind.sv
rtl/checkers/bss_burst_record_checker.sv
rtl/checkers/bss_burst_record_bind.sv
rtl/checkers/bss_read_gate_checker.sv
rtl/checkers/bss_read_gate_bind.sv
rtl/checkers/bss_burst_record_formal_checker.sv
rtl/checkers/bss_burst_record_formal_bind.sv
rtl/checkers/bss_ingress_arb_formal_checker.sv
rtl/checkers/bss_ingress_arb_formal_bind.sv
