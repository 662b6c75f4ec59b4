[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top rpk_formal_order -I rtl rtl/rpk_job_addr.v rtl/rpk_job_release.v rtl/rpk_job_fill.v rtl/rpk_job_drain.v rtl/rpk_job_banks.v rtl/rpk_job_record.v rtl/rpk_job_table.v rtl/rpk_job_ctrl.v rtl/rpk_job_watchdog.v rtl/rpk_job_spans.v rtl/rpk_cpl.v rpk_formal_order.sv
prep -top rpk_formal_order

[files]
rpk_formal_order.sv
rtl ../../rtl
