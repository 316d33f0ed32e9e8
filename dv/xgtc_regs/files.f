rtl/hbl_pkg.sv
rtl/hbl_regs_pkg.sv
rtl/hbl_xgtc_pkg.sv
rtl/hbl_xgtc_regs_pkg.sv
rtl/hbl_xgtc_us_framer_pkg.sv
rtl/hbl_sync.sv
rtl/hbl_reset_sync.sv
rtl/hbl_regs_apb.sv
rtl/hbl_regs_cdc_line.sv
rtl/hbl_regs_irq.sv
rtl/hbl_xgtc_regs_tables.sv
rtl/hbl_xgtc_regs_keys.sv
rtl/hbl_xgtc_regs_counters.sv
rtl/hbl_xgtc_regs_line.sv
rtl/hbl_xgtc_regs.sv
dv/xgtc_regs/tb_xgtc_regs.sv
