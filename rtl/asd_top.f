rtl/asd_pkg.sv
rtl/asd_rst_sync.sv
rtl/asd_ram_1p.sv
rtl/asd_ram_1r1w.sv
rtl/asd_fifo.sv
rtl/asd_re_bank.sv
rtl/asd_re_ingest.sv
